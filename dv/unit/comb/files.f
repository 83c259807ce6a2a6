dv/unit/comb/dln_comb_chk.sv
dv/unit/comb/dln_comb_bind.sv
dv/unit/comb/tb_comb_env.sv
dv/unit/comb/tb_dln_comb.sv
