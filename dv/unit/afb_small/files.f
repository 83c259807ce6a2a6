-GN_ELEM=8
dv/unit/afb/dln_afb_chk.sv
dv/unit/afb/dln_afb_bind.sv
dv/unit/afb/tb_dln_afb.sv
dv/unit/afb_small/tb_dln_afb_small.sv
