dv/unit/qrd_bsub/tb_qrd_bsub_pkg.sv
dv/unit/qrd_bsub/dln_qrd_bsub_chk.sv
dv/unit/qrd_bsub/dln_qrd_bsub_bind.sv
dv/unit/qrd_bsub/tb_qrd_bsub_env.sv
dv/unit/qrd_bsub/tb_dln_qrd_bsub.sv
