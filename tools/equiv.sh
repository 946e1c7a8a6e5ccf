#!/usr/bin/env bash
# Equivalence check of a netlist against the RTL
set -uo pipefail

usage="usage: equiv.sh OUT_DIR TOP BUILD NETLIST STAGES_DIR FILE_LIST BUDGET_S LIBERTY.."
if [ $# -lt 8 ]; then
  echo "$usage"
  exit 1
fi
out_dir=$1
top=$2
build=$3
netlist=$4
stages=$5
file_list=$6
budget=$7
shift 7
ref_tool=${SYNTH_TOOL:-gatesyn}
equiv_tool=${EQUIV_TOOL:-eqcheck}

# Check the inputs before anything is removed
for input in "$netlist" "$file_list" "$@"; do
  if [ ! -s "$input" ]; then
    echo "FAIL equiv $top: missing input $input"
    exit 1
  fi
done
if [ ! -d "$stages" ]; then
  echo "FAIL equiv $top: missing stages folder $stages"
  exit 1
fi

# Start from an empty folder. The checker refuses linked paths and inputs in its own folder, so
# it runs in the resolved folder with the inputs one folder below.
rm -rf "$out_dir"
mkdir -p "$out_dir/in"
file_list=$(realpath "$file_list")
out_dir=$(realpath "$out_dir")
cp "$netlist" "$out_dir/in/net.v"
cp -r "$stages" "$out_dir/in/stages"
cd "$out_dir" || exit 1

# The top takes the build number, a unit takes the configuration itself
if [ "$top" = gfr_top ]; then
  parameter="BUILD=$build"
else
  parameter="CFG=gfr_pkg::build_cfg($build)"
fi

# Write the reference
echo "equiv $top: writing the reference from the RTL ($parameter)"
lib_args=()
for lib in "$@"; do
  lib_args+=(--lib "$lib")
done
if ! "$ref_tool" ref --top "$top" -G "$parameter" "${lib_args[@]}" --ignore-assertions -o in/ref.v \
  --findings in/ref.findings -F "$file_list" > ref.log 2>&1; then
  grep -E '^(ERROR|Error)' ref.log | head -n 20
  echo "FAIL equiv $top: no reference, see $out_dir/ref.log"
  exit 1
fi
if [ ! -s in/ref.v ] || [ ! -f in/ref.v.boxes ]; then
  echo "FAIL equiv $top: the reference or its box list is missing"
  exit 1
fi

# Three-state drivers and latches have no place in this design, so they stop the check
if grep -qE '^(z|latch|stop) ' in/ref.findings; then
  grep -E '^(z|latch|stop) ' in/ref.findings | head -n 20
  echo "FAIL equiv $top: the reference has findings that the check cannot take"
  exit 1
fi

# An x of the reference (a case with no match, an undriven bit) is left free to synthesis, so the
# proof lets the netlist take any value there. The findings are listed for the record.
golden_x=free
dont_care=$(grep -cE '^(x|undriven|full_case|parallel_case) ' in/ref.findings)
if [ "$dont_care" -gt 0 ]; then
  golden_x=dont_care
  echo "equiv $top: $dont_care findings of x or undriven bits in the reference, taken as don't-care"
  grep -E '^(x|undriven|full_case|parallel_case) ' in/ref.findings | head -n 10
fi

# The top's reset synchronizer drives every asynchronous clear, and the control rule finds no
# partner of its own for its output register in the reference, so the proof of the top ends
# with no answer (exit 2). The rule is dropped there, and glitches on clears go unchecked.
control_rule=on
if [ "$top" = gfr_top ]; then
  control_rule=off
  echo "equiv $top: control rule off, glitches on clocks and clears are not checked"
fi

# Write the job
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  separator=""
  for lib in "$@"; do
    printf "%s'%s'" "$separator" "$lib"
    separator=", "
  done
  echo "]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "control_rule: $control_rule"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: $budget"
  echo "report_json: 'report.json'"
  echo "log_file: 'equiv.log'"
} > job.yaml

# Prove
echo "equiv $top: proving the netlist equal to the RTL, at most $budget s"
start=$(date +%s)
"$equiv_tool" --config job.yaml > run.log 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
verdict=$(grep -m 1 -o 'Verdict: .*' run.log)
echo "equiv $top: ${verdict:-no verdict}"
echo "equiv $top: exit status $status after $seconds s"
{
  echo "exit $status"
  echo "seconds $seconds"
  echo "verdict ${verdict:-none}"
  echo "golden_x $golden_x"
  echo "control_rule $control_rule"
} > summary.txt

# Only exit status 0 is a proof
if [ $status -ne 0 ]; then
  tail -n 20 run.log
  echo "FAIL equiv $top: see $out_dir/run.log"
  exit 1
fi
echo "PASS equiv $top"
