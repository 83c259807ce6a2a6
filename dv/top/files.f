+incdir+dv/top/tests
dv/common/dln_tb_if.sv
dv/common/dln_tb_pkg.sv
dv/common/dln_scene_pkg.sv
dv/top/dln_ref_model.sv
dv/top/dln_env.sv
dv/top/dln_port_chk.sv
dv/top/tb_top.sv
