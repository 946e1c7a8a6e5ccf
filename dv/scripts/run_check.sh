#!/usr/bin/env bash
# Run one check and record its verdict
#
# usage: run_check.sh NAME RESULTS LOG [--pass-line] [--timeout SECONDS]
#                     [--build COMMAND] --run COMMAND
#
# The verdict line "PASS NAME" or "FAIL NAME" is printed and written to RESULTS/NAME.
# With --pass-line the run must also print "PASS NAME" itself, so a simulation that ends
# early without its own verdict fails. Exit status: 0 pass, 1 fail, 2 not built.
set -u

name=$1
results=$2
log=$3
shift 3

need_pass_line=0
limit=${CHECK_TIMEOUT:-900}
build_cmd=""
run_cmd=""
while [ $# -gt 0 ]; do
  case "$1" in
    --pass-line) need_pass_line=1; shift ;;
    --timeout) limit=$2; shift 2 ;;
    --build) build_cmd=$2; shift 2 ;;
    --run) run_cmd=$2; shift 2 ;;
    *) echo "run_check.sh: unknown option $1" >&2; exit 1 ;;
  esac
done

mkdir -p "$results" "$(dirname "$log")"
rm -f "$results/$name"
: > "$log"

# Record a verdict and show the end of the log on failure
finish() {
  local verdict=$1
  local note=$2
  local status=$3
  echo "$verdict $name${note:+ ($note)}" > "$results/$name"
  if [ "$verdict" = FAIL ]; then
    echo "---- $name: last lines of $log"
    tail -n 25 "$log" | sed 's/^/    /'
  fi
  echo "$verdict $name${note:+ ($note)}"
  exit "$status"
}

if [ -z "$run_cmd" ]; then
  echo "run_check.sh: $name has no command to run" >> "$log"
  finish FAIL "no command" 1
fi

# Time each stage as wall and CPU seconds on a line of its own
TIMEFORMAT="%R %U %S"
timed() {
  local stage=$1
  local status wall user system
  shift
  { time timeout "$limit" bash -c "$1" >> "$log" 2>&1; } 2> "$log.time"
  status=$?
  read -r wall user system < "$log.time"
  rm -f "$log.time"
  echo "TIME $stage wall $wall cpu $(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.2f", u + s }')" >> "$log"
  return $status
}

# Build
if [ -n "$build_cmd" ]; then
  echo "+ $build_cmd" >> "$log"
  if ! timed build "$build_cmd"; then
    finish FAIL "not built" 2
  fi
fi

# Run
echo "+ $run_cmd" >> "$log"
timed run "$run_cmd"
status=$?
if [ $status -eq 124 ]; then
  finish FAIL "timed out after ${limit} s" 1
elif [ $status -ne 0 ]; then
  finish FAIL "exit status $status" 1
elif [ $need_pass_line -eq 1 ] && ! grep -qx "PASS $name" "$log"; then
  finish FAIL "no PASS line from the test" 1
fi
finish PASS "" 0
