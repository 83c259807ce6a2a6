// Analysis polyphase branch sums

module dln_afb_branch
  import dln_pkg::*;
  import dln_afb_pkg::*;
(
    input logic clk_i,

    input dln_cpx_t [N_FRAME-1:0] hist_branch_sample_p2,
    input dln_afb_coef_t [N_FRAME-1:0] coef_branch_value_p2,

    output dln_afb_branch_t branch_fft_even_p6,
    output dln_afb_branch_t branch_fft_odd_p6
);

  dln_cpx_t      [N_FRAME/2-1:0] even_sample_p2;
  dln_cpx_t      [N_FRAME/2-1:0] odd_sample_p2;
  dln_afb_coef_t [N_FRAME/2-1:0] even_coef_p2;
  dln_afb_coef_t [N_FRAME/2-1:0] odd_coef_p2;

  // Sort the history by frame parity. Frame parity picks the FFT input half,
  // so the 2x-oversampling shift needs no multiplexer. The halves are separate
  // modules so that each one fits a layout block.
  for (genvar pair = 0; pair < N_FRAME / 2; pair++) begin : g_parity
    assign even_sample_p2[pair] = hist_branch_sample_p2[2*pair];
    assign odd_sample_p2[pair]  = hist_branch_sample_p2[2*pair+1];
    assign even_coef_p2[pair]   = coef_branch_value_p2[2*pair];
    assign odd_coef_p2[pair]    = coef_branch_value_p2[2*pair+1];
  end

  dln_afb_branch_half u_even (
      .clk_i                (clk_i),
      .branch_half_sample_p2(even_sample_p2),
      .branch_half_coef_p2  (even_coef_p2),
      .half_branch_sum_p6   (branch_fft_even_p6)
  );

  dln_afb_branch_half u_odd (
      .clk_i                (clk_i),
      .branch_half_sample_p2(odd_sample_p2),
      .branch_half_coef_p2  (odd_coef_p2),
      .half_branch_sum_p6   (branch_fft_odd_p6)
  );

endmodule
