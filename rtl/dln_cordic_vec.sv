// Pipelined vectoring CORDIC

module dln_cordic_vec #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ITER = 27,
    parameter bit PREROT = 1'b0
) (
    input logic clk_i,

    input logic signed [WIDTH-1:0] x_i,
    input logic signed [WIDTH-1:0] y_i,

    output logic        [      1:0] pre_o,
    output logic        [ ITER-1:0] dir_o,
    output logic signed [WIDTH-1:0] x_o
);

  logic [ITER:0][WIDTH-1:0] x_p;
  logic [ITER-1:0][WIDTH-1:0] y_p;
  logic [WIDTH-1:0] y_last_unused;

  // Fold the left half-plane into the right one
  if (PREROT) begin : g_pre
    assign pre_o = {y_i[WIDTH-1], x_i[WIDTH-1]};

    dln_cordic_quarter #(
        .WIDTH(WIDTH)
    ) u_quarter (
        .clk_i(clk_i),
        .x_i  (x_i),
        .y_i  (y_i),
        .pre_i(pre_o),
        .x_o  (x_p[0]),
        .y_o  (y_p[0])
    );
  end else begin : g_no_pre
    assign pre_o  = 2'b00;
    assign x_p[0] = x_i;
    assign y_p[0] = y_i;
  end

  // Micro-rotations towards y = 0; the last residual y is not needed
  for (genvar k = 0; k < ITER; k++) begin : g_iter
    logic [WIDTH-1:0] y_next;

    assign dir_o[k] = y_p[k][WIDTH-1];

    dln_cordic_stage #(
        .WIDTH(WIDTH),
        .SHIFT(k)
    ) u_stage (
        .clk_i(clk_i),
        .x_i  (x_p[k]),
        .y_i  (y_p[k]),
        .dir_i(dir_o[k]),
        .x_o  (x_p[k+1]),
        .y_o  (y_next)
    );

    if (k + 1 < ITER) begin : g_residual
      assign y_p[k+1] = y_next;
    end else begin : g_last
      assign y_last_unused = y_next;
    end
  end

  assign x_o = x_p[ITER];

endmodule
