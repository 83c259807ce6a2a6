[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang dln_pkg.sv dln_commit_ctrl.sv dln_commit_formal.sv --top dln_commit_formal
prep -top dln_commit_formal

[files]
../../../rtl/dln_pkg.sv
../../../rtl/dln_commit_ctrl.sv
dln_commit_formal.sv
