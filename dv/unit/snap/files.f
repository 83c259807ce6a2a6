dv/unit/snap/dln_snap_chk.sv
dv/unit/snap/dln_snap_bind.sv
dv/unit/snap/tb_snap_env.sv
dv/unit/snap/tb_dln_snap.sv
