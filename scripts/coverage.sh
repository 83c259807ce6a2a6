#!/usr/bin/env bash
# Test suite on instrumented builds and RTL coverage report
set -uo pipefail

build=${1:-build/coverage}
logs="$build/logs"
export BUILD="$build" COVERAGE=1
rm -rf "$logs"
mkdir -p "$logs"

# Run the suite with line, branch and cover-point instrumentation
start=$SECONDS
bash scripts/run_tests.sh
suite=$?
echo "instrumented suite ran in $((SECONDS - start)) s"

# Collect the data of every passing test
data=()
missing=0
for rc in "$logs"/*.log.rc; do
  [ "$(cat "$rc")" = 0 ] || continue
  dat="${rc%.log.rc}.dat"
  if [ -f "$dat" ]; then
    data+=("$dat")
  else
    echo "COVERAGE FAIL: $(basename "${rc%.log.rc}") passed but wrote no coverage data"
    missing=1
  fi
done
echo "merging coverage data of ${#data[@]} passing tests"
if [ "${#data[@]}" -eq 0 ]; then
  echo "COVERAGE FAIL: no coverage data"
  exit 1
fi
verilator_coverage --write "$build/merged.dat" "${data[@]}" || exit 1

# Report the RTL figures and the cover points
report=0
python3 scripts/coverage_report.py "$build/merged.dat" --write-rtl "$build/rtl.dat" || report=$?

# Cross-check the totals with the tool and annotate the uncovered RTL
verilator_coverage --report summary "$build/rtl.dat" | grep -E "line|branch"
rm -rf "$build/annotate"
verilator_coverage --annotate "$build/annotate" --annotate-min 1 "$build/rtl.dat" > /dev/null ||
  echo "annotation failed, the figures above stand"
echo "annotated RTL in $build/annotate"

[ "$suite" -eq 0 ] || echo "COVERAGE FAIL: the test suite failed"
[ "$suite" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$report" -eq 0 ]
