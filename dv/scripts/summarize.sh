#!/usr/bin/env bash
# Count the verdicts of one step
#
# usage: summarize.sh STEP RESULTS KNOWN_FAILURES [--log OUTPUT] NAME...
#
# A verdict is read from RESULTS/NAME. Where a check left none, an exact line "PASS NAME" in
# OUTPUT, with no "FAIL NAME" beside it, counts as a pass. A name without a verdict fails. A failure listed in KNOWN_FAILURES (one name and
# its reason a line, # starts a comment) is reported as known and does not fail the step.
# The last line is exactly "N passed, M failed".
set -u

step=$1
results=$2
known=$3
shift 3
output=""
if [ "${1:-}" = "--log" ]; then
  output=$2
  shift 2
fi

if [ ! -f "$known" ]; then
  echo "summarize.sh: missing $known" >&2
  exit 1
fi

passed=0
failed=0
unexpected=0
for name in "$@"; do
  if [ -f "$results/$name" ]; then
    verdict=$(head -n 1 "$results/$name")
  elif [ -n "$output" ] && grep -qx "PASS $name" "$output" && ! grep -qx "FAIL $name" "$output"; then
    verdict="PASS $name"
  else
    verdict="FAIL $name (no result)"
  fi
  case "$verdict" in
    PASS*)
      passed=$((passed + 1))
      if grep -qE "^$name([[:space:]]|$)" "$known"; then
        echo "NOTE $name passes but is listed as a known failure"
      fi
      ;;
    *)
      failed=$((failed + 1))
      reason=$(grep -E "^$name([[:space:]]|$)" "$known" | head -n 1 | cut -s -d' ' -f2-)
      if grep -qE "^$name([[:space:]]|$)" "$known"; then
        echo "KNOWN $verdict: ${reason:-no reason given}"
      else
        echo "$verdict"
        unexpected=$((unexpected + 1))
      fi
      ;;
  esac
done

echo "== $step: $# checks, $unexpected unexpected failures"
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
