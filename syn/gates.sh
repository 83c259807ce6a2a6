#!/usr/bin/env bash
# Gate-level runs of the small build
set -euo pipefail
cd "$(dirname "$0")/.."

synth=${1:-build/synth}
unit=${GATES_UNIT:-top_small_hier}
out=${2:-build/gates}
test=${GATES_TEST:-dp_smoke}
seed=${GATES_SEED:-1}
jobs=${JOBS:-2}
mem_kb=$((${GATES_MEM_GB:-12} * 1024 * 1024))
mkdir -p "$out"

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

# List the netlists of a unit, those of the units in its black boxes first
unit_netlists() {
  local arg
  for arg in $(awk -v name="$1" '$1 == name {$1 = $2 = ""; print}' syn/units.list); do
    [[ $arg == sub:* ]] && unit_netlists "${arg#sub:}"
  done
  echo "$synth/$1/netlist.v"
}

# Check the tools and the netlists. Yosys, Verilator and Icarus are each capped at
# GATES_MEM_GB, because the machine is shared.
for tool in yosys verilator iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "gates: $tool is not available"; exit 1; }
done
mapfile -t netlists < <(unit_netlists "$unit" | awk '!seen[$0]++')
for netlist in "${netlists[@]}"; do
  if [ ! -f "$netlist" ]; then
    echo "gates: no netlist $netlist, run make synth SYNTH_UNITS=$unit first"
    exit 1
  fi
  echo "gates: netlist $netlist, $(grep -c "_ASAP7_75t_R " "$netlist" || true) cell instances"
done
modules=$(sed -n 's/^module \([^ (]*\).*/\1/p' "${netlists[@]}" | paste -sd' ' -)
cell_libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib*)
macro_libs=$(ls "$lib_dir"/fake*.lib)

# Give the cells their Liberty functions and flatten them into the design modules, whose
# hierarchy is kept so that each repeated part appears once
echo "gates: flattening the cells into $modules with Yosys"
{
  for lib in $cell_libs; do echo "read_liberty -ignore_miss_func $lib"; done
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  for netlist in "${netlists[@]}"; do echo "read_verilog $netlist"; done
  echo "hierarchy -top dln_top"
  echo "setattr -mod -set keep_hierarchy 1 $modules"
  echo "flatten -noscopeinfo"
  echo "opt_clean -purge"
  echo "write_verilog -noattr $out/gates.v"
} > "$out/flatten.ys"
failed=0
if ! (ulimit -v "$mem_kb" && TMPDIR=/tmp exec yosys -q -l "$out/flatten.log" -s "$out/flatten.ys") \
  > /dev/null 2>&1; then
  tail -5 "$out/flatten.log"
  echo "gates: Yosys FAILED (see $out/flatten.log)"
  failed=1
fi

# Build the top-level testbench on the netlist, with the packages it imports and without
# the bound checkers, which need the RTL hierarchy
grep -E '_pkg\.sv$|^-G' rtl/dln_small.f > "$out/rtl.f"
grep -v '^dv/unit/' dv/top/files.f > "$out/tb.f"
if [ "$failed" -ne 0 ]; then
  echo "gates: $test not run, no flattened netlist"
else
  echo "gates: building tb_top on the netlist with Verilator"
  if ! (ulimit -v "$mem_kb" && exec verilator --binary --timing --assert -Wno-fatal \
    -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -j "$jobs" -CFLAGS "-O1" \
    -Idv/common -DDLN_GATES --top-module tb_top -f "$out/rtl.f" "$out/gates.v" \
    syn/models/*.sv -f "$out/tb.f" --Mdir "$out/vl" -o ../Vtb) > "$out/verilator.log" 2>&1; then
    tail -20 "$out/verilator.log"
    echo "gates: Verilator build FAILED"
    failed=1
  else
    # Run one top-level test on the netlist
    echo "gates: running $test, seed $seed"
    mkdir -p "$out/$test"
    (cd "$out/$test" && ../Vtb +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
      +verilator+seed+"$seed") > "$out/$test/run.log" 2>&1 || true
    grep -E "MEASURE|^checks|^TEST" "$out/$test/run.log" | sed 's/^/  /'
    if ! grep -q "^TEST PASSED" "$out/$test/run.log"; then
      echo "gates: $test FAILED on the netlist (see $out/$test/run.log)"
      failed=1
    fi
  fi
fi

# Start every flop at X in Icarus and check the control outputs through reset
echo "gates: building the reset run with Icarus"
if ! (ulimit -v "$mem_kb" && exec iverilog -g2012 -o "$out/reset_x.vvp" -s tb_dln_reset_x \
  syn/test/tb_dln_reset_x.sv "${netlists[@]}" syn/models/*.sv "$cell_dir"/*RVT*.v "$cell_dir"/empty.v \
  ) > "$out/iverilog.log" 2>&1; then
  tail -20 "$out/iverilog.log"
  echo "gates: Icarus build FAILED"
  failed=1
else
  echo "gates: running the reset run"
  vvp -n "$out/reset_x.vvp" > "$out/reset_x.log" 2>&1 || true
  grep "^reset x\|^TEST" "$out/reset_x.log" | sed 's/^/  /'
  if ! grep -q "^TEST PASSED" "$out/reset_x.log"; then
    echo "gates: reset from X FAILED (see $out/reset_x.log)"
    failed=1
  fi
fi

if [ "$failed" -ne 0 ]; then
  echo "gates: FAILED"
  exit 1
fi
echo "gates: $test and the reset from X passed on the $unit netlist"
