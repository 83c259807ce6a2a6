#!/usr/bin/env bash
# Run every unit and top-level test and summarize
set -uo pipefail

build=${BUILD:-build}
jobs=${TEST_JOBS:-$(nproc)}
logs="$build/logs"
mkdir -p "$logs"

known=$(grep -v '^\s*#' dv/known_issues.list 2>/dev/null | awk 'NF {print $1}')
is_known() { grep -qx "$1" <<< "$known"; }

# Run one test id, write its verdict to the log folder
run_one() {
  local id=$1
  local kind cfg test seed
  IFS=: read -r kind cfg test seed <<< "$id"
  local log="$logs/${id//:/_}.log"
  local status=0
  local data="$build/top-$cfg/$test/coverage.dat"
  [ "$kind" = unit ] && data="$build/unit-$cfg/coverage.dat"
  rm -f "$data" "$logs/${id//:/_}.dat"
  local start=$SECONDS
  if [ "$kind" = unit ]; then
    make --no-print-directory "unit-$cfg" BUILD="$build" > "$log" 2>&1 || status=$?
  else
    make --no-print-directory top CFG="$cfg" TEST="$test" SEED="$seed" BUILD="$build" > "$log" 2>&1 || status=$?
  fi

  # Keep an instrumented run's coverage data under the test id
  if [ -n "${COVERAGE:-}" ] && [ -f "$data" ]; then
    mv "$data" "$logs/${id//:/_}.dat"
  fi
  echo "$((SECONDS - start))" > "$log.seconds"
  echo "$status" > "$log.rc"
}
export -f run_one
export build logs

# Collect unit tests and top-level tests
ids=()
for dir in dv/unit/*/; do
  ids+=("unit:$(basename "$dir")::")
done
configs=$(grep -v '^\s*#' dv/top/tests.list 2>/dev/null | awk 'NF {print $1}' | sort -u)
while read -r cfg test seed; do
  [ -z "${cfg:-}" ] && continue
  case "$cfg" in \#*) continue ;; esac
  ids+=("top:$cfg:$test:${seed:-1}")
done < <(cat dv/top/tests.list 2>/dev/null)

# Build the top-level testbenches once per build
for cfg in $configs; do
  echo "building tb_top for the $cfg build"
  if ! make --no-print-directory "tb-$cfg" BUILD="$build" > "$logs/tb-$cfg.log" 2>&1; then
    echo "build of tb_top ($cfg) failed, see $logs/tb-$cfg.log"
    tail -20 "$logs/tb-$cfg.log"
  fi
done

echo "running ${#ids[@]} tests, $jobs at a time"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"; echo "finished {}"' _ {}

# Summarize
passed=0
failed=0
known_failed=0
for id in "${ids[@]}"; do
  log="$logs/${id//:/_}.log"
  rc=$(cat "$log.rc" 2>/dev/null || echo 99)
  IFS=: read -r kind cfg test seed <<< "$id"
  if [ "$kind" = unit ]; then name="unit:$cfg"; else name="top:$cfg:$test"; fi
  if [ "$rc" = 0 ]; then
    passed=$((passed + 1))
    echo "PASS  $name"
    is_known "$name" && echo "      listed as a known issue but passed: take it off dv/known_issues.list"
  elif is_known "$name"; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $name (listed known issue, see dv/known_issues.list)"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log $log)"
    grep -E "FAIL|Error|error|Assertion" "$log" | head -5 | sed 's/^/      /'
  fi
done
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
