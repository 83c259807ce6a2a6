// Overlap-add partial sums and output rounding

module dln_sfb_ola_sum
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         [ SLOT_W-1:0] in_slot_i,
    input dln_sfb_acc_t [TAP_GRP-1:0] in_prod_i,

    output dln_cpx_t              out_data_o,
    output logic     [SLOT_W-1:0] out_slot_o
);

  localparam int unsigned Z_WORD_W = (TAP_GRP - 1) * unsigned'($bits(dln_sfb_acc_t));

  typedef dln_sfb_acc_t [TAP_GRP-1:1] partial_t;

  logic         [  SLOT_W-1:0] slot_p1;
  logic         [  SLOT_W-1:0] slot_p2;
  dln_sfb_acc_t [ TAP_GRP-1:0] prod_p2;
  dln_sfb_acc_t [ TAP_GRP-1:0] sum_p3;
  logic         [  SLOT_W-1:0] slot_p3;
  dln_cpx_t                    out_p4;
  logic         [  SLOT_W-1:0] slot_p4;
  partial_t                    partial_rd;
  logic         [Z_WORD_W-1:0] partial_rd_word;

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
      .rd_addr_i(slot_p1),
      .rd_data_o(partial_rd_word)
  );

  assign partial_rd = partial_t'(partial_rd_word);
  assign prod_p2 = in_prod_i;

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
      slot_p1 <= '0;
      slot_p2 <= '0;
      slot_p3 <= '0;
      slot_p4 <= '0;
    end else begin
      slot_p1 <= in_slot_i;
      slot_p2 <= slot_p1;
      slot_p3 <= slot_p2;
      slot_p4 <= slot_p3;
    end
  end

  assign out_data_o = out_p4;
  assign out_slot_o = slot_p4;

endmodule
