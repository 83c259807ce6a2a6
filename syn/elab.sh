#!/usr/bin/env bash
# Structural elaboration check with Yosys
set -euo pipefail

filelist=$1
name=$2
outdir=$3
mkdir -p "$outdir"
log="$outdir/elab_$name.log"
netlist="$outdir/elab_$name.il"

# Read, flatten and check for latches, loops and multiple drivers
echo "elab: reading $filelist ($name build)"
if ! TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang -f $filelist --top dln_top
  hierarchy -check -top dln_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert -allow-tbuf
  write_rtlil $netlist
" > /dev/null; then
  echo "elab: $name build FAILED (see $log)"
  grep -iE "error|warning|assert" "$log" | head -40
  exit 1
fi

# Flag undriven nets: the frontend ties each one to x in a module-level connection
undriven=$(grep -E "^  connect .*[0-9]+'[01xz]*x" "$netlist" || true)
if [ -n "$undriven" ]; then
  echo "elab: $name build FAILED, undriven nets:"
  echo "$undriven" | head -40
  exit 1
fi
echo "elab: $name build passed"
