dv/unit/ifft32/dln_ifft32_chk.sv
dv/unit/ifft32/dln_ifft32_bind.sv
dv/unit/ifft32/tb_dln_ifft32.sv
