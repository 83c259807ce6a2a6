# Unit synthesis with Yosys
yosys -import

set top $::env(UNIT_TOP)
set out $::env(UNIT_DIR)

set lib_args {}
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
}

# Read the cells and macros as black boxes, then the RTL with the macro mapping on
foreach lib [concat $::env(CELL_LIBS) $::env(MACRO_LIBS)] {
  read_liberty -lib $lib
}
set slang_args [list -D DLN_RAM_MACROS --ignore-assertions --top $top]
foreach param $::env(UNIT_PARAMS) {
  lappend slang_args -G $param
}
foreach module $::env(UNIT_BLACKBOXES) {
  lappend slang_args --blackboxed-module $module
}
read_slang {*}$slang_args -f $::env(FILE_LIST) {*}$::env(UNIT_FILES)
hierarchy -check -top $top

# Build Booth multipliers and Kogge-Stone carry chains
synth -flatten -booth -noabc -top $top \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge

# Name each flop after the register it holds
yosys rename -wire

# Map flops, then logic against the clock period
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero

# Skip the choice computation of the default script, which takes minutes on a
# multiplier tree for little gain before placement
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -D $::env(CLOCK_PERIOD) -constr $out/abc.constr {*}$lib_args {*}$dont_use_args \
  -script "+strash;dc2;&get,-n;&nf,{D};&put;buffer,-c;upsize,{D};dnsize,{D}"

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

check -assert -mapped
tee -q -o $out/stat.txt stat {*}$lib_args

# Macro count and area on their own
tee -q -o $out/macros.txt stat {*}$lib_args t:fake*

# Drop the black boxes, which have their own units, so the netlist links alone.
# A unit timed whole with their netlists keeps them, without the parameters that the
# netlists no longer take.
if {![info exists ::env(UNIT_KEEP_BLACKBOXES)] || $::env(UNIT_KEEP_BLACKBOXES) eq ""} {
  foreach module $::env(UNIT_BLACKBOXES) {
    delete t:$module
  }
} else {
  foreach module $::env(UNIT_BLACKBOXES) {
    tee -q -o $out/box.il dump t:$module
    set dump [open $out/box.il]
    set names [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $dump]]
    close $dump
    foreach {line name} $names {
      setparam -unset $name t:$module
    }
  }
}
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
