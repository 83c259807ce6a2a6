// Pipelined rotation CORDIC driven by external directions

module dln_cordic_rot #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ITER = 27,
    parameter bit PREROT = 1'b0
) (
    input logic clk_i,

    input logic signed [WIDTH-1:0] x_i,
    input logic signed [WIDTH-1:0] y_i,
    input logic        [      1:0] pre_i,
    input logic        [ ITER-1:0] dir_i,

    output logic signed [WIDTH-1:0] x_o,
    output logic signed [WIDTH-1:0] y_o
);

  logic [ITER:0][WIDTH-1:0] x_p;
  logic [ITER:0][WIDTH-1:0] y_p;

  // Apply the quarter turn chosen by the vectoring cell
  if (PREROT) begin : g_pre
    dln_cordic_quarter #(
        .WIDTH(WIDTH)
    ) u_quarter (
        .clk_i(clk_i),
        .x_i  (x_i),
        .y_i  (y_i),
        .pre_i(pre_i),
        .x_o  (x_p[0]),
        .y_o  (y_p[0])
    );
  end else begin : g_no_pre
    logic [1:0] pre_unused;
    assign pre_unused = pre_i;
    assign x_p[0]     = x_i;
    assign y_p[0]     = y_i;
  end

  // Follow the vectoring cell's micro-rotations
  for (genvar k = 0; k < ITER; k++) begin : g_iter
    dln_cordic_stage #(
        .WIDTH(WIDTH),
        .SHIFT(k)
    ) u_stage (
        .clk_i(clk_i),
        .x_i  (x_p[k]),
        .y_i  (y_p[k]),
        .dir_i(dir_i[k]),
        .x_o  (x_p[k+1]),
        .y_o  (y_p[k+1])
    );
  end

  assign x_o = x_p[ITER];
  assign y_o = y_p[ITER];

endmodule
