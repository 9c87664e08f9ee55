#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run its test
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/mutants
table=$root/dv/mutants/mutants.tsv
jobs=${MUTANT_JOBS:-2}
only=${1:-}
mkdir -p "$build"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/m$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"

  # Apply the fault to the copy; the original line must still be there
  if ! python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
if line > len(text) or text[line - 1].strip() != old.strip():
    sys.exit(1)
indent = text[line - 1][: len(text[line - 1]) - len(text[line - 1].lstrip())]
text[line - 1] = indent + new
open(path, "w").write("\n".join(text))
PY
  then
    echo "m$id	gone	$file:$line"
    return
  fi

  # Run the test that must catch it
  local log=$dir/test.log verdict
  case $test in
    unit-*)
      make -C "$dir" "$test" BUILD="$dir/build" > "$log" 2>&1
      status=$?
      if grep -q "TEST PASSED" "$dir/build/$test/run.log" 2>/dev/null && [ $status -eq 0 ]; then
        verdict=survived
      elif [ -x "$dir/build/$test/sim" ]; then
        verdict=killed
      else
        verdict=nobuild
      fi
      ;;
    top:*)
      local name=${test#top:}
      if make -C "$dir" tb BUILD="$dir/build" > "$log" 2>&1; then
        python3 "$dir/dv/run_tests.py" --sim "$dir/build/tb/sim" --build "$dir/build/cases" "$name" \
          >> "$log" 2>&1
        if [ $? -eq 0 ]; then verdict=survived; else verdict=killed; fi
      else
        verdict=nobuild
      fi
      ;;
    *) verdict=notest ;;
  esac
  echo "m$id	$verdict	$file:$line	$test"
}
export -f run_one
export build root

# Run the table, several mutants at a time
tail -n +2 "$table" | awk -F'\t' -v only="$only" '(only == "" || $1 == only)' \
  | while IFS=$'\t' read -r id file line kind old new test; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
    done \
  | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | tee "$build/results.tsv"

killed=$(grep -c "	killed	" "$build/results.tsv")
survived=$(grep -c "	survived	" "$build/results.tsv")
other=$(grep -vc "	killed	\|	survived	" "$build/results.tsv")
echo "mutants: $killed killed, $survived survived, $other not run"
echo "$killed passed, $((survived + other)) failed"
