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
rtl_units=" ${GATES_RTL-afb_branch afb_fft cmac_small qrd_icell} "
mem_kb=$((${GATES_MEM_GB:-10} * 1024 * 1024))
rm -rf "$out"
mkdir -p "$out/netlist" "$out/rtl"
: > "$out/params.txt"

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_dir=$FLOW_HOME/platforms/asap7/verilog/stdcell

unit_field() {
  awk -v name="$1" -v field="$2" '$1 == name {print $field}' syn/units.list
}

# List the gate-level units, those in a unit's black boxes first. A unit named in
# GATES_RTL is left out with everything below it, and its parent is noted.
declare -A rtl_parent=()
gate_units() {
  local arg sub
  for arg in $(awk -v name="$1" '$1 == name {$1 = $2 = ""; print}' syn/units.list); do
    [[ $arg == sub:* ]] || continue
    sub=${arg#sub:}
    if [[ $rtl_units == *" $sub "* ]]; then
      echo "rtl $sub $1"
    else
      gate_units "$sub"
    fi
  done
  echo "gate $1"
}

# Check the tools, the netlists and the parts named for RTL. Every tool below is capped at
# GATES_MEM_GB, because the machine is shared.
for tool in yosys verilator iverilog vvp slang python3; do
  command -v "$tool" > /dev/null || { echo "gates: $tool is not available"; exit 1; }
done
units=()
while read -r kind name parent; do
  if [ "$kind" = rtl ]; then
    rtl_parent[$name]=$parent
  else
    units+=("$name")
  fi
done < <(gate_units "$unit" | awk '!seen[$0]++')
for name in $rtl_units; do
  if [ -z "${rtl_parent[$name]:-}" ]; then
    echo "gates: $name in GATES_RTL is not a part of $unit"
    exit 1
  fi
done
gate_cells=0
netlists=()
for name in "${units[@]}"; do
  netlist=$synth/$name/netlist.v
  netlists+=("$netlist")
  if [ ! -f "$netlist" ]; then
    echo "gates: no netlist $netlist, run make synth SYNTH_UNITS=$unit first"
    exit 1
  fi
  count=$(grep -c "_ASAP7_75t_R " "$netlist" || true)
  echo "gates: gate level $name, $count cells per instance"
done

# Find the parameters that the small build gives each part simulated from its RTL. The
# netlists hold these parts as black boxes without parameters, so the differing ones are
# put back on the instances, and any other mismatch stops the run.
fills=()
parents=()
for name in $rtl_units; do
  parent=${rtl_parent[$name]}
  fills+=("$(unit_field "$name" 2):$(unit_field "$parent" 2)")
  parents+=(--unit "$(unit_field "$parent" 2)")
done
if [ ${#fills[@]} -gt 0 ]; then
  if ! python3 syn/gates_params.py --file-list rtl/dln_small.f --top dln_top "${parents[@]}" \
    "${fills[@]}" > "$out/params.txt"; then
    echo "gates: FAILED, the RTL parts do not match the small build"
    exit 1
  fi
fi

# Count the instances of every part, and put the parameters on those simulated from RTL
declare -A instances=()
for name in "${units[@]}"; do
  cp "$synth/$name/netlist.v" "$out/netlist/$name.v"
done
while read -r module expected overrides; do
  [ -n "$module" ] || continue
  found=$(cat "$out"/netlist/*.v | grep -c "^ *$module " || true)
  if [ "$found" -ne "$expected" ]; then
    echo "gates: FAILED, the netlists hold $found $module boxes, the small build $expected"
    exit 1
  fi
  instances[$module]=$expected
  if [ -n "$overrides" ]; then
    assignments=$(tr ' ' '\n' <<< "$overrides" | sed 's/^\([^=]*\)=\(.*\)/.\1(\2)/' | paste -sd, -)
    sed -i "s/^\( *\)$module /\1$module #($assignments) /" "$out"/netlist/*.v
  fi
done < "$out/params.txt"
for name in "${units[@]}"; do
  module=$(unit_field "$name" 2)
  if [ "$name" = "$unit" ]; then
    instances[$module]=1
  else
    instances[$module]=$(cat "$out"/netlist/*.v | grep -c "^ *$module " || true)
  fi
  cells=$(grep -c "_ASAP7_75t_R " "$synth/$name/netlist.v" || true)
  gate_cells=$((gate_cells + cells * ${instances[$module]}))
done
rtl_cells=0
for name in $rtl_units; do
  module=$(unit_field "$name" 2)
  cells=$(grep -c "_ASAP7_75t_R " "$synth/$name/netlist.v" 2> /dev/null || true)
  cells=${cells:-0}
  echo "gates: RTL $name ($module), ${instances[$module]} instances of $cells cells"
  rtl_cells=$((rtl_cells + cells * ${instances[$module]}))
done
echo "gates: $gate_cells cells at gate level, $rtl_cells cells' worth from RTL"
modules=$(sed -n 's/^module \([^ (]*\).*/\1/p' "$out"/netlist/*.v | paste -sd' ' -)
cell_libs=$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_*.lib*)
macro_libs=$(ls "$lib_dir"/fake*.lib)

# Pick the RTL files of the parts, leaving out every module that a netlist defines
grep -E '_pkg\.sv$|^-G' rtl/dln_small.f > "$out/rtl.f"
for file in $(grep -vE '_pkg\.sv$|^-G' rtl/dln_small.f); do
  module=$(sed -n 's/^module \([a-z0-9_]*\).*/\1/p' "$file" | head -1)
  [[ " $modules " == *" $module "* ]] || echo "$file" >> "$out/rtl.f"
done

failed=0

# Translate each RTL part for Icarus with its parameters, without mapping it to cells
rtl_parts=()
while read -r module expected overrides; do
  [ -n "$module" ] || continue
  args=()
  for assignment in $overrides; do args+=(-G "$assignment"); done
  {
    echo "read_slang -D DLN_RAM_MACROS --ignore-assertions --top $module ${args[*]} -f rtl/dln_small.f"
    echo "hierarchy -top $module"
    echo "proc"
    echo "flatten"
    echo "opt_clean"
    echo "write_verilog -noattr $out/rtl/$module.v"
  } > "$out/rtl/$module.ys"
  if ! (ulimit -v "$mem_kb" && TMPDIR=/tmp exec yosys -q -l "$out/rtl/$module.log" \
    -s "$out/rtl/$module.ys") > /dev/null 2>&1; then
    echo "gates: Yosys FAILED on the RTL of $module (see $out/rtl/$module.log)"
    failed=1
  fi
  rtl_parts+=("$out/rtl/$module.v")
done < "$out/params.txt"

# Start every flop at X in Icarus and check the control outputs through reset. The
# netlists go in without the parameters, which the translated parts already carry.
echo "gates: building the reset run with Icarus"
start=$SECONDS
if ! (ulimit -v "$mem_kb" && exec /usr/bin/time -f "gates: Icarus took %e s %M KB" \
  iverilog -g2012 -o "$out/reset_x.vvp" -s tb_dln_reset_x \
  syn/test/tb_dln_reset_x.sv "${netlists[@]}" "${rtl_parts[@]}" syn/models/*.sv \
  "$cell_dir"/*RVT*.v "$cell_dir"/empty.v) > "$out/iverilog.log" 2>&1; then
  tail -20 "$out/iverilog.log"
  echo "gates: Icarus build FAILED after $((SECONDS - start)) s"
  failed=1
else
  tail -1 "$out/iverilog.log"

  # Stop on any port that the RTL parts connect with the wrong width
  if grep -E "expects [0-9]+ bit" "$out/iverilog.log"; then
    echo "gates: FAILED, a port width differs between the netlist and the RTL parts"
    failed=1
  fi
  echo "gates: running the reset run"
  (ulimit -v "$mem_kb" && exec /usr/bin/time -f "gates: vvp took %e s %M KB" \
    vvp -n "$out/reset_x.vvp") > "$out/reset_x.log" 2>&1 || true
  tail -1 "$out/reset_x.log"
  grep "^reset x\|^TEST" "$out/reset_x.log" | sed 's/^/  /'
  if ! grep -q "^TEST PASSED" "$out/reset_x.log"; then
    echo "gates: reset from X FAILED (see $out/reset_x.log)"
    failed=1
  fi
fi

# Give the cells their Liberty functions and flatten them into the design modules, whose
# hierarchy is kept so that each repeated part appears once. The RTL parts stay unknown
# to Yosys and pass through as instances.
echo "gates: flattening the cells into $modules with Yosys"
{
  for lib in $cell_libs; do echo "read_liberty -ignore_miss_func $lib"; done
  for lib in $macro_libs; do echo "read_liberty -lib $lib"; done
  for name in "${units[@]}"; do echo "read_verilog $out/netlist/$name.v"; done
  echo "hierarchy -top dln_top"
  echo "setattr -mod -set keep_hierarchy 1 $modules"
  echo "flatten -noscopeinfo"
  echo "opt_clean -purge"
  echo "write_verilog -noattr $out/gates.v"
} > "$out/flatten.ys"
start=$SECONDS
if ! (ulimit -v "$mem_kb" && TMPDIR=/tmp exec /usr/bin/time -f "%e s %M KB" \
  yosys -q -l "$out/flatten.log" -s "$out/flatten.ys") > "$out/flatten.time" 2>&1; then
  tail -5 "$out/flatten.log"
  echo "gates: Yosys FAILED after $((SECONDS - start)) s (see $out/flatten.log)"
  failed=1
else
  echo "gates: Yosys took $(tail -1 "$out/flatten.time")"
fi

# Build the top-level testbench on the netlist, with the packages it imports and without
# the bound checkers, which need the RTL hierarchy
grep -v '^dv/unit/' dv/top/files.f > "$out/tb.f"
if [ "$failed" -ne 0 ]; then
  echo "gates: $test not run, no flattened netlist"
else
  echo "gates: building tb_top on the netlist with Verilator"
  start=$SECONDS
  if ! (ulimit -v "$mem_kb" && exec /usr/bin/time -f "gates: Verilator took %e s %M KB" \
    verilator --binary --timing --assert -Wno-fatal \
    -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -j "$jobs" -CFLAGS "-O1" \
    -Idv/common -DDLN_GATES -DDLN_RAM_MACROS --top-module tb_top -f "$out/rtl.f" \
    "$out/gates.v" syn/models/*.sv -f "$out/tb.f" --Mdir "$out/vl" -o ../Vtb) \
    > "$out/verilator.log" 2>&1; then
    tail -20 "$out/verilator.log"
    echo "gates: Verilator build FAILED after $((SECONDS - start)) s"
    failed=1
  else
    tail -1 "$out/verilator.log"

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

if [ "$failed" -ne 0 ]; then
  echo "gates: FAILED"
  exit 1
fi
echo "gates: $test and the reset from X passed on the $unit netlist"
