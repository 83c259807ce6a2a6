#!/usr/bin/env bash
# Gate-level runs of the small build
set -euo pipefail
cd "$(dirname "$0")/.."

netlist=${1:-build/synth/top_small/netlist.v}
out=${2:-build/gates}
test=${GATES_TEST:-dp_smoke}
seed=${GATES_SEED:-1}
jobs=${JOBS:-2}
mkdir -p "$out"

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Check the tools and the netlist
for tool in yosys verilator iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "gates: $tool is not available"; exit 1; }
done
if [ ! -f "$netlist" ]; then
  echo "gates: no netlist at $netlist, run make synth SYNTH_UNITS=top_small first"
  exit 1
fi
cell_libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib*)
macro_libs=$(ls "$lib_dir"/fake*.lib)
echo "gates: netlist $netlist, $(grep -c "_ASAP7_75t_R " "$netlist" || true) cell instances"

# Give the cells their Liberty functions and flatten them into the netlist
echo "gates: flattening the cells with Yosys"
{
  for lib in $cell_libs; do echo "read_liberty -ignore_miss_func $lib"; done
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  echo "read_verilog $netlist"
  echo "hierarchy -top dln_top"
  echo "flatten"
  echo "write_verilog -noattr $out/gates.v"
} > "$out/flatten.ys"
if ! TMPDIR=/tmp yosys -q -l "$out/flatten.log" -s "$out/flatten.ys" > /dev/null 2>&1; then
  echo "gates: Yosys FAILED (see $out/flatten.log)"
  grep -E "ERROR" "$out/flatten.log" | head -5
  exit 1
fi

# Build the top-level testbench on the netlist, with the packages it imports and without
# the bound checkers, which need the RTL hierarchy
echo "gates: building tb_top on the netlist with Verilator"
grep -E '_pkg\.sv$|^-G' rtl/dln_small.f > "$out/rtl.f"
grep -v '^dv/unit/' dv/top/files.f > "$out/tb.f"
if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 \
  --x-assign unique --x-initial unique -j "$jobs" -CFLAGS "-O1" -Idv/common \
  -DDLN_GATES --top-module tb_top -f "$out/rtl.f" "$out/gates.v" syn/models/*.sv \
  -f "$out/tb.f" --Mdir "$out/vl" -o ../Vtb > "$out/verilator.log" 2>&1; then
  tail -20 "$out/verilator.log"
  echo "gates: Verilator build FAILED"
  exit 1
fi

# Run one top-level test on the netlist
echo "gates: running $test, seed $seed"
mkdir -p "$out/$test"
(cd "$out/$test" && ../Vtb +TEST="$test" +SEED="$seed" +verilator+rand+reset+2 \
  +verilator+seed+"$seed") > "$out/$test/run.log" 2>&1 || true
grep -E "MEASURE|^checks|^TEST" "$out/$test/run.log" | sed 's/^/  /'
if ! grep -q "^TEST PASSED" "$out/$test/run.log"; then
  echo "gates: $test FAILED on the netlist (see $out/$test/run.log)"
  exit 1
fi

# Start every flop at X in Icarus and check the control outputs through reset
echo "gates: building the reset run with Icarus"
if ! iverilog -g2012 -o "$out/reset_x.vvp" -s tb_dln_reset_x syn/test/tb_dln_reset_x.sv \
  "$netlist" syn/models/*.sv "$cell_dir"/*RVT*.v "$cell_dir"/empty.v > "$out/iverilog.log" 2>&1; then
  tail -20 "$out/iverilog.log"
  echo "gates: Icarus build FAILED"
  exit 1
fi
echo "gates: running the reset run"
vvp -n "$out/reset_x.vvp" > "$out/reset_x.log" 2>&1 || true
grep "^reset x\|^TEST" "$out/reset_x.log" | sed 's/^/  /'
if ! grep -q "^TEST PASSED" "$out/reset_x.log"; then
  echo "gates: reset from X FAILED (see $out/reset_x.log)"
  exit 1
fi
echo "gates: $test and the reset from X passed on the netlist"
