// Forgetting factor scaling

module dln_qrd_forget
  import dln_qrd_pkg::*;
(
    input logic clk_i,

    input logic signed [     QRD_R_W-1:0] value_i,
    input logic        [QRD_LAMBDA_W-1:0] shift_i,

    output logic signed [QRD_C_W-1:0] value_o
);

  logic signed [QRD_C_W-1:0] wide;
  logic signed [QRD_C_W-1:0] base_p1;
  logic signed [QRD_C_W-1:0] first_p1;
  logic signed [QRD_C_W-1:0] second_p1;
  logic                      first_round_p1;
  logic                      second_round_p1;
  logic signed [QRD_C_W-1:0] partial_p2;
  logic signed [QRD_C_W-1:0] second_p2;
  logic                      second_round_p2;

  assign wide = QRD_C_W'(value_i) <<< QRD_C_GUARD;

  // Take r >> (s + 1) and r >> (2 s + 3), each rounded
  always_ff @(posedge clk_i) begin
    base_p1         <= wide;
    first_p1        <= wide >>> (shift_i + 1);
    first_round_p1  <= 1'(wide >> shift_i);
    second_p1       <= wide >>> (2 * shift_i + 3);
    second_round_p1 <= 1'(wide >> (2 * shift_i + 2));
  end

  // Subtract the first-order term
  always_ff @(posedge clk_i) begin
    partial_p2      <= base_p1 - first_p1 - QRD_C_W'(first_round_p1);
    second_p2       <= second_p1;
    second_round_p2 <= second_round_p1;
  end

  // Subtract the second-order term
  always_ff @(posedge clk_i) begin
    value_o <= partial_p2 - second_p2 - QRD_C_W'(second_round_p2);
  end

endmodule
