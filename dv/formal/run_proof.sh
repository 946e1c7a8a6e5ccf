#!/usr/bin/env bash
# Run one SymbiYosys job and record a verdict for each property it checks
#
# usage: run_proof.sh SBY_FILE WORK RESULTS TIMEOUT KIND DEPTH PROPERTY...
#        run_proof.sh --needs RESULTS REACH PROPERTY...
#
# Each PROPERTY is the label of an assertion in the job's model. Every one gets a line
# "PASS formal_<label> (kind, depth, time)" or "FAIL formal_<label> (reason)", printed and
# written to RESULTS/formal_<label>. A job that fails, times out or names a label that is not in
# its model fails those properties. With KIND "reach" the job asserts that a stage is never
# reached, and its label passes only when the bounded run finds the stage.
#
# With --needs, every PROPERTY that passed is failed again unless the reach check REACH passed,
# because a bounded check whose stage is never reached has checked nothing. REACH may also name a
# proof whose invariants PROPERTY assumes.
set -u

if [ "${1:-}" = "--needs" ]; then
  results=$2
  reach=formal_$3
  shift 3
  status=0
  if ! grep -q "^PASS" "$results/$reach" 2>/dev/null; then
    for label in "$@"; do
      name=formal_$label
      if grep -q "^PASS" "$results/$name" 2>/dev/null; then
        if [ "${reach#formal_reach_}" = "$reach" ]; then
          verdict="FAIL $name (rests on $reach, which did not pass)"
        elif [ -f "$results/$reach" ]; then
          verdict="FAIL $name (vacuous, $reach did not pass)"
        else
          verdict="FAIL $name (vacuous, no check $reach reaches the stage within the depth)"
        fi
        echo "$verdict" > "$results/$name"
        echo "$verdict"
        status=1
      fi
    done
  fi
  exit $status
fi

sby_file=$1
work=$2
results=$3
limit=$4
kind=$5
depth=$6
shift 6

mkdir -p "$results" "$(dirname "$work")"
work=$(cd "$(dirname "$work")" && pwd)/$(basename "$work")
log=$work.log
rm -rf "$work"
for label in "$@"; do
  rm -f "$results/formal_$label"
done

echo "formal: running $(basename "$sby_file" .sby) ($kind, depth $depth) for $*"
start=$(date +%s)
# SymbiYosys takes the paths of its file list from the folder it runs in
(cd "$(dirname "$sby_file")" && timeout "$limit" sby -f "$(basename "$sby_file")" -d "$work") > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))

status_line=$(grep -E "DONE \((PASS|FAIL|ERROR|UNKNOWN|TIMEOUT)" "$log" | tail -n 1)
if [ $status -eq 124 ]; then
  outcome="timed out after $limit s"
elif echo "$status_line" | grep -q "DONE (PASS"; then
  outcome=pass
elif echo "$status_line" | grep -q "DONE (FAIL"; then
  outcome=fail
else
  outcome="no answer (exit status $status)"
fi

# Labels of the model, to catch a property that was never compiled
model=$(ls "$work"/model/design_prep.il 2>/dev/null | head -n 1)

for label in "$@"; do
  name=formal_$label
  if [ -z "$model" ] || ! grep -q "$label" "$model"; then
    verdict="FAIL $name (assertion $label not found in the model)"
  elif [ "$kind" = reach ]; then
    # A reach job holds one assertion. The solver's frame is read as well as the summary, because
    # the conversion of the trace can fail after the solver has answered.
    step=$(grep -E "failed assertion .*[.\\]$label( |$)" "$log" | grep -oE "step [0-9]+" | head -n 1)
    frames=$(grep -cE "was asserted in frame [0-9]+" "$log")
    if [ -z "$step" ] && [ "$frames" -eq 1 ] && grep -q "returned FAIL" "$log"; then
      step="step $(grep -oE "was asserted in frame [0-9]+" "$log" | grep -oE "[0-9]+$")"
      outcome=fail
    fi
    if [ "$outcome" = fail ] && [ -n "$step" ]; then
      verdict="PASS $name (reached at $step, $seconds s)"
    elif [ "$outcome" = pass ]; then
      verdict="FAIL $name (not reached within depth $depth, $seconds s)"
    else
      verdict="FAIL $name ($outcome)"
    fi
  elif [ "$outcome" = pass ]; then
    verdict="PASS $name ($kind, depth $depth, $seconds s)"
  elif [ "$outcome" = fail ]; then
    step=$(grep -E "failed assertion .*[.\\]$label( |$)" "$log" | grep -oE "step [0-9]+" | head -n 1)
    if grep -qE "failed assertion .*[.\\]$label( |$)" "$log"; then
      verdict="FAIL $name (counterexample${step:+ at $step}, $seconds s, trace in $work)"
    elif grep -qE "failed assertion .*[.\\]$label" "$log"; then
      verdict="FAIL $name (counterexample, $seconds s, trace in $work)"
    else
      verdict="FAIL $name (undecided, another property of the job failed)"
    fi
  else
    verdict="FAIL $name ($outcome)"
  fi
  echo "$verdict" > "$results/$name"
  echo "$verdict"
done

if [ "$kind" = reach ]; then
  grep -q "^PASS" "$results/formal_$1"
  exit $?
fi
if [ "$outcome" != pass ]; then
  echo "---- $(basename "$sby_file" .sby): last lines of $log"
  grep -v "Skipping step" "$log" | tail -n 15 | sed 's/^/    /'
  exit 1
fi
exit 0
