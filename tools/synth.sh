#!/usr/bin/env bash
# Synthesis run with its reports
set -uo pipefail

out_dir=$1
shift
synth_tool=${SYNTH_TOOL:-gatesyn}
here=$(dirname "$0")

# Start from an empty folder, so no report of an older run is left behind
rm -rf "$out_dir"
mkdir -p "$out_dir"
log=$out_dir/synth.log

# Run synthesis
echo "synth: running $synth_tool, log in $log"
start=$(date +%s)
"$synth_tool" "$here/synth.tcl" -out "$out_dir" "$@" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
grep '^synth:' "$log"

# Split the reports out of the log
awk -v area="$out_dir/area.rpt" -v timing="$out_dir/timing.rpt" '
  /^==== area/ { file = area; next }
  /^==== timing/ { file = timing; next }
  /^==== end/ { file = ""; next }
  file != "" { print > file }
' "$log"

# Summarize from the closing notes of the run
{
  grep -E '\[FLOW-04[0-2]\]' "$log" | sed -E 's/^Note: \[[A-Z0-9-]+\] //'
  grep -E '^(worst setup slack|total negative slack)' "$out_dir/timing.rpt" 2> /dev/null
  echo "run time: $seconds s"
} > "$out_dir/summary.txt"

if [ $status -ne 0 ] || [ ! -s "$out_dir/timing.rpt" ]; then
  grep -E '^(ERROR|Error)' "$log" | head -n 20
  echo "FAIL synth: exit status $status, see $log"
  exit 1
fi
cat "$out_dir/summary.txt"

# Judge the clock by the estimate of the layout, which counts the buffers and clock tree to come
if grep -qE 'missed by|out of reach' "$out_dir/summary.txt" || grep -q '\[FLOW-042\]' "$log"; then
  echo "FAIL synth: the clock is missed, worst paths in $out_dir/timing.rpt"
  exit 1
fi
echo "PASS synth: reports in $out_dir"
