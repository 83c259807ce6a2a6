// CORDIC quarter-turn pre-rotation

module dln_cordic_quarter #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk_i,

    input logic signed [WIDTH-1:0] x_i,
    input logic signed [WIDTH-1:0] y_i,
    input logic        [      1:0] pre_i,

    output logic signed [WIDTH-1:0] x_o,
    output logic signed [WIDTH-1:0] y_o
);

  // Keep the right half-plane, turn the left one by a quarter towards it
  always_ff @(posedge clk_i) begin
    if (!pre_i[0]) begin
      x_o <= x_i;
      y_o <= y_i;
    end else if (!pre_i[1]) begin
      x_o <= y_i;
      y_o <= -x_i;
    end else begin
      x_o <= -y_i;
      y_o <= x_i;
    end
  end

endmodule
