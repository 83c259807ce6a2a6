#!/usr/bin/env bash
# RAM wrapper check, as flops and as macro tiles
set -euo pipefail
cd "$(dirname "$0")/.."

out=${1:-build/ram-check}
command -v verilator > /dev/null || { echo "ram check: verilator is not available"; exit 1; }

for mode in flop macro; do
  dir=$out/$mode
  mkdir -p "$dir"
  defines=()
  [ "$mode" = macro ] && defines=(+define+DLN_RAM_MACROS syn/models/*.sv)
  echo "ram check: building the $mode wrappers"
  if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style -O1 -j "${JOBS:-2}" \
    --x-assign unique --x-initial unique --top-module tb_dln_ram \
    rtl/dln_ram_pkg.sv rtl/dln_ram_1r1w.sv rtl/dln_ram_sp.sv "${defines[@]}" \
    syn/test/tb_dln_ram_case.sv syn/test/tb_dln_ram.sv \
    --Mdir "$dir/obj" -o ../Vtb > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "ram check: build FAILED ($mode)"
    exit 1
  fi
  (cd "$dir" && ./Vtb +verilator+rand+reset+2 +verilator+seed+1) > "$dir/run.log" 2>&1 || true
  grep "^ram check" "$dir/run.log" | sed 's/^/  /'
  if ! grep -q "^TEST PASSED" "$dir/run.log"; then
    echo "ram check: FAILED ($mode)"
    exit 1
  fi
done
echo "ram check: passed as flops and as macro tiles"
