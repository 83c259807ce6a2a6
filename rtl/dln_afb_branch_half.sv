// Analysis branch sums of one frame parity

module dln_afb_branch_half
  import dln_pkg::*;
  import dln_afb_pkg::*;
(
    input logic clk_i,

    input dln_cpx_t      [N_FRAME/2-1:0] branch_half_sample_p2,
    input dln_afb_coef_t [N_FRAME/2-1:0] branch_half_coef_p2,

    output dln_afb_branch_t half_branch_sum_p6
);

  dln_afb_branch_t [N_FRAME/2-1:0] product_p3;
  dln_afb_branch_t [N_FRAME/4-1:0] level1_p4;
  dln_afb_branch_t [N_FRAME/8-1:0] level2_p5;

  // Multiply each history sample by its tap
  always_ff @(posedge clk_i) begin
    for (int unsigned frame = 0; frame < N_FRAME / 2; frame++) begin
      product_p3[frame].re <= branch_half_sample_p2[frame].re * branch_half_coef_p2[frame];
      product_p3[frame].im <= branch_half_sample_p2[frame].im * branch_half_coef_p2[frame];
    end
  end

  // Add neighbouring products in pairs
  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < N_FRAME / 4; pair++) begin
      level1_p4[pair].re <= product_p3[2*pair].re + product_p3[2*pair+1].re;
      level1_p4[pair].im <= product_p3[2*pair].im + product_p3[2*pair+1].im;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < N_FRAME / 8; pair++) begin
      level2_p5[pair].re <= level1_p4[2*pair].re + level1_p4[2*pair+1].re;
      level2_p5[pair].im <= level1_p4[2*pair].im + level1_p4[2*pair+1].im;
    end
  end

  always_ff @(posedge clk_i) begin
    half_branch_sum_p6.re <= level2_p5[0].re + level2_p5[1].re;
    half_branch_sum_p6.im <= level2_p5[0].im + level2_p5[1].im;
  end

endmodule
