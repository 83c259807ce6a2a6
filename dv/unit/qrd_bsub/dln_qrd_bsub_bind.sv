// Back-substitution checker binding

bind dln_qrd_bsub dln_qrd_bsub_chk #(
    .N_USER(N_USER),
    .N_AUX (N_AUX)
) u_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cap_valid_i   (cap_valid_i),
    .cap_slot_i    (cap_slot_i),
    .cap_row_i     (cap_row_i),
    .start_i       (start_i),
    .start_beam_i  (start_beam_i),
    .start_pair_i  (start_pair_i),
    .done_o        (done_o),
    .done_beam_o   (done_beam_o),
    .done_subband_o(done_subband_o),
    .done_held_o   (done_held_o)
);
