// Synthesis bank checker binding

bind dln_sfb_chan dln_sfb_chk u_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .tvalid    (m_axis_tvalid_o),
    .tready    (m_axis_tready_i),
    .tdata     (m_axis_tdata_o),
    .tlast     (m_axis_tlast_o),
    .tuser     (m_axis_tuser_o),
    .decide    (decision_out != '0),
    .deliver   (decision_out.deliver),
    .ended     (decision_out.ended),
    .decided   (decision.deliver),
    .admit     (admit),
    .drop      (drop),
    .drop_out  (drop_o),
    .level     (u_skid.level),
    .wr_ptr    (u_skid.wr_ptr_q),
    .rd_ptr    (u_skid.rd_ptr_q),
    .resv_ptr  (u_skid.resv_ptr_q),
    .beat_valid(beat_valid),
    .beat_data (ola_data),
    .admit_blk (admit_blk),
    .room      (room),
    .out_slot  (ola_slot)
);
