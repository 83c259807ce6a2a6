+incdir+dv/top/tests
dv/common/dln_tb_if.sv
dv/common/dln_tb_pkg.sv
dv/common/dln_scene_pkg.sv
dv/top/dln_ref_model.sv
dv/top/dln_stage_tap.sv
dv/top/dln_env.sv
dv/top/dln_port_chk.sv
dv/top/tb_top.sv
dv/unit/ingress/dln_ingress_chk.sv
dv/unit/ingress/dln_ingress_lane_chk.sv
dv/unit/ingress/dln_ingress_bind.sv
dv/unit/comb/dln_comb_chk.sv
dv/unit/comb/dln_comb_bind.sv
dv/unit/canc/dln_canc_chk.sv
dv/unit/canc/dln_canc_bind.sv
dv/unit/wbank/dln_wbank_chk.sv
dv/unit/wbank/dln_wbank_bind.sv
dv/unit/afb/dln_afb_chk.sv
dv/unit/afb/dln_afb_bind.sv
dv/unit/sfb/dln_sfb_chk.sv
dv/unit/sfb/dln_sfb_bind.sv
dv/unit/power/dln_power_chk.sv
dv/unit/power/dln_power_bind.sv
dv/unit/snap/dln_snap_chk.sv
dv/unit/snap/dln_snap_bind.sv
dv/unit/qrd/dln_qrd_chk.sv
dv/unit/qrd/dln_qrd_bind.sv
