// Canceller checker binding

bind dln_canc dln_canc_chk #(
    .N_USER(N_USER)
) u_canc_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .frame_start       (frame_start),
    .side_p0           (side_pipe_q[0]),
    .bank_q            (bank_q),
    .zero_flag_q       (zero_flag_q),
    .post_pend_q       (post_pend_q),
    .qrd_canc_wr_en    (qrd_canc_wr_en),
    .qrd_canc_wr_beam  (qrd_canc_wr_beam),
    .qrd_canc_post_en  (qrd_canc_post_en),
    .qrd_canc_post_beam(qrd_canc_post_beam),
    .canc_qrd_flip     (canc_qrd_flip),
    .canc_wbank_sat    (canc_wbank_sat),
    .canc_sfb_side     (canc_sfb_side),
    .canc_sfb_epoch    (canc_sfb_epoch),
    .canc_sfb_switch   (canc_sfb_switch)
);
