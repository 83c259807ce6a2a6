dv/unit/sfb/dln_sfb_chk.sv
dv/unit/sfb/dln_sfb_bind.sv
dv/unit/sfb/tb_dln_sfb.sv
