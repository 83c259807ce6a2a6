// Synthesis polyphase filter and overlap-add

module dln_sfb_ola
  import dln_pkg::*;
  import dln_proto_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dln_sfb_fft_t [N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t              in_pos_i,

    output dln_cpx_t              out_data_o,
    output logic     [SLOT_W-1:0] out_slot_o
);

  localparam int unsigned VAL_SUM_W = FFT_W + 1;
  localparam int unsigned MUL_W = VAL_W + PROTO_W;
  localparam int unsigned Z_WORD_W = (TAP_GRP - 1) * unsigned'($bits(dln_sfb_acc_t));

  typedef struct packed {
    logic signed [VAL_W-1:0] im;
    logic signed [VAL_W-1:0] re;
  } val_t;

  typedef dln_sfb_acc_t [TAP_GRP-1:1] partial_t;

  val_t         [  N_LANE-1:0] val_p1;
  dln_sfb_pos_t                pos_p1;
  dln_sfb_acc_t [ TAP_GRP-1:0] prod_p2;
  logic         [  SLOT_W-1:0] slot_p2;
  dln_sfb_acc_t [ TAP_GRP-1:0] sum_p3;
  logic         [  SLOT_W-1:0] slot_p3;
  dln_cpx_t                    out_p4;
  logic         [  SLOT_W-1:0] slot_p4;
  partial_t                    partial_rd;
  logic         [Z_WORD_W-1:0] partial_rd_word;
  val_t         [ TAP_GRP-1:0] tap_val;
  logic signed  [ PROTO_W-1:0] coef_p1         [TAP_GRP];

  // Round an inverse FFT output to the value width and clip it
  function automatic logic signed [VAL_W-1:0] round_val(input logic signed [FFT_W-1:0] value);
    logic signed [VAL_SUM_W-1:0] scaled;
    scaled = (VAL_SUM_W'(value) + VAL_SUM_W'(1 << (VAL_SHIFT - 1))) >>> VAL_SHIFT;
    if (scaled > VAL_SUM_W'((1 << (VAL_W - 1)) - 1)) begin
      round_val = $signed({1'b0, {(VAL_W - 1) {1'b1}}});
    end else if (scaled < -VAL_SUM_W'(1 << (VAL_W - 1))) begin
      round_val = $signed({1'b1, {(VAL_W - 1) {1'b0}}});
    end else begin
      round_val = $signed(scaled[VAL_W-1:0]);
    end
  endfunction

  // Scale a coefficient product to the accumulator
  function automatic logic signed [ACC_W-1:0] scale_prod(input logic signed [MUL_W-1:0] value);
    scale_prod = ACC_W'(value >>> PROD_SHIFT);
  endfunction

  // Scale both inverse FFT outputs to the multiplier width
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      val_p1[lane].re <= round_val(in_data_i[lane].re);
      val_p1[lane].im <= round_val(in_data_i[lane].im);
    end
  end

  // Partial sums of the 15 older tap groups, one word per position
  dln_ram_1r1w #(
      .DEPTH(HOP),
      .WIDTH(Z_WORD_W)
  ) u_partial_ram (
      .clk_i    (clk_i),
      .wr_en_i  (1'b1),
      .wr_addr_i(slot_p3),
      .wr_data_i(Z_WORD_W'(sum_p3[TAP_GRP-1:1])),
      .rd_en_i  (1'b1),
      .rd_addr_i(pos_p1.slot),
      .rd_data_o(partial_rd_word)
  );

  assign partial_rd = partial_t'(partial_rd_word);

  // Look up the coefficient of each tap group for the next position
  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < TAP_GRP; group++) begin
      coef_p1[group] <= PROTO_COEF[HOP*group+32'(in_pos_i.slot)];
    end
  end

  // Pick the point for each tap group, n + 16 when frame + group is even
  always_comb begin
    for (int unsigned group = 0; group < TAP_GRP; group++) begin
      tap_val[group] = val_p1[~(pos_p1.odd^group[0])];
    end
  end

  // Weight each tap group
  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < TAP_GRP; group++) begin
      prod_p2[group].re <= scale_prod(tap_val[group].re * coef_p1[group]);
      prod_p2[group].im <= scale_prod(tap_val[group].im * coef_p1[group]);
    end
  end

  // Add each group to the sum handed on from the previous frame
  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < TAP_GRP - 1; group++) begin
      sum_p3[group].re <= partial_rd[group+1].re + prod_p2[group].re;
      sum_p3[group].im <= partial_rd[group+1].im + prod_p2[group].im;
    end
    sum_p3[TAP_GRP-1] <= prod_p2[TAP_GRP-1];
  end

  // Round the finished sample of group 0
  always_ff @(posedge clk_i) begin
    out_p4.re <= dln_saturate(dln_round_shift(dln_wide_t'(sum_p3[0].re), GUARD_W));
    out_p4.im <= dln_saturate(dln_round_shift(dln_wide_t'(sum_p3[0].im), GUARD_W));
  end

  // Carry the position
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_p1  <= '0;
      slot_p2 <= '0;
      slot_p3 <= '0;
      slot_p4 <= '0;
    end else begin
      pos_p1  <= in_pos_i;
      slot_p2 <= pos_p1.slot;
      slot_p3 <= slot_p2;
      slot_p4 <= slot_p3;
    end
  end

  assign out_data_o = out_p4;
  assign out_slot_o = slot_p4;

endmodule
