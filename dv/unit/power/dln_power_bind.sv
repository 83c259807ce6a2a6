// Power meter checker binding

bind dln_power dln_power_chk #(
    .N_USER(N_USER)
) u_power_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .restart_q   (restart_q),
    .done        (done),
    .hold_valid_q(hold_valid_q),
    .hold_tag    (hold_window_q.tag),
    .hold_frames (hold_window_q.frames),
    .report      (report),
    .power_main_q(power_main_q),
    .power_canc_q(power_canc_q),
    .power_tag_q (power_tag_q)
);
