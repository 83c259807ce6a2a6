// FFT twiddle multiplier

module dln_afb_twiddle
  import dln_afb_pkg::*;
#(
    parameter type in_t = dln_afb_s1mul_t,
    parameter type out_t = dln_afb_s2in_t,
    parameter int unsigned SHIFT = 15
) (
    input logic clk_i,

    input in_t           stage_twiddle_data_p0,
    input dln_afb_twid_t ctrl_twiddle_value_p0,

    output out_t twiddle_stage_data_p3
);

  // Products and their sums are held to 32 bits. The stage bound check in
  // dln_afb_fft guarantees that no twiddled value of a full-scale input
  // reaches 2^31 at this scale.
  localparam int unsigned ACC_W = 32;
  localparam int unsigned OUT_W = $bits(out_t) / 2;
  localparam int unsigned IN_W = $bits(in_t) / 2;
  localparam logic signed [ACC_W-1:0] HALF = 1 <<< (SHIFT - 1);

  logic signed [ACC_W-1:0] real_real_p1;
  logic signed [ACC_W-1:0] imag_imag_p1;
  logic signed [ACC_W-1:0] real_imag_p1;
  logic signed [ACC_W-1:0] imag_real_p1;
  logic signed [ACC_W-1:0] sum_re_p2;
  logic signed [ACC_W-1:0] sum_im_p2;
  logic signed [ACC_W-1:0] round_re_p2;
  logic signed [ACC_W-1:0] round_im_p2;

  // Multiply
  always_ff @(posedge clk_i) begin
    real_real_p1 <= ACC_W'(stage_twiddle_data_p0.re * IN_W'(ctrl_twiddle_value_p0.re));
    imag_imag_p1 <= ACC_W'(stage_twiddle_data_p0.im * IN_W'(ctrl_twiddle_value_p0.im));
    real_imag_p1 <= ACC_W'(stage_twiddle_data_p0.re * IN_W'(ctrl_twiddle_value_p0.im));
    imag_real_p1 <= ACC_W'(stage_twiddle_data_p0.im * IN_W'(ctrl_twiddle_value_p0.re));
  end

  // Add
  always_ff @(posedge clk_i) begin
    sum_re_p2 <= real_real_p1 - imag_imag_p1;
    sum_im_p2 <= real_imag_p1 + imag_real_p1;
  end

  // Round to nearest
  assign round_re_p2 = sum_re_p2 + HALF;
  assign round_im_p2 = sum_im_p2 + HALF;

  always_ff @(posedge clk_i) begin
    twiddle_stage_data_p3.re <= OUT_W'(round_re_p2 >>> SHIFT);
    twiddle_stage_data_p3.im <= OUT_W'(round_im_p2 >>> SHIFT);
  end

endmodule
