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

  dln_afb_branch_t [  N_FRAME-1:0] product_p3;
  dln_afb_branch_t [N_FRAME/2-1:0] level1_p4;
  dln_afb_branch_t [N_FRAME/4-1:0] level2_p5;

  // Multiply each history sample by its tap
  always_ff @(posedge clk_i) begin
    for (int unsigned frame = 0; frame < N_FRAME; frame++) begin
      product_p3[frame].re <= hist_branch_sample_p2[frame].re * coef_branch_value_p2[frame];
      product_p3[frame].im <= hist_branch_sample_p2[frame].im * coef_branch_value_p2[frame];
    end
  end

  // Add even frames and odd frames in separate trees. Frame parity picks the
  // FFT input half, so the 2x-oversampling shift needs no multiplexer. Each
  // level adds entries pair + (pair & ~1) and the one two above it, which have
  // equal parity.
  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < N_FRAME / 2; pair++) begin
      level1_p4[pair].re <= product_p3[pair+(pair&~1)].re + product_p3[pair+(pair&~1)+2].re;
      level1_p4[pair].im <= product_p3[pair+(pair&~1)].im + product_p3[pair+(pair&~1)+2].im;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < N_FRAME / 4; pair++) begin
      level2_p5[pair].re <= level1_p4[pair+(pair&~1)].re + level1_p4[pair+(pair&~1)+2].re;
      level2_p5[pair].im <= level1_p4[pair+(pair&~1)].im + level1_p4[pair+(pair&~1)+2].im;
    end
  end

  always_ff @(posedge clk_i) begin
    branch_fft_even_p6.re <= level2_p5[0].re + level2_p5[2].re;
    branch_fft_even_p6.im <= level2_p5[0].im + level2_p5[2].im;
    branch_fft_odd_p6.re  <= level2_p5[1].re + level2_p5[3].re;
    branch_fft_odd_p6.im  <= level2_p5[1].im + level2_p5[3].im;
  end

endmodule
