dv/unit/canc/dln_canc_chk.sv
dv/unit/canc/dln_canc_bind.sv
dv/unit/canc/tb_canc_env.sv
dv/unit/canc/tb_dln_canc.sv
