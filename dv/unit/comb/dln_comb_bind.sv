// Beamformer checker binding

bind dln_comb dln_comb_chk #(
    .N_USER(N_USER),
    .N_AUX (N_AUX)
) u_comb_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .side_p0              (side_pipe_q[0]),
    .switch_p0            (switch_pipe_q[0]),
    .bank_q               (bank_q),
    .comb_wbank_applied   (comb_wbank_applied),
    .wbank_comb_pend      (wbank_comb_pend),
    .comb_wbank_sat       (comb_wbank_sat),
    .comb_canc_side       (comb_canc_side),
    .comb_canc_epoch      (comb_canc_epoch),
    .comb_canc_switch     (comb_canc_switch),
    .comb_snap_aux_changed(comb_snap_aux_changed)
);
