dv/unit/ingress/dln_ingress_chk.sv
dv/unit/ingress/dln_ingress_lane_chk.sv
dv/unit/ingress/dln_ingress_bind.sv
dv/unit/ingress/tb_dln_ingress.sv
