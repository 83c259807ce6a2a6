[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 70

[engines]
smtbmc yices

[script]
read_slang dln_ram_pkg.sv dln_ram_1r1w.sv dln_deskew_fifo.sv dln_deskew_formal.sv --top dln_deskew_formal
prep -top dln_deskew_formal

[files]
../../../rtl/dln_ram_pkg.sv
../../../rtl/dln_ram_1r1w.sv
../../../rtl/dln_deskew_fifo.sv
dln_deskew_formal.sv
