// Complex multiply and adder tree

module dln_cmac_sum
  import dln_pkg::*;
#(
    parameter int unsigned N_TERM = 32,
    parameter bit CONJ = 1'b0,
    localparam int unsigned LEVELS = (N_TERM > 1) ? $clog2(N_TERM) : 0,
    localparam int unsigned PROD_W = WEIGHT_W + SAMPLE_W,
    localparam int unsigned TERM_W = PROD_W + 1,
    localparam int unsigned SUM_W = TERM_W + LEVELS
) (
    input logic clk_i,

    input dln_wgt_t [N_TERM-1:0] weight_i,
    input dln_cpx_t [N_TERM-1:0] sample_i,

    output logic signed [SUM_W-1:0] sum_re_o,
    output logic signed [SUM_W-1:0] sum_im_o
);

  localparam int unsigned N_PAD = 1 << LEVELS;

  logic signed [PROD_W-1:0] prod_rr_p0[N_TERM];
  logic signed [PROD_W-1:0] prod_ii_p0[N_TERM];
  logic signed [PROD_W-1:0] prod_ri_p0[N_TERM];
  logic signed [PROD_W-1:0] prod_ir_p0[N_TERM];
  logic signed [TERM_W-1:0] term_re_p1[ N_PAD];
  logic signed [TERM_W-1:0] term_im_p1[ N_PAD];

  // Multiply the four partial products
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < N_TERM; t++) begin
      prod_rr_p0[t] <= PROD_W'(weight_i[t].re) * PROD_W'(sample_i[t].re);
      prod_ii_p0[t] <= PROD_W'(weight_i[t].im) * PROD_W'(sample_i[t].im);
      prod_ri_p0[t] <= PROD_W'(weight_i[t].re) * PROD_W'(sample_i[t].im);
      prod_ir_p0[t] <= PROD_W'(weight_i[t].im) * PROD_W'(sample_i[t].re);
    end
  end

  // Combine into real and imaginary terms, padding the tree with zeros
  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < N_PAD; t++) begin
      if (t >= N_TERM) begin
        term_re_p1[t] <= '0;
        term_im_p1[t] <= '0;
      end else if (CONJ) begin
        term_re_p1[t] <= TERM_W'(prod_rr_p0[t]) + TERM_W'(prod_ii_p0[t]);
        term_im_p1[t] <= TERM_W'(prod_ri_p0[t]) - TERM_W'(prod_ir_p0[t]);
      end else begin
        term_re_p1[t] <= TERM_W'(prod_rr_p0[t]) - TERM_W'(prod_ii_p0[t]);
        term_im_p1[t] <= TERM_W'(prod_ri_p0[t]) + TERM_W'(prod_ir_p0[t]);
      end
    end
  end

  // Add pairs, one tree level per stage, one bit of growth per level
  for (genvar lvl = 1; lvl <= LEVELS; lvl++) begin : g_level
    localparam int unsigned COUNT = N_PAD >> lvl;
    localparam int unsigned NODE_W = TERM_W + lvl;

    logic signed [NODE_W-1:0] node_re_q[COUNT];
    logic signed [NODE_W-1:0] node_im_q[COUNT];

    if (lvl == 1) begin : g_leaf
      always_ff @(posedge clk_i) begin
        for (int unsigned n = 0; n < COUNT; n++) begin
          node_re_q[n] <= NODE_W'(term_re_p1[2*n]) + NODE_W'(term_re_p1[2*n+1]);
          node_im_q[n] <= NODE_W'(term_im_p1[2*n]) + NODE_W'(term_im_p1[2*n+1]);
        end
      end
    end else begin : g_inner
      always_ff @(posedge clk_i) begin
        for (int unsigned n = 0; n < COUNT; n++) begin
          node_re_q[n] <= NODE_W'(g_level[lvl-1].node_re_q[2*n])
                        + NODE_W'(g_level[lvl-1].node_re_q[2*n+1]);
          node_im_q[n] <= NODE_W'(g_level[lvl-1].node_im_q[2*n])
                        + NODE_W'(g_level[lvl-1].node_im_q[2*n+1]);
        end
      end
    end
  end

  if (LEVELS == 0) begin : g_single
    assign sum_re_o = term_re_p1[0];
    assign sum_im_o = term_im_p1[0];
  end else begin : g_root
    assign sum_re_o = g_level[LEVELS].node_re_q[0];
    assign sum_im_o = g_level[LEVELS].node_im_q[0];
  end

endmodule
