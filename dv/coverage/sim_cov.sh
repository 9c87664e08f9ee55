#!/bin/sh
# Coverage run wrapper

# Give every run its own coverage file in its output folder, because run_tests.py starts every
# case from the same working folder.
out=.
for arg in "$@"; do
  case "$arg" in
    +out=*) out="${arg#+out=}" ;;
  esac
done
exec "$WF_COVERAGE_SIM" "$@" "+verilator+coverage+file+$out/coverage.dat"
