// Internal cell of the QRD array

module dln_qrd_icell
  import dln_qrd_pkg::*;
(
    input logic clk_i,

    input dln_qrd_cpx_t                    x_i,
    input dln_qrd_cpx_t                    r_i,
    input logic         [QRD_LAMBDA_W-1:0] lambda_i,
    input logic         [             1:0] pre_i,
    input logic         [    QRD_ITER-1:0] dir_a_i,
    input logic         [    QRD_ITER-1:0] dir_b_i,

    output dln_qrd_cpx_t r_o,
    output dln_qrd_cpx_t x_o,
    output logic         ovf_o
);

  logic signed [QRD_C_W-1:0] x_re;
  logic signed [QRD_C_W-1:0] x_im;
  logic signed [QRD_C_W-1:0] phase_re;
  logic signed [QRD_C_W-1:0] phase_im;
  logic signed [QRD_C_W-1:0] forget_re;
  logic signed [QRD_C_W-1:0] forget_im;
  logic signed [QRD_C_W-1:0] scaled_re;
  logic signed [QRD_C_W-1:0] scaled_im;
  logic signed [QRD_C_W-1:0] rot_r_re;
  logic signed [QRD_C_W-1:0] rot_r_im;
  logic signed [QRD_C_W-1:0] rot_x_re;
  logic signed [QRD_C_W-1:0] rot_x_im;
  logic signed [QRD_C_W-1:0] gain_r_re;
  logic signed [QRD_C_W-1:0] gain_r_im;
  logic signed [QRD_C_W-1:0] gain_x_re;
  logic signed [QRD_C_W-1:0] gain_x_im;
  logic        [  QRD_R_W:0] narrow_r_re;
  logic        [  QRD_R_W:0] narrow_r_im;
  logic        [  QRD_R_W:0] narrow_x_re;
  logic        [  QRD_R_W:0] narrow_x_im;

  assign x_re = QRD_C_W'(x_i.re) <<< QRD_C_GUARD;
  assign x_im = QRD_C_W'(x_i.im) <<< QRD_C_GUARD;

  // Turn x by the boundary phase
  dln_cordic_rot #(
      .WIDTH (QRD_C_W),
      .ITER  (QRD_ITER),
      .PREROT(1'b1)
  ) u_rot_phase (
      .clk_i(clk_i),
      .x_i  (x_re),
      .y_i  (x_im),
      .pre_i(pre_i),
      .dir_i(dir_a_i),
      .x_o  (phase_re),
      .y_o  (phase_im)
  );

  // Scale r by sqrt(lambda) and the phase rotation gain
  dln_qrd_forget u_forget_re (
      .clk_i  (clk_i),
      .value_i(r_i.re),
      .shift_i(lambda_i),
      .value_o(forget_re)
  );

  dln_qrd_forget u_forget_im (
      .clk_i  (clk_i),
      .value_i(r_i.im),
      .shift_i(lambda_i),
      .value_o(forget_im)
  );

  dln_qrd_gain #(
      .INVERSE(1'b0)
  ) u_gain_re (
      .clk_i  (clk_i),
      .value_i(forget_re),
      .value_o(scaled_re)
  );

  dln_qrd_gain #(
      .INVERSE(1'b0)
  ) u_gain_im (
      .clk_i  (clk_i),
      .value_i(forget_im),
      .value_o(scaled_im)
  );

  // Apply the real rotation to both parts
  dln_cordic_rot #(
      .WIDTH (QRD_C_W),
      .ITER  (QRD_ITER),
      .PREROT(1'b0)
  ) u_rot_re (
      .clk_i(clk_i),
      .x_i  (scaled_re),
      .y_i  (phase_re),
      .pre_i(2'b00),
      .dir_i(dir_b_i),
      .x_o  (rot_r_re),
      .y_o  (rot_x_re)
  );

  dln_cordic_rot #(
      .WIDTH (QRD_C_W),
      .ITER  (QRD_ITER),
      .PREROT(1'b0)
  ) u_rot_im (
      .clk_i(clk_i),
      .x_i  (scaled_im),
      .y_i  (phase_im),
      .pre_i(2'b00),
      .dir_i(dir_b_i),
      .x_o  (rot_r_im),
      .y_o  (rot_x_im)
  );

  // Remove both CORDIC gains
  dln_qrd_gain #(
      .INVERSE(1'b1)
  ) u_gain_inv_r_re (
      .clk_i  (clk_i),
      .value_i(rot_r_re),
      .value_o(gain_r_re)
  );

  dln_qrd_gain #(
      .INVERSE(1'b1)
  ) u_gain_inv_r_im (
      .clk_i  (clk_i),
      .value_i(rot_r_im),
      .value_o(gain_r_im)
  );

  dln_qrd_gain #(
      .INVERSE(1'b1)
  ) u_gain_inv_x_re (
      .clk_i  (clk_i),
      .value_i(rot_x_re),
      .value_o(gain_x_re)
  );

  dln_qrd_gain #(
      .INVERSE(1'b1)
  ) u_gain_inv_x_im (
      .clk_i  (clk_i),
      .value_i(rot_x_im),
      .value_o(gain_x_im)
  );

  // Round and saturate
  assign narrow_r_re = qrd_narrow(gain_r_re);
  assign narrow_r_im = qrd_narrow(gain_r_im);
  assign narrow_x_re = qrd_narrow(gain_x_re);
  assign narrow_x_im = qrd_narrow(gain_x_im);

  always_ff @(posedge clk_i) begin
    r_o.re <= narrow_r_re[QRD_R_W-1:0];
    r_o.im <= narrow_r_im[QRD_R_W-1:0];
    x_o.re <= narrow_x_re[QRD_R_W-1:0];
    x_o.im <= narrow_x_im[QRD_R_W-1:0];
    ovf_o  <= narrow_r_re[QRD_R_W] | narrow_r_im[QRD_R_W] | narrow_x_re[QRD_R_W]
        | narrow_x_im[QRD_R_W];
  end

endmodule
