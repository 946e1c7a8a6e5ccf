#!/usr/bin/env bash
# Check that every file list, and every file it names, exists
#
# usage: check_files.sh RTL_DIR LIST... [-- FILE...]
#
# Lists are read as with -F (paths from the list's folder). A gfr_*.sv file in RTL_DIR that
# no list names is an error too, because lint and synthesis would not see it.
set -u

rtl_dir=$1
shift
lists=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  lists+=("$1")
  shift
done
[ $# -gt 0 ] && shift

missing=0
named=""

# Check the lists and their entries
for list in "${lists[@]}"; do
  if [ ! -f "$list" ]; then
    echo "missing file list $list"
    missing=1
    continue
  fi
  echo "checking $list"
  base=$(dirname "$list")
  while read -r entry; do
    file="$base/$entry"
    named="$named $(realpath -m "$file")"
    if [ ! -f "$file" ]; then
      echo "missing $file, named in $list"
      missing=1
    fi
  done < <(grep -v -e '^//' -e '^[[:space:]]*$' "$list")
done

# Check the other files
for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "missing $file"
    missing=1
  fi
done

# Find sources that no list names
for file in "$rtl_dir"/gfr_*.sv "$rtl_dir"/lib/*.sv "$rtl_dir"/macros/*.sv; do
  [ -f "$file" ] || continue
  case " $named " in
    *" $(realpath -m "$file") "*) ;;
    *)
      echo "$file is in no file list"
      missing=1
      ;;
  esac
done

if [ $missing -ne 0 ]; then
  exit 1
fi
echo "all listed files present"
