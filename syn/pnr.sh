#!/usr/bin/env bash
# Block layout runner
set -euo pipefail
cd "$(dirname "$0")/.."
repo=$PWD

out=$(realpath -m "${1:-build/pnr}")
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
cores=${PNR_CORES:-2}
target=${PNR_TARGET:-finish}
max_cells=40000

command -v openroad > /dev/null || { echo "pnr: openroad is not available"; exit 1; }
command -v yosys > /dev/null || { echo "pnr: yosys is not available"; exit 1; }
[ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow in $FLOW_HOME"; exit 1; }

# Take the small build's sources, without its parameters
sources=$(grep -v '^-' rtl/dln_small.f | sed "s|^|$repo/|" | paste -sd ' ' -)

# Pick the blocks
blocks=$(grep -v '^\s*#' syn/pnr/blocks.list | awk -v only="${PNR_BLOCKS:-}" '
  NF && (only == "" || index(" " only " ", " " $1 " "))')
[ -n "$blocks" ] || { echo "pnr: no block matches '${PNR_BLOCKS:-}'"; exit 1; }

failed=0
while read -r name top rest; do
  params=()
  macros=()
  flow_vars=()
  for arg in $rest; do
    case "$arg" in
      flow:*) flow_vars+=("${arg#flow:}") ;;
      *=*) params+=("${arg%%=*}" "${arg#*=}") ;;
      *) echo "pnr: $name has an unknown field '$arg'"; exit 1 ;;
    esac
  done
  dir=$out/$name
  mkdir -p "$dir"

  # Find the RAM macros the wrappers pick, which slang reports as unknown modules
  slang_params=()
  for ((i = 0; i < ${#params[@]}; i += 2)); do
    slang_params+=(-G "${params[i]}=${params[i + 1]}")
  done
  slang -D SYNTHESIS -D DLN_RAM_MACROS --compat=vcs --top "$top" "${slang_params[@]}" $sources \
    < /dev/null > "$dir/slang.log" 2>&1 || true
  while read -r macro; do
    macros+=("$macro")
  done < <(grep -o "unknown module 'fake[a-z0-9_]*'" "$dir/slang.log" | cut -d"'" -f2 | sort -u)
  if grep -q "error:" "$dir/slang.log" && [ "$(grep -c "error:" "$dir/slang.log")" -ne \
    "$(grep -c "error: unknown module 'fake" "$dir/slang.log")" ]; then
    echo "pnr: $name FAILED to elaborate (see $dir/slang.log)"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $name ($top ${params[*]:-}, macros ${macros[*]:-none}) started at $(date +%H:%M), $cores cores, target $target"
  start=$SECONDS

  # Run synthesis alone first and stop a block that is too large to route
  flow() {
    env PNR_BLOCK="$name" PNR_TOP="$top" PNR_PARAMS="${params[*]:-}" PNR_SOURCES="$sources" \
      PNR_MACROS="${macros[*]:-}" WORK_HOME="$dir" NUM_CORES="$cores" \
      make -C "$dir" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$repo/syn/pnr/config.mk" \
      "${flow_vars[@]}" "$@" < /dev/null
  }
  if ! flow synth > "$dir/synth.log" 2>&1; then
    echo "pnr: $name FAILED in synthesis (see $dir/synth.log)"
    grep -E "ERROR|Error|error:" "$dir/synth.log" | head -5 | sed 's/^/  /'
    failed=$((failed + 1))
    continue
  fi
  stat=$dir/reports/asap7/$name/base/synth_stat.txt
  cells=$(awk '$NF == "cells" && $1 ~ /^[0-9]+$/ {print $1; exit}' "$stat" 2> /dev/null || true)
  if [ -z "$cells" ]; then
    echo "pnr: $name FAILED, no cell count in $stat"
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $name synthesized to $cells cells in $((SECONDS - start)) s"
  if [ "$cells" -gt "$max_cells" ]; then
    echo "pnr: $name FAILED, $cells cells is over $max_cells, split it"
    failed=$((failed + 1))
    continue
  fi
  [ "$target" = synth ] && continue

  if ! flow "$target" > "$dir/flow.log" 2>&1; then
    echo "pnr: $name FAILED in the flow after $((SECONDS - start)) s (see $dir/flow.log)"
    grep -E "^\[ERROR|^Error|Error:" "$dir/flow.log" | head -5 | sed 's/^/  /'
    failed=$((failed + 1))
    continue
  fi
  echo "pnr: $name done in $((SECONDS - start)) s"
done <<< "$blocks"

if [ "$failed" -ne 0 ]; then
  echo "pnr: $failed blocks FAILED"
  exit 1
fi
echo "pnr: every block ran, read the results with syn/pnr_report.py $out"
