#!/usr/bin/env bash
# Draw one-line RTL faults into the mutant table
#
# usage: draw.sh [COUNT [FILE...]]
#
# Lines are drawn with shuf from a stream keyed by the committed seed file, half in control
# logic and half in data, over the units named in rtl/gfr.f, or over the named unit files only,
# such as those of a new feature. Rows already in the table stay, and their lines are not drawn
# again.
set -euo pipefail

cd "$(dirname "$0")/../.."
count=${1:-30}
table=dv/mutants/table.csv
seed=$(cat dv/mutants/seed)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Random bytes for shuf, the same for every run with this seed
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$seed/$1" -nosalt < /dev/zero 2> /dev/null
}

# List the units
if [ $# -gt 1 ]; then
  shift
  units=$(printf '%s\n' "$@")
else
  units=$(grep -v -e '^//' -e '^[[:space:]]*$' rtl/gfr.f | grep '^gfr_' |
    grep -v -e '^gfr_pkg.sv$' -e '^gfr_top.sv$' | sed 's#^#rtl/#')
fi
echo "draw: $(echo "$units" | wc -l) unit files"
for file in $units; do
  if [ ! -f "$file" ]; then
    echo "draw: missing $file" >&2
    exit 1
  fi
done

# List candidate lines, leaving out those already drawn
python3 dv/mutants/mutate.py candidates $units > "$work/all.tsv"
if [ -f "$table" ]; then
  python3 - "$table" > "$work/taken.txt" << 'PY'
import csv, sys
rows = [line for line in open(sys.argv[1], encoding="utf-8") if not line.startswith("#")]
for row in csv.DictReader(rows):
    print(f"{row['file']}\t{row['line']}")
PY
else
  : > "$work/taken.txt"
fi
awk -F'\t' -v taken="$work/taken.txt" '
  BEGIN { while ((getline entry < taken) > 0) drawn[entry] = 1 }
  !(($1 "\t" $2) in drawn)' "$work/all.tsv" > "$work/free.tsv"
echo "draw: $(wc -l < "$work/all.tsv") candidate lines, $(wc -l < "$work/free.tsv") not yet drawn"

# Draw half from control lines and the rest from data lines
control=$((count / 2))
grep -P '\tcontrol\t' "$work/free.tsv" |
  shuf -n "$control" --random-source=<(random_stream control) > "$work/drawn.tsv" || true
data=$((count - $(wc -l < "$work/drawn.tsv")))
grep -P '\tdata\t' "$work/free.tsv" |
  shuf -n "$data" --random-source=<(random_stream data) >> "$work/drawn.tsv" || true
echo "draw: $(grep -cP '\tcontrol\t' "$work/drawn.tsv") control and" \
  "$(grep -cP '\tdata\t' "$work/drawn.tsv") data lines"

# Number the rows after the last one in the table
last=0
if [ -f "$table" ]; then
  last=$(grep -oE '^M[0-9]+' "$table" | sed 's/^M//' | sort -n | tail -n 1 || true)
  last=$((10#${last:-0}))
fi

# Pick a fault for each line and add its row
while IFS=$'\t' read -r file line kind operators text; do
  last=$((last + 1))
  id=$(printf 'M%02d' "$last")
  operator=$(echo "$operators" | tr ',' '\n' |
    shuf -n 1 --random-source=<(random_stream "$file:$line"))
  unit=$(basename "$file" .sv)
  python3 dv/mutants/mutate.py row "$table" "$id" "$unit" "$file" "$line" "$kind" "$operator"
  echo "draw: $id $file:$line $kind $operator"
done < "$work/drawn.tsv"
echo "draw: $table has $(grep -cE '^M[0-9]+' "$table") rows"
