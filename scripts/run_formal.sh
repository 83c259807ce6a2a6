#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal and summarize
set -uo pipefail

build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-400}
jobs=${FORMAL_JOBS:-$(( $(nproc) / 2 ))}
[ "$jobs" -lt 1 ] && jobs=1
mkdir -p "$build/formal"
out=$(cd "$build/formal" && pwd)

# Tools the proofs need
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: required tool $tool is not available"
    exit 1
  fi
done

known=$(grep -v '^\s*#' dv/known_issues.list 2>/dev/null | awk 'NF {print $1}')
is_known() { grep -qx "$1" <<< "$known"; }

# Collect proofs and their tasks
runs=()
for sby in dv/formal/*/*.sby; do
  [ -e "$sby" ] || continue
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$sby")
  for task in $tasks; do
    runs+=("$sby:$task")
  done
done
if [ ${#runs[@]} -eq 0 ]; then
  echo "formal: no proofs found under dv/formal"
  exit 1
fi

# Run one task and write its verdict line beside its log
run_task() {
  local run=$1
  local sby=${run%%:*}
  local task=${run##*:}
  local name
  name=$(basename "$(dirname "$sby")")
  local work="$out/${name}_$task"
  local log="$out/${name}_$task.log"
  echo "formal: $name $task running"
  local start=$SECONDS
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$work" "$(basename "$sby")" "$task") \
    > "$log" 2>&1
  local rc=$?
  local took=$((SECONDS - start))
  local verdict
  verdict=$(grep -oE "DONE \([A-Z]+" "$log" | tail -1 | sed 's/DONE (//')
  [ "$rc" -eq 124 ] && verdict=TIMEOUT
  [ -z "$verdict" ] && verdict=ERROR
  local how
  how=$(awk -v t="$task" '
    $0 ~ "^" t ": depth" || /^depth/ {d = $NF}
    $0 ~ "^" t ": mode" || /^mode/ {m = $NF}
    END {
      if (m == "prove") print "unbounded, induction depth " d
      else if (m == "bmc") print "bounded to depth " d
      else print m " within depth " d
    }' "$sby")
  local id="formal:$name:$task"
  local state=FAIL
  [ "$verdict" = PASS ] && [ "$rc" -eq 0 ] && state=PASS
  echo "$state|$id|$verdict|$how|$took|$log" > "$log.verdict"
  echo "formal: $state $id ($how, ${took} s)"
}
export -f run_task
export out limit

# Run the tasks side by side, each prove task takes two cores (base case and induction)
start_all=$SECONDS
rm -f "$out"/*.verdict
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -I{} bash -c 'run_task "$1"' _ {}

# Read the verdicts in task order
passed=0
failed=0
known_failed=0
summary=()
for run in "${runs[@]}"; do
  sby=${run%%:*}
  task=${run##*:}
  name=$(basename "$(dirname "$sby")")
  log="$out/${name}_$task.log"
  if [ -f "$log.verdict" ]; then
    IFS='|' read -r state id verdict how took log < "$log.verdict"
  else
    state=FAIL id="formal:$name:$task" verdict=ERROR how="no verdict" took=0
  fi
  if [ "$state" = PASS ]; then
    passed=$((passed + 1))
    line="PASS  $id ($how, ${took} s)"
    is_known "$id" && line="$line, listed as a known issue but passed: take it off dv/known_issues.list"
  elif is_known "$id"; then
    known_failed=$((known_failed + 1))
    line="KNOWN $id $verdict ($how, ${took} s, listed known issue)"
  else
    failed=$((failed + 1))
    line="FAIL  $id $verdict ($how, ${took} s, log $log)"
    grep -E "failed assertion|unreached cover|ERROR" "$log" | head -5 | sed 's/^/      /'
  fi
  summary+=("$line")
done

echo "formal: summary after $((SECONDS - start_all)) s"
printf '  %s\n' "${summary[@]}"
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
