#!/usr/bin/env bash
# Run mutants of the RTL against their tests
#
# usage: run.sh ID...     run the named rows of table.csv
#        run.sh --ci      run the rows whose unit is listed in units_in_ci.txt
#
# Each mutant is applied to its own copy of rtl/ in $BUILD_DIR/mutants/<id>, and the row's test
# runs against that copy. KILLED: the test failed, its cycle watchdog included. SURVIVED: the test
# passed. NOT BUILT (the copy did not compile) and TIMED OUT (the wall-clock limit) are no kill.
set -uo pipefail

self=$(realpath "$0")
cd "$(dirname "$self")/../.."
build_dir=${BUILD_DIR:-build}
table=${MUTANT_TABLE:-dv/mutants/table.csv}
units=dv/mutants/units_in_ci.txt
results=$build_dir/results
jobs=${MUTANT_JOBS:-$(nproc)}

# Run one mutant and record PASS when it is killed
run_one() {
  local id=$1
  local dir=$build_dir/mutants/$id
  local name=mutant_$id
  local file test verdict
  mkdir -p "$results"
  rm -f "$results/$name"

  file=$(python3 dv/mutants/mutate.py get "$table" "$id" file) || {
    echo "FAIL $name (not in the table)" | tee "$results/$name"
    return
  }
  test=$(python3 dv/mutants/mutate.py get "$table" "$id" test)
  if [ -z "$test" ]; then
    echo "FAIL $name (no test assigned)" | tee "$results/$name"
    return
  fi

  # Copy the RTL and apply the fault
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  if ! python3 dv/mutants/mutate.py apply "$table" "$id" "$dir/${file}" 2> "$dir/apply.log"; then
    echo "FAIL $name (refused: $(cat "$dir/apply.log"))" | tee "$results/$name"
    return
  fi

  # Run the row's test against the copy
  echo "mutant $id: $file, test $test"
  make --no-print-directory RTL_DIR="$dir/rtl" BUILD_DIR="$dir/build" "$test" > "$dir/test.log" 2>&1
  verdict=$(head -n 1 "$dir/build/results/$test" 2> /dev/null)
  if [ -z "$verdict" ]; then
    verdict=$(grep -xE "(PASS|FAIL) $test" "$dir/test.log" | tail -n 1)
  fi
  case "$verdict" in
    "PASS $test"*)
      echo "SURVIVED $id ($test)"
      echo "FAIL $name (survived $test)" > "$results/$name"
      ;;
    *"not built"*)
      echo "NOT BUILT $id ($test)"
      echo "FAIL $name (not built)" > "$results/$name"
      ;;
    *"timed out"*)
      echo "TIMED OUT $id ($test), which is no kill"
      echo "FAIL $name (wall-clock time-out, no kill)" > "$results/$name"
      ;;
    "FAIL $test"*)
      echo "KILLED $id ($test)"
      echo "PASS $name" > "$results/$name"
      ;;
    *)
      echo "NOT BUILT $id ($test did not run, see $dir/test.log)"
      echo "FAIL $name (test did not run)" > "$results/$name"
      ;;
  esac
}

# Choose the rows
if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
elif [ "${1:-}" = "--ci" ]; then
  if [ ! -f "$units" ]; then
    echo "missing $units"
    echo "0 passed, 1 failed"
    exit 1
  fi
  if ! grep -qv -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$units"; then
    echo "mutants: no unit has joined CI yet"
    echo "0 passed, 0 failed"
    exit 0
  fi
  if [ ! -f "$table" ]; then
    echo "missing $table"
    echo "0 passed, 1 failed"
    exit 1
  fi
  ids=$(python3 dv/mutants/mutate.py list "$table" "$units")
else
  ids="$*"
fi
if [ -z "$ids" ]; then
  echo "mutants: no rows to run"
  echo "0 passed, 0 failed"
  exit 0
fi

# Run them in parallel and count
echo "mutants: running $(echo $ids | wc -w) rows, $jobs at a time"
printf '%s\n' $ids | xargs -P "$jobs" -I{} "$self" --one {}
names=$(printf 'mutant_%s ' $ids)
dv/scripts/summarize.sh mutants "$results" dv/known_failures.txt $names
