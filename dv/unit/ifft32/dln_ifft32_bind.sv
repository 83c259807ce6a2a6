// Inverse FFT checker binding

bind dln_ifft32 dln_ifft32_chk u_ifft32_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .in_pos_i (in_pos_i),
    .out_pos_o(out_pos_o)
);
