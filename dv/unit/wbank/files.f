dv/unit/wbank/tb_wbank_bus.sv
dv/unit/wbank/tb_wbank_pkg.sv
dv/unit/wbank/dln_wbank_chk.sv
dv/unit/wbank/dln_wbank_bind.sv
dv/unit/wbank/tb_wbank_model.sv
dv/unit/wbank/tb_wbank_env.sv
dv/unit/wbank/tb_dln_wbank.sv
