#!/usr/bin/env bash
# Run every SymbiYosys proof under dv/formal and summarize
set -uo pipefail

build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-400}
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

# Run each task and read its verdict from the SymbiYosys log
passed=0
failed=0
known_failed=0
summary=()
start_all=$SECONDS
for run in "${runs[@]}"; do
  sby=${run%%:*}
  task=${run##*:}
  name=$(basename "$(dirname "$sby")")
  work="$out/${name}_$task"
  log="$out/${name}_$task.log"
  echo "formal: $name $task running"
  start=$SECONDS
  (cd "$(dirname "$sby")" && timeout "$limit" sby -f -d "$work" "$(basename "$sby")" "$task") \
    > "$log" 2>&1
  rc=$?
  took=$((SECONDS - start))
  verdict=$(grep -oE "DONE \([A-Z]+" "$log" | tail -1 | sed 's/DONE (//')
  [ "$rc" -eq 124 ] && verdict=TIMEOUT
  [ -z "$verdict" ] && verdict=ERROR
  how=$(awk -v t="$task" '
    $0 ~ "^" t ": depth" || /^depth/ {d = $NF}
    $0 ~ "^" t ": mode" || /^mode/ {m = $NF}
    END {
      if (m == "prove") print "unbounded, induction depth " d
      else if (m == "bmc") print "bounded to depth " d
      else print m " within depth " d
    }' "$sby")
  id="formal:$name:$task"
  if [ "$verdict" = PASS ] && [ "$rc" -eq 0 ]; then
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
  echo "formal: $line"
  summary+=("$line")
done

echo "formal: summary after $((SECONDS - start_all)) s"
printf '  %s\n' "${summary[@]}"
echo "known issues failing as listed: $known_failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
