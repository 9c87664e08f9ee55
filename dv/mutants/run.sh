#!/usr/bin/env bash
# Mutant runner
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
# The NPU's table by default; MUTANT_DIR selects another block's folder
mutant_dir=${MUTANT_DIR:-dv/mutants}
if [ "$mutant_dir" = dv/mutants ]; then
  build=${BUILD:-$root/build}/mutants
else
  build=${BUILD:-$root/build}/$(basename "$(dirname "$mutant_dir")")-mutants
fi
table=$root/$mutant_dir/mutants.tsv
waivers=$root/$mutant_dir/eqy/waivers.tsv
open_rows=$root/$mutant_dir/open.tsv
joined=$root/$mutant_dir/joined.txt
proofs=${MUTANT_PROOFS:-$build/proofs}
jobs=${MUTANT_JOBS:-2}
timeout=${MUTANT_TIMEOUT:-900}
opt=${MUTANT_OPT:--O0}
baseline=${MUTANT_BASELINE:-1}
want_rows=${MUTANT_ROWS:-30}

# Point every copy at the compiler cache of the unit and top-level builds.
# The Makefile sets the other cache options. Every copy builds the same
# unchanged modules with the same flags as make test-units, so a mutant
# recompiles only the files its line changes. The base folder covers the
# build folder and every copy inside it.
export CCACHE_DIR=${CCACHE_DIR:-${BUILD:-$root/build}/ccache}
export CCACHE_BASEDIR=${CCACHE_BASEDIR:-${BUILD:-$root/build}}

# Copy the tree for one run
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$dir/"
}

# Run one test in a copy and print its verdict
run_test() {
  local dir=$1 test=$2 log=$1/test.log status
  # Cap the memory of a run, so a mutant whose loop never ends aborts on its
  # own instead of taking the machine's memory
  ulimit -v $((8 * 1024 * 1024))
  local make_jobs=${JOBS:-$(($(nproc) / jobs))}
  [ "$make_jobs" -ge 1 ] || make_jobs=1
  case $test in
    unit-* | rdr-unit-*)
      # Judge on the whole make log, which holds the run's output and also
      # the abort message of a simulation that ran out of memory
      timeout "$timeout" make -C "$dir" "$test" BUILD="$dir/build" JOBS="$make_jobs" \
        UNIT_OPT="$opt" > "$log" 2>&1
      status=$?
      judge "$status" "$dir/build/$test/sim" "$dir/build/$test/build.log" "$log"
      ;;
    rdr-top:*)
      local case_name=${test#rdr-top:}
      timeout "$timeout" make -C "$dir" rdr-tb BUILD="$dir/build" JOBS="$make_jobs" \
        TOP_OPT="$opt" > "$log" 2>&1
      status=$?
      if [ $status -eq 0 ]; then
        timeout "$timeout" python3 "$dir/dv/rdr/run_tests.py" --sim "$dir/build/rdr-tb/sim" \
          --build "$dir/build/rdr-cases" "$case_name" >> "$log" 2>&1
        status=$?
      fi
      judge "$status" "$dir/build/rdr-tb/sim" "$dir/build/rdr-tb/build.log" "$log"
      ;;
    top:*)
      local name=${test#top:}
      timeout "$timeout" make -C "$dir" tb BUILD="$dir/build" JOBS="$make_jobs" \
        TOP_OPT="$opt" > "$log" 2>&1
      status=$?
      if [ $status -eq 0 ]; then
        timeout "$timeout" python3 "$dir/dv/run_tests.py" --sim "$dir/build/tb/sim" \
          --build "$dir/build/cases" "$name" >> "$log" 2>&1
        status=$?
      fi
      judge "$status" "$dir/build/tb/sim" "$dir/build/tb/build.log" "$log"
      ;;
    *) echo notest ;;
  esac
}

# Judge a run from its logs. A time-out or a run that ends without a verdict
# is no kill, and a build error only counts when Verilator or g++ reported it.
judge() {
  local status=$1 sim=$2 build_log=$3 run_log=$4
  if [ ! -x "$sim" ]; then
    if [ "$status" -eq 124 ]; then
      echo timeout
    elif grep -q "%Error\|error:" "$build_log" 2> /dev/null; then
      echo nobuild
    else
      echo broken
    fi
  elif [ "$status" -eq 124 ]; then
    echo timeout
  elif grep -q "TEST FAILED\|%Error" "$run_log" 2> /dev/null; then
    echo killed
  elif grep -q "std::bad_alloc\|Aborted\|Segmentation fault" "$run_log" 2> /dev/null; then
    # A mutant that makes the simulation run away until it aborts is caught by
    # the run ending without a verdict, as by the cycle watchdog
    echo killed
  elif [ "$status" -eq 0 ] && grep -q "TEST PASSED" "$run_log" 2> /dev/null; then
    echo survived
  else
    echo noverdict
  fi
}

# Apply one row to its own copy and run its test
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$build/m$id verdict found start=$SECONDS
  make_copy "$dir"

  # Find the old text with blanks collapsed and the line number only as a
  # hint. A row whose test has not joined CI yet is listed and not run.
  if [ -f "$joined" ] && ! grep -qx "$test" "$joined"; then
    verdict=waiting
    found=$line
  elif ! found=$(python3 "$root/dv/mutants/apply.py" "$dir/$file" "$line" "$old" "$new"); then
    verdict=gone
    found=$line
  elif cmp -s "$root/$file" "$dir/$file"; then
    verdict=gone
  elif [ -f "$build/base/fail-$test" ]; then
    verdict=nobase
  else
    verdict=$(run_test "$dir" "$test")
  fi

  # Mark proved or waived survivors
  if [ "$verdict" = survived ] &&
    { [ -f "$root/$mutant_dir/eqy/m$id.eqy" ] || [ -f "$root/$mutant_dir/eqy/m$id.sby" ]; }; then
    verdict=$(prove "$dir" "$id")
  elif [ "$verdict" = survived ] && [ -f "$waivers" ] &&
    cut -f1 "$waivers" | grep -qx "$id"; then
    verdict=survived-waived
  elif [ "$verdict" = survived ] && [ -f "$open_rows" ] &&
    cut -f1 "$open_rows" | grep -qx "$id"; then
    verdict=survived-open
  fi
  [ "$verdict" = gone ] && rm -rf "$dir"
  printf 'm%s\t%s\t%s:%s\t%s\t%ss\n' "$id" "$verdict" "$file" "$found" "$test" $((SECONDS - start))
}

# Prove a survivor equivalent with eqy, or with SymbiYosys for a sequential
# proof. The .eqy or .sby file reads the real RTL from gold/ and the mutant
# copy from gate/.
prove() {
  local dir=$1 id=$2
  local work=$dir/eqy
  local setup=$root/$mutant_dir/eqy/m$id.eqy
  local key
  [ -f "$setup" ] || setup=$root/$mutant_dir/eqy/m$id.sby

  # Reuse an earlier pass of the same proof on the same sources
  key=$(find "$root/rtl" "$dir/rtl" -name '*.v' -o -name '*.vh' | sort | xargs cat "$setup" |
    sha256sum | cut -c1-16)
  if [ -f "$proofs/m$id-$key" ]; then
    echo survived-equivalent
    return
  fi
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$root/rtl" "$work/gold"
  ln -s "$dir/rtl" "$work/gate"
  if [ "${setup##*.}" = sby ]; then
    (cd "$work" && timeout "$timeout" sby -f -d run "$setup") > "$work/eqy.log" 2>&1 &&
      grep -q "DONE (PASS" "$work/eqy.log"
  else
    (cd "$work" && timeout "$timeout" eqy -j "$(($(nproc) / jobs > 0 ? $(nproc) / jobs : 1))" \
      -d run "$setup") > "$work/eqy.log" 2>&1 &&
      grep -q "Successfully proved designs equivalent" "$work/eqy.log"
  fi
  if [ $? -eq 0 ]; then
    touch "$proofs/m$id-$key"
    echo survived-equivalent
  else
    echo survived-unproved
  fi
}

# Run the real tree against one test
run_base() {
  local test=$1
  # Keep colons out of the folder name, which make reads as a target separator
  local dir=$build/base/${test//:/-} verdict
  make_copy "$dir"
  verdict=$(run_test "$dir" "$test")
  if [ "$verdict" = survived ]; then
    echo "baseline $test: PASS"
  else
    echo "baseline $test: FAIL ($verdict), its rows are not judged"
    touch "$build/base/fail-$test"
  fi
}

if [ "${1:-}" = --row ]; then
  shift
  run_row "$@"
  exit 0
fi
if [ "${1:-}" = --base ]; then
  run_base "$2"
  exit 0
fi

only=${1:-}
start=$SECONDS
mkdir -p "$build" "$proofs"
rm -rf "$build/base"
mkdir -p "$build/base"
echo "mutants: $(($(wc -l < "$table") - 1)) rows, $jobs at a time, C++ $opt$(command -v ccache > /dev/null && echo " with ccache")," \
  "time-out ${timeout}s"

# Check that every test passes on the real tree first. This also fills the
# compiler cache with the unchanged modules.
if [ "$baseline" = 1 ]; then
  tail -n +2 "$table" | awk -F'\t' -v only="$only" '(only == "" || $1 == only) { print $7 }' |
    sort -u | { if [ -f "$joined" ]; then grep -Fx -f "$joined"; else cat; fi; } | xargs -P "$jobs" -I{} bash "$0" --base {}
fi

# Run the rows, several at a time
tail -n +2 "$table" | awk -F'\t' -v only="$only" '(only == "" || $1 == only)' |
  while IFS=$'\t' read -r id file line kind old new test; do
    printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
  done |
  xargs -0 -n 6 -P "$jobs" bash "$0" --row | sed -u 's/\tgone\t/\tline gone\t/' |
  tee "$build/results.log"
sort -V "$build/results.log" > "$build/results.tsv"

# Count kills and accepted survivors as passes, and lost lines apart
rows=$(grep -c . "$build/results.tsv")
gone=$(grep -c "	line gone	" "$build/results.tsv")
killed=$(grep -c "	killed	" "$build/results.tsv")
accepted=$(grep -c "	survived-equivalent	\|	survived-waived	" "$build/results.tsv")
survived=$(grep -c "	survived	\|	survived-unproved	" "$build/results.tsv")
open=$(grep -c "	survived-open	" "$build/results.tsv")
waiting=$(grep -c "	waiting	" "$build/results.tsv")
live=$((rows - gone - waiting))
other=$((live - killed - accepted - survived - open))
echo "mutants: $live live rows, $gone with their line gone, $killed killed," \
  "$accepted equivalent or waived, $survived survived, $other not judged, $((SECONDS - start))s"
if [ "$waiting" -gt 0 ]; then
  echo "mutants: $waiting rows wait for their unit's tests to join CI ($mutant_dir/joined.txt)"
fi

# Survivors of rows drawn after their unit's tests were written stay in the
# table as known issues (dv/mutants/open.tsv) and are reported, not counted
if [ "$open" -gt 0 ]; then
  echo "mutants: $open open survivors, listed as known issues:"
  grep "	survived-open	" "$build/results.tsv" | cut -f1,3 | sed 's/^/  /'
fi

# A table short of live rows fails as one check until draw.sh adds rows
short=0
if [ -z "$only" ] && [ "$((live + waiting))" -lt "$want_rows" ]; then
  echo "mutants: only $live live rows of $want_rows, run dv/mutants/draw.sh to add rows"
  short=1
fi
echo "$((killed + accepted)) passed, $((survived + other + short)) failed"
[ "$live" -gt 0 ] && [ $((survived + other + short)) -eq 0 ]
