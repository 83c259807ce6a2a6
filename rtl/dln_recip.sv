// Pipelined Newton-Raphson reciprocal

module dln_recip
  import dln_qrd_pkg::*;
#(
    parameter int unsigned WIDTH = QRD_DIAG_W
) (
    input logic clk_i,

    input logic [WIDTH-1:0] value_i,

    output logic [QRD_RECIP_W-1:0] recip_o,
    output logic [  QRD_EXP_W-1:0] exp_o
);

  localparam int unsigned M_W = QRD_RECIP_W;
  localparam int unsigned LAT = 12;

  // Linear seed 48/17 - 32/17 m, good to 1/17 over [0.5, 1)
  localparam logic [M_W:0] SEED_OFFSET = 17'd92521;
  localparam logic [M_W-1:0] SEED_SLOPE = 16'd61681;
  localparam logic [2*M_W:0] TWO = {1'b1, {(2 * M_W) {1'b0}}};

  if (LAT != QRD_RECIP_LAT) begin : g_latency_check
    $error("dln_recip latency does not match QRD_RECIP_LAT");
  end

  logic [WIDTH-1:0] value_p1;
  logic [LAT:1][QRD_EXP_W-1:0] exp_p;
  logic [8:2][M_W-1:0] m_p;
  logic [M_W-1:0] seed_p3;
  logic [6:4][M_W-1:0] y0_p;
  logic [2*M_W-1:0] t_p5;
  logic [M_W-1:0] e_p6;
  logic [2*M_W-1:0] prod_p7;
  logic [10:8][M_W-1:0] y1_p;
  logic [2*M_W-1:0] t_p9;
  logic [M_W-1:0] e_p10;
  logic [2*M_W-1:0] prod_p11;
  logic [QRD_EXP_W-1:0] length;

  // Find the bit length of the input
  always_comb begin
    length = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (value_i[i]) begin
        length = QRD_EXP_W'(i + 1);
      end
    end
  end

  // Carry the exponent alongside
  always_ff @(posedge clk_i) begin
    value_p1 <= value_i;
    exp_p[1] <= length;
    for (int unsigned i = 2; i <= LAT; i++) begin
      exp_p[i] <= exp_p[i-1];
    end
  end

  // Normalize to m in [0.5, 1) and keep m for both iterations
  always_ff @(posedge clk_i) begin
    m_p[2] <= M_W'((value_p1 << (WIDTH - int'(exp_p[1]))) >> (WIDTH - M_W));
    for (int unsigned i = 3; i <= 8; i++) begin
      m_p[i] <= m_p[i-1];
    end
  end

  // Seed
  always_ff @(posedge clk_i) begin
    seed_p3 <= M_W'(((2 * M_W)'(SEED_SLOPE) * (2 * M_W)'(m_p[2])) >> M_W);
  end

  always_ff @(posedge clk_i) begin
    y0_p[4] <= M_W'(SEED_OFFSET - (M_W + 1)'(seed_p3));
    y0_p[5] <= y0_p[4];
    y0_p[6] <= y0_p[5];
  end

  // First iteration y1 = y0 (2 - m y0)
  always_ff @(posedge clk_i) begin
    t_p5 <= m_p[4] * y0_p[4];
  end

  always_ff @(posedge clk_i) begin
    e_p6 <= M_W'((TWO - (2 * M_W + 1)'(t_p5)) >> M_W);
  end

  always_ff @(posedge clk_i) begin
    prod_p7 <= y0_p[6] * e_p6;
  end

  always_ff @(posedge clk_i) begin
    y1_p[8]  <= (prod_p7[2*M_W-1]) ? '1 : prod_p7[2*M_W-2:M_W-1];
    y1_p[9]  <= y1_p[8];
    y1_p[10] <= y1_p[9];
  end

  // Second iteration
  always_ff @(posedge clk_i) begin
    t_p9 <= m_p[8] * y1_p[8];
  end

  always_ff @(posedge clk_i) begin
    e_p10 <= M_W'((TWO - (2 * M_W + 1)'(t_p9)) >> M_W);
  end

  always_ff @(posedge clk_i) begin
    prod_p11 <= y1_p[10] * e_p10;
  end

  always_ff @(posedge clk_i) begin
    recip_o <= (prod_p11[2*M_W-1]) ? '1 : prod_p11[2*M_W-2:M_W-1];
  end

  assign exp_o = exp_p[LAT];

endmodule
