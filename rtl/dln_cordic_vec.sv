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

  logic [WIDTH-1:0] x_start;
  logic [WIDTH-1:0] y_start;
  logic [ITER:1][WIDTH-1:0] x_p;
  logic [ITER-1:1][WIDTH-1:0] y_p;

  // Fold the left half-plane into the right one
  if (PREROT) begin : g_pre
    assign pre_o = {y_i[WIDTH-1], x_i[WIDTH-1]};

    always_ff @(posedge clk_i) begin
      if (!pre_o[0]) begin
        x_start <= x_i;
        y_start <= y_i;
      end else if (!pre_o[1]) begin
        x_start <= y_i;
        y_start <= -x_i;
      end else begin
        x_start <= -y_i;
        y_start <= x_i;
      end
    end
  end else begin : g_no_pre
    assign pre_o   = 2'b00;
    assign x_start = x_i;
    assign y_start = y_i;
  end

  // Micro-rotations towards y = 0, each shift rounded by its carry-in
  for (genvar k = 0; k < ITER; k++) begin : g_iter
    logic signed [WIDTH-1:0] x_cur;
    logic signed [WIDTH-1:0] y_cur;
    logic signed [WIDTH-1:0] x_shift;
    logic signed [WIDTH-1:0] y_shift;
    logic        [WIDTH-1:0] x_round;
    logic        [WIDTH-1:0] y_round;

    if (k == 0) begin : g_first
      assign x_cur   = x_start;
      assign y_cur   = y_start;
      assign x_round = '0;
      assign y_round = '0;
    end else begin : g_next
      assign x_cur   = x_p[k];
      assign y_cur   = y_p[k];
      assign x_round = WIDTH'(x_cur[k-1]);
      assign y_round = WIDTH'(y_cur[k-1]);
    end

    assign dir_o[k] = y_cur[WIDTH-1];
    assign x_shift  = x_cur >>> k;
    assign y_shift  = y_cur >>> k;

    always_ff @(posedge clk_i) begin
      if (dir_o[k]) begin
        x_p[k+1] <= x_cur - y_shift - y_round;
      end else begin
        x_p[k+1] <= x_cur + y_shift + y_round;
      end
    end

    // The last residual y is not needed
    if (k + 1 < ITER) begin : g_residual
      always_ff @(posedge clk_i) begin
        if (dir_o[k]) begin
          y_p[k+1] <= y_cur + x_shift + x_round;
        end else begin
          y_p[k+1] <= y_cur - x_shift - x_round;
        end
      end
    end else begin : g_last
      logic [2*WIDTH-1:0] x_last_unused;
      assign x_last_unused = {x_shift, x_round};
    end
  end

  assign x_o = x_p[ITER];

endmodule
