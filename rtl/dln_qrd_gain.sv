// CORDIC gain constant multiply

module dln_qrd_gain
  import dln_qrd_pkg::*;
#(
    parameter int unsigned WIDTH = QRD_C_W,
    parameter bit INVERSE = 1'b0
) (
    input logic clk_i,

    input  logic signed [WIDTH-1:0] value_i,
    output logic signed [WIDTH-1:0] value_o
);

  localparam int unsigned N_TERM = 11;
  localparam int unsigned N_OP = N_TERM + 1;
  localparam int unsigned N_LEVEL = $clog2(N_OP);

  // Signed-digit forms of K = 1.6467602581 and 1 / K^2 = 0.3687561271 for 27 iterations
  localparam int SHIFT_GAIN[N_TERM] = '{-1, 2, 3, 6, 7, 9, 12, 15, 20, 22, 25};
  localparam bit [N_TERM-1:0] NEG_GAIN = 11'b00000100110;
  localparam int SHIFT_INV[N_TERM] = '{1, 3, 7, 9, 11, 13, 16, 18, 20, 23, 24};
  localparam bit [N_TERM-1:0] NEG_INV = 11'b11011010110;

  // Count the operands left after each level of the adder tree
  function automatic int unsigned level_count(input int unsigned level);
    int unsigned count;
    count = N_OP;
    for (int unsigned l = 0; l < level; l++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  if (N_LEVEL != QRD_CMUL_LAT) begin : g_latency_check
    $error("dln_qrd_gain latency does not match QRD_CMUL_LAT");
  end

  logic [N_TERM-1:0][WIDTH-1:0] term;
  logic [N_TERM-1:0] carry;
  logic [N_TERM-1:0] negative;
  logic signed [5:0] correction;

  // Shift each digit and find its rounding carry, ties to even; an inverted term takes the
  // one of its two's complement from the correction
  for (genvar i = 0; i < N_TERM; i++) begin : g_term
    localparam int SHIFT = INVERSE ? SHIFT_INV[i] : SHIFT_GAIN[i];
    logic [WIDTH-1:0] shifted;

    if (SHIFT < 0) begin : g_left
      assign shifted  = WIDTH'(value_i <<< (-SHIFT));
      assign carry[i] = 1'b0;
    end else if (SHIFT == 0) begin : g_unit
      assign shifted  = value_i;
      assign carry[i] = 1'b0;
    end else if (SHIFT == 1) begin : g_half
      assign shifted  = WIDTH'(value_i >>> 1);
      assign carry[i] = value_i[0] & value_i[1];
    end else begin : g_right
      assign shifted  = WIDTH'(value_i >>> SHIFT);
      assign carry[i] = value_i[SHIFT-1] & ((|value_i[SHIFT-2:0]) | value_i[SHIFT]);
    end

    assign negative[i] = INVERSE ? NEG_INV[i] : NEG_GAIN[i];
    assign term[i]     = negative[i] ? ~shifted : shifted;
  end

  // Sum the carries
  always_comb begin
    correction = '0;
    for (int unsigned i = 0; i < N_TERM; i++) begin
      correction = correction + 6'(negative[i] ^ carry[i]);
    end
  end

  // Sum the terms in a registered binary tree
  for (genvar l = 0; l <= N_LEVEL; l++) begin : g_level
    localparam int unsigned COUNT = level_count(l);
    logic [COUNT-1:0][WIDTH-1:0] node;

    if (l == 0) begin : g_leaf
      assign node = {WIDTH'(correction), term};
    end else begin : g_sum
      localparam int unsigned PREV = level_count(l - 1);
      always_ff @(posedge clk_i) begin
        for (int unsigned i = 0; i < COUNT; i++) begin
          if (2 * i + 1 < PREV) begin
            node[i] <= g_level[l-1].node[2*i] + g_level[l-1].node[2*i+1];
          end else begin
            node[i] <= g_level[l-1].node[2*i];
          end
        end
      end
    end
  end

  assign value_o = g_level[N_LEVEL].node[0];

endmodule
