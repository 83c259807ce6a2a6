[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 140

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang dln_pkg.sv dln_ram_pkg.sv dln_qrd_pkg.sv dln_ram_1r1w.sv dln_snap.sv dln_snap_formal.sv --top dln_snap_formal
prep -top dln_snap_formal

[files]
../../../rtl/dln_pkg.sv
../../../rtl/dln_ram_pkg.sv
../../../rtl/dln_qrd_pkg.sv
../../../rtl/dln_ram_1r1w.sv
../../../rtl/dln_snap.sv
dln_snap_formal.sv
