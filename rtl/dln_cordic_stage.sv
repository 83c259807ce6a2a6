// CORDIC micro-rotation stage

module dln_cordic_stage #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SHIFT = 0
) (
    input logic clk_i,

    input logic signed [WIDTH-1:0] x_i,
    input logic signed [WIDTH-1:0] y_i,
    input logic                    dir_i,

    output logic signed [WIDTH-1:0] x_o,
    output logic signed [WIDTH-1:0] y_o
);

  logic signed [WIDTH-1:0] x_shift;
  logic signed [WIDTH-1:0] y_shift;
  logic        [WIDTH-1:0] x_round;
  logic        [WIDTH-1:0] y_round;

  // Round each shifted term by its carry-in
  assign x_shift = x_i >>> SHIFT;
  assign y_shift = y_i >>> SHIFT;

  if (SHIFT == 0) begin : g_exact
    assign x_round = '0;
    assign y_round = '0;
  end else begin : g_round
    assign x_round = WIDTH'(x_i[SHIFT-1]);
    assign y_round = WIDTH'(y_i[SHIFT-1]);
  end

  // Turn by +atan(2^-SHIFT) when dir_i is set, else by -atan(2^-SHIFT)
  always_ff @(posedge clk_i) begin
    if (dir_i) begin
      x_o <= x_i - y_shift - y_round;
      y_o <= y_i + x_shift + x_round;
    end else begin
      x_o <= x_i + y_shift + y_round;
      y_o <= y_i - x_shift - x_round;
    end
  end

endmodule
