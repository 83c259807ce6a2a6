// Synthesis bank channel checker

module dln_sfb_chk
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stream master
    input logic                             tvalid,
    input logic                             tready,
    input logic           [BEAM_DATA_W-1:0] tdata,
    input logic                             tlast,
    input dln_beam_user_t                   tuser,

    // Delivery decision
    input logic decide,
    input logic deliver,
    input logic ended,
    input logic admit,
    input logic drop,
    input logic drop_out,

    // Skid buffer
    input logic [SKID_ADDR_W:0] level,
    input logic [SKID_ADDR_W:0] wr_ptr,
    input logic [SKID_ADDR_W:0] rd_ptr,
    input logic [ SKID_BLK_W:0] resv_ptr,
    input logic                 beat_valid,
    input logic                 admit_out,
    input logic [   SLOT_W-1:0] out_slot
);

  localparam int unsigned PTR_W = SKID_ADDR_W + 1;

  logic [ PTR_W-1:0] written;
  logic [ PTR_W-1:0] unwritten;
  logic              in_block_q;
  logic [TIME_W-1:0] last_time_q;

  assign written   = wr_ptr - rd_ptr;
  assign unwritten = {resv_ptr, SLOT_W'(0)} - wr_ptr;

  // Track the time of the last beat taken inside a block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_block_q  <= 1'b0;
      last_time_q <= '0;
    end else if (tvalid && tready) begin
      in_block_q  <= !tlast;
      last_time_q <= tuser.time_at;
    end
  end

  // Skip the first edge: a reset that is low from time zero has had no edge to act on yet
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Stream master rules
  a_idle_in_reset :
  assert property (@(posedge clk_i) started_q && !rst_ni |-> !tvalid);

  a_hold_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  a_last_on_beat_15 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid |-> tlast == (tuser.time_at[SLOT_W-1:0] == SLOT_W'(HOP - 1)));

  a_time_counts_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid && tready && in_block_q |-> tuser.time_at == last_time_q + TIME_W'(1));

  a_block_starts_at_beat_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid && tready && !in_block_q |-> tuser.time_at[SLOT_W-1:0] == '0);

  // Skid buffer levels
  a_level_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level <= PTR_W'(SKID_DEPTH));

  a_written_within_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written <= level);

  a_write_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid |-> unwritten != '0);

  a_admit_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> level <= PTR_W'(SKID_DEPTH - HOP));

  a_write_from_slot_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_out |-> out_slot == '0);

  // One outcome per block, one drop pulse per lost block
  a_deliver_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide && deliver |-> admit != drop);

  a_ended_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) decide && ended |-> drop && !admit);

  a_drop_at_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop |-> decide && (deliver || ended));

  a_admit_at_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit |-> decide && deliver);

  a_drop_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_out |-> $past(drop));

  a_drop_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_out |=> !drop_out);

  // Cover the interesting outcomes
  c_room_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && deliver && drop);

  c_ended_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide && ended);

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) level == PTR_W'(SKID_DEPTH));

endmodule
