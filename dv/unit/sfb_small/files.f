-GN_USER=2
dv/unit/sfb/dln_sfb_chk.sv
dv/unit/sfb/dln_sfb_bind.sv
dv/unit/sfb/tb_dln_sfb.sv
dv/unit/sfb_small/tb_dln_sfb_small.sv
