dv/unit/qrd/tb_dln_qrd.sv
dv/unit/qrd/dln_qrd_chk.sv
dv/unit/qrd/dln_qrd_bind.sv
