dv/unit/power/dln_power_chk.sv
dv/unit/power/dln_power_bind.sv
dv/unit/power/tb_power_env.sv
dv/unit/power/tb_dln_power.sv
