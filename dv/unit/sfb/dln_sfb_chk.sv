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

    // Delivery decision at the first write, and a delivery at the history
    input logic decide,
    input logic deliver,
    input logic ended,
    input logic decided,
    input logic admit,
    input logic drop,
    input logic drop_out,

    // Skid buffer
    input logic         [SKID_ADDR_W:0] level,
    input logic         [SKID_ADDR_W:0] wr_ptr,
    input logic         [SKID_ADDR_W:0] rd_ptr,
    input logic         [ SKID_BLK_W:0] resv_ptr,
    input logic                         beat_valid,
    input dln_cpx_t                     beat_data,
    input dln_sfb_blk_t                 admit_blk,
    input logic                         room,
    input logic         [   SLOT_W-1:0] out_slot
);

  localparam int unsigned PTR_W = SKID_ADDR_W + 1;
  localparam int unsigned COUNT_W = SKID_ADDR_W + 2;
  localparam int unsigned ADMIT_DLY = FFT_LAT + OLA_LAT - HOP;
  localparam int unsigned SINCE_MAX = ADMIT_DLY - 1;
  localparam int unsigned SINCE_W = $clog2(SINCE_MAX + 1);

  logic         [      PTR_W-1:0] written;
  logic         [      PTR_W-1:0] unwritten;
  logic                           in_block_q;
  logic         [     TIME_W-1:0] last_time_q;

  logic                           handshake;
  logic         [    COUNT_W-1:0] owed_q;
  logic         [    COUNT_W-1:0] held_q;
  logic         [    COUNT_W-1:0] unread;
  logic                           read_now;
  logic         [    SINCE_W-1:0] since_decided_q;
  logic                           beat_q;
  logic         [    COUNT_W-1:0] beat_ahead_q;
  logic         [BEAM_DATA_W-1:0] beat_data_q;
  logic         [    COUNT_W-1:0] beat_wait_q;
  logic                           beat_take;
  logic                           beat_out;
  logic                           block_q;
  logic         [    COUNT_W-1:0] block_ahead_q;
  dln_sfb_blk_t                   block_blk_q;
  logic         [     SLOT_W-1:0] block_beat_q;
  logic                           block_take;
  logic                           block_out;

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

  // Count reserved beats not yet written and written beats not yet delivered
  assign handshake = tvalid & tready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      held_q <= '0;
    end else begin
      owed_q <= owed_q + (admit ? COUNT_W'(HOP) : '0) - COUNT_W'(beat_valid);
      held_q <= held_q + COUNT_W'(beat_valid) - COUNT_W'(handshake);
    end
  end

  assign unread   = owed_q + held_q - COUNT_W'(tvalid);

  // A written beat moves to the output register when the register is free or taken
  assign read_now = (held_q != COUNT_W'(tvalid)) & (~tvalid | tready);

  // Count cycles after the last delivery decided at the history, up to the one that writes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_decided_q <= SINCE_W'(SINCE_MAX);
    end else if (decided) begin
      since_decided_q <= '0;
    end else if (since_decided_q != SINCE_W'(SINCE_MAX)) begin
      since_decided_q <= since_decided_q + SINCE_W'(1'b1);
    end
  end

  // Track one beat at a time from its write to its delivery
  assign beat_take = beat_valid & ~beat_q;
  assign beat_out  = beat_q & handshake & (beat_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= 1'b0;
      beat_ahead_q <= '0;
      beat_data_q  <= '0;
      beat_wait_q  <= '0;
    end else if (beat_take) begin
      beat_q       <= 1'b1;
      beat_ahead_q <= held_q - COUNT_W'(handshake);
      beat_data_q  <= beat_data;
      beat_wait_q  <= '0;
    end else if (beat_q) begin
      if (beat_out) begin
        beat_q <= 1'b0;
      end else if (handshake) begin
        beat_ahead_q <= beat_ahead_q - COUNT_W'(1'b1);
      end
      if (tready && !beat_out) begin
        beat_wait_q <= beat_wait_q + COUNT_W'(1'b1);
      end
    end
  end

  // Track one block at a time from its admission to its last beat
  assign block_take = admit & ~block_q;
  assign block_out  = block_q & handshake & (block_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q       <= 1'b0;
      block_ahead_q <= '0;
      block_blk_q   <= '0;
      block_beat_q  <= '0;
    end else if (block_take) begin
      block_q       <= 1'b1;
      block_ahead_q <= owed_q + held_q - COUNT_W'(handshake);
      block_blk_q   <= admit_blk;
      block_beat_q  <= '0;
    end else if (block_out) begin
      block_beat_q <= block_beat_q + SLOT_W'(1'b1);
      if (block_beat_q == SLOT_W'(HOP - 1)) begin
        block_q <= 1'b0;
      end
    end else if (block_q && handshake) begin
      block_ahead_q <= block_ahead_q - COUNT_W'(1'b1);
    end
  end

  // Skid buffer levels against independent counts
  a_unread_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unread <= COUNT_W'(SKID_DEPTH));

  a_room_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      room == (unread - COUNT_W'(read_now) <= COUNT_W'(SKID_DEPTH - HOP)));

  // Tracked beat stays inside, leaves in order with its data, and waits for at most
  // SKID_DEPTH cycles with the modem ready
  a_beat_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_q |-> beat_ahead_q < held_q);

  a_beat_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_out |-> tdata == beat_data_q);

  a_beat_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_q |-> beat_wait_q + beat_ahead_q + COUNT_W'(!tvalid) <= COUNT_W'(SKID_DEPTH));

  // Tracked block leaves whole with its own sideband
  a_block_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_q |-> block_ahead_q < owed_q + held_q);

  a_block_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_out |-> tuser.time_at == {block_blk_q.tag_hi, block_beat_q});

  a_block_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_out |-> {tuser.epoch, tuser.trans, tuser.disc} ==
      {block_blk_q.epoch, block_blk_q.trans, block_blk_q.disc});

  a_block_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_out |-> tlast == (block_beat_q == SLOT_W'(HOP - 1)));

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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid |-> unwritten != '0 || admit);

  a_admit_writes_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> beat_valid && unwritten == '0);

  a_admit_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      admit |-> COUNT_W'(level) - COUNT_W'(read_now) <= COUNT_W'(SKID_DEPTH - HOP));

  a_write_from_slot_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> out_slot == '0);

  // The channel holds the sideband of one delivered block between its decision and its write
  a_one_delivery_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decided |-> since_decided_q == SINCE_W'(SINCE_MAX));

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
