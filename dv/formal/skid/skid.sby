[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang dln_pkg.sv dln_ram_pkg.sv dln_proto_pkg.sv dln_sfb_pkg.sv dln_ram_1r1w.sv dln_sfb_skid.sv dln_skid_formal.sv --top dln_skid_formal
prep -top dln_skid_formal

[files]
../../../rtl/dln_pkg.sv
../../../rtl/dln_ram_pkg.sv
../../../rtl/dln_proto_pkg.sv
../../../rtl/dln_sfb_pkg.sv
../../../rtl/dln_ram_1r1w.sv
../../../rtl/dln_sfb_skid.sv
dln_skid_formal.sv
