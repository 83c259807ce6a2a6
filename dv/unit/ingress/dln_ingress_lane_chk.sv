// Lane deskew FIFO checker

module dln_ingress_lane_chk #(
    parameter int unsigned FIFO_DEPTH = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic s_axis_tready,
    input logic align_lane_flush,
    input logic align_lane_emit,
    input logic write_req,
    input logic read_req,
    input logic fifo_wr,
    input logic fifo_rd,
    input logic fifo_full,
    input logic fifo_empty,
    input logic lane_align_overrun,
    input logic underrun_p0,
    input logic lane_wbank_underrun_p0,
    input logic fifo_ram_wr_en
);

  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1) + 1;

  logic [LEVEL_W-1:0] level_q;

  // Keep an independent fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (align_lane_flush) begin
      level_q <= '0;
    end else begin
      level_q <= level_q + LEVEL_W'(fifo_wr) - LEVEL_W'(fifo_rd);
    end
  end

  // Check the level against the FIFO flags
  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LEVEL_W'(FIFO_DEPTH));
  a_full_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_full == (level_q == LEVEL_W'(FIFO_DEPTH)));
  a_empty_flag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_empty == (level_q == '0));

  // Check that the FIFO never overflows or underflows
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_wr |-> !fifo_full || fifo_rd);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_rd |-> !fifo_empty);

  // Check that a refused write or an empty pop is reported
  a_overrun_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req && fifo_full && !fifo_rd |-> lane_align_overrun && !fifo_wr);
  a_write_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req && !lane_align_overrun |-> fifo_wr);
  a_underrun_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_req && fifo_empty |=> underrun_p0);
  a_underrun_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      underrun_p0 && align_lane_emit |-> lane_wbank_underrun_p0);

  // Check the tready rule
  a_tready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_tready == (init_done_i && !(fifo_full && !fifo_rd)));

  // Check that a released lane writes and pops every cycle
  a_released_lane_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req && !align_lane_flush |-> fifo_wr && fifo_rd);

  // Check that the FIFO RAM is written only for an entry the FIFO takes
  a_ram_write_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_ram_wr_en |-> fifo_wr && !align_lane_flush);

endmodule
