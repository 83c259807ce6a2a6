rtl/dln_pkg.sv
rtl/dln_ram_1r1w.sv
rtl/dln_ram_sp.sv
rtl/dln_rst_sync.sv
rtl/dln_ingress.sv
rtl/dln_afb.sv
rtl/dln_comb.sv
rtl/dln_canc.sv
rtl/dln_sfb.sv
rtl/dln_wbank.sv
rtl/dln_top.sv
-GN_ELEM=8
-GN_USER=2
-GN_AUX=4
