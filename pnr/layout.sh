#!/usr/bin/env bash
# Layout of one synthesized top
set -uo pipefail

usage="usage: layout.sh WORK_DIR TOP BUILD NETLIST CORES"
if [ $# -ne 5 ]; then
  echo "$usage"
  exit 1
fi
work_dir=$1
top=$2
build=$3
netlist=$4
cores=$5
here=$(realpath "$(dirname "$0")")
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# The router comes from the make include of the tools
if [ -z "${OPENROAD_EXE:-}" ] || [ ! -x "$OPENROAD_EXE" ]; then
  echo "FAIL layout $top: no router given in OPENROAD_EXE"
  exit 1
fi
if [ ! -s "$netlist" ]; then
  echo "FAIL layout $top: no netlist $netlist, run synthesis first"
  exit 1
fi

# Start from an empty folder, so no report of an older run is left behind
rm -rf "$work_dir"
mkdir -p "$work_dir"
work_dir=$(realpath "$work_dir")
netlist=$(realpath "$netlist")
nickname=${top}_build${build}
results=$work_dir/results/asap7/$nickname/base
log=$work_dir/flow.log

# Hand the netlist and constraints to the flow as its own synthesis results. make is told that
# both are up to date (-o), so it starts at the floorplan and never synthesizes again. The table
# of top ports goes beside the constraints, which read it from their own folder.
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$here/../syn/gfr.sdc" "$results/1_2_yosys.sdc"
cp "$here/../syn/unit_ports.tcl" "$results/unit_ports.tcl"

# Run the flow
flow_args=(
  -f "$flow_home/Makefile"
  "DESIGN_CONFIG=$here/config.mk"
  "WORK_HOME=$work_dir"
  "DESIGN_NAME=$top"
  "BUILD=$build"
  "SYNTH_NETLIST_FILES=$netlist"
  "OPENROAD_EXE=$OPENROAD_EXE"
  "NUM_CORES=$cores"
  -o "$results/1_2_yosys.v"
  -o "$results/1_2_yosys.sdc"
)
echo "layout $top: BUILD=$build on $cores cores, log in $log"
start=$(date +%s)
make "${flow_args[@]}" finish > "$log" 2>&1 &
flow=$!

# Report each step as the flow starts it
seen=""
while kill -0 $flow 2> /dev/null; do
  sleep 20
  for step_log in "$work_dir"/logs/asap7/"$nickname"/base/*.log; do
    [ -e "$step_log" ] || continue
    step=$(basename "$step_log" .log)
    case " $seen " in
      *" $step "*) ;;
      *)
        seen="$seen $step"
        echo "layout $top: $step started at $(( $(date +%s) - start )) s"
        ;;
    esac
  done
done
wait $flow
status=$?
seconds=$(( $(date +%s) - start ))
echo "run time $seconds s" > "$work_dir/time.txt"

if [ $status -ne 0 ]; then
  grep -E '^(\[ERROR|Error|ERROR)' "$log" | tail -n 20
  echo "FAIL layout $top: flow exit status $status after $seconds s, see $log"
  exit 1
fi
echo "layout $top: flow finished after $seconds s"
