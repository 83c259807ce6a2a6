rtl/dln_pkg.sv
rtl/dln_proto_pkg.sv
rtl/dln_wbank_pkg.sv
rtl/dln_sfb_pkg.sv
rtl/dln_qrd_pkg.sv
rtl/dln_afb_pkg.sv
rtl/dln_ram_pkg.sv
rtl/dln_ram_1r1w.sv
rtl/dln_ram_sp.sv
rtl/dln_rst_sync.sv
rtl/dln_deskew_fifo.sv
rtl/dln_ingress_lane.sv
rtl/dln_ingress_cal.sv
rtl/dln_ingress.sv
rtl/dln_afb_twiddle.sv
rtl/dln_afb_branch_half.sv
rtl/dln_afb_branch.sv
rtl/dln_afb_comm.sv
rtl/dln_afb_fft.sv
rtl/dln_afb.sv
rtl/dln_cmac_sum.sv
rtl/dln_comb.sv
rtl/dln_canc.sv
rtl/dln_power.sv
rtl/dln_ifft32_stage.sv
rtl/dln_ifft32.sv
rtl/dln_sfb_ola_weight.sv
rtl/dln_sfb_ola_sum.sv
rtl/dln_sfb_ola.sv
rtl/dln_sfb_skid.sv
rtl/dln_sfb_chan.sv
rtl/dln_sfb.sv
rtl/dln_stat_counter.sv
rtl/dln_regfile.sv
rtl/dln_axi_loader.sv
rtl/dln_commit_ctrl.sv
rtl/dln_wbank_tables.sv
rtl/dln_wbank.sv
rtl/dln_snap.sv
rtl/dln_cordic_stage.sv
rtl/dln_cordic_quarter.sv
rtl/dln_cordic_vec.sv
rtl/dln_cordic_rot.sv
rtl/dln_qrd_gain.sv
rtl/dln_qrd_forget.sv
rtl/dln_qrd_bcell.sv
rtl/dln_qrd_icell.sv
rtl/dln_qrd_array.sv
rtl/dln_recip.sv
rtl/dln_qrd_bsub.sv
rtl/dln_qrd.sv
rtl/dln_top.sv
