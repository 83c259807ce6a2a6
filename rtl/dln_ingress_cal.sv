// Element calibration multiply

module dln_ingress_cal
  import dln_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t lane_cal_sample_p0,
    input logic     align_cal_zero_p0,
    input dln_wgt_t wbank_cal_coef_p1,

    output dln_cpx_t cal_afb_sample_p4
);

  localparam int unsigned PROD_W = SAMPLE_W + WEIGHT_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROUND_W = SUM_W - CAL_FRAC + 1;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = $signed({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = $signed({1'b1, {(SAMPLE_W - 1) {1'b0}}});

  dln_cpx_t                  sample_p1;
  logic signed [ PROD_W-1:0] re_re_p2;
  logic signed [ PROD_W-1:0] im_im_p2;
  logic signed [ PROD_W-1:0] re_im_p2;
  logic signed [ PROD_W-1:0] im_re_p2;
  logic signed [  SUM_W-1:0] re_sum_p3;
  logic signed [  SUM_W-1:0] im_sum_p3;
  logic signed [ROUND_W-1:0] re_round;
  logic signed [ROUND_W-1:0] im_round;
  dln_cpx_t                  sample_p4;

  // Force masked, gap and idle samples to zero before the multiply
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_p1 <= '0;
    end else begin
      sample_p1 <= align_cal_zero_p0 ? '0 : lane_cal_sample_p0;
    end
  end

  // Multiply the four partial products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_re_p2 <= '0;
      im_im_p2 <= '0;
      re_im_p2 <= '0;
      im_re_p2 <= '0;
    end else begin
      re_re_p2 <= sample_p1.re * wbank_cal_coef_p1.re;
      im_im_p2 <= sample_p1.im * wbank_cal_coef_p1.im;
      re_im_p2 <= sample_p1.re * wbank_cal_coef_p1.im;
      im_re_p2 <= sample_p1.im * wbank_cal_coef_p1.re;
    end
  end

  // Add the partial products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_sum_p3 <= '0;
      im_sum_p3 <= '0;
    end else begin
      re_sum_p3 <= SUM_W'(re_re_p2) - SUM_W'(im_im_p2);
      im_sum_p3 <= SUM_W'(re_im_p2) + SUM_W'(im_re_p2);
    end
  end

  // Round by adding the bit below the cut, which is the same as adding 2^13 before the shift
  assign re_round = ROUND_W'(re_sum_p3 >>> CAL_FRAC) + ROUND_W'($signed(
      {1'b0, re_sum_p3[CAL_FRAC-1]}
  ));
  assign im_round = ROUND_W'(im_sum_p3 >>> CAL_FRAC) + ROUND_W'($signed(
      {1'b0, im_sum_p3[CAL_FRAC-1]}
  ));

  // Saturate to 16 bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_p4 <= '0;
    end else begin
      sample_p4.re <= saturate(re_round);
      sample_p4.im <= saturate(im_round);
    end
  end

  assign cal_afb_sample_p4 = sample_p4;

  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(SAMPLE_MAX)) begin
      saturate = SAMPLE_MAX;
    end else if (value < ROUND_W'(SAMPLE_MIN)) begin
      saturate = SAMPLE_MIN;
    end else begin
      saturate = $signed(value[SAMPLE_W-1:0]);
    end
  endfunction

endmodule
