// Skid buffer proof harness

module dln_skid_formal
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         admit_req,
    input dln_sfb_blk_t admit_blk,
    input logic         beat_req,
    input dln_cpx_t     beat_data,
    input logic         tready,
    input logic         arm_block,
    input logic         arm_beat
);

  localparam int unsigned COUNT_W = SKID_ADDR_W + 2;
  localparam int unsigned WAIT_W = SKID_ADDR_W + 2;
  localparam int unsigned ROOM_LIMIT = SKID_DEPTH - HOP;
  localparam int unsigned PTR_W = SKID_ADDR_W + 1;
  localparam int unsigned RESV_W = SKID_BLK_W + 1;

  logic                             room;
  logic                             admit;
  logic                             beat_valid;
  logic                             tvalid;
  logic           [BEAM_DATA_W-1:0] tdata;
  logic                             tlast;
  dln_beam_user_t                   tuser;
  logic                             handshake;

  logic           [    COUNT_W-1:0] owed_q;
  logic           [    COUNT_W-1:0] held_q;
  logic           [    COUNT_W-1:0] unread;
  logic                             read_now;

  logic                             beat_armed_q;
  logic           [    COUNT_W-1:0] beat_ahead_q;
  logic           [BEAM_DATA_W-1:0] beat_data_q;
  logic           [     WAIT_W-1:0] beat_wait_q;
  logic           [      PTR_W-1:0] ptr_owed;
  logic           [      PTR_W-1:0] ptr_held;
  logic           [      PTR_W-1:0] beat_ptr_q;
  logic           [      PTR_W-1:0] beat_distance;
  logic                             beat_take;
  logic                             beat_out;

  logic                             block_armed_q;
  logic           [    COUNT_W-1:0] block_ahead_q;
  dln_sfb_blk_t                     block_q;
  logic           [     SLOT_W-1:0] block_beat_q;
  logic           [     RESV_W-1:0] block_ptr_q;
  logic           [      PTR_W-1:0] block_distance;
  logic                             block_take;
  logic                             block_out;

  logic                             started_q = 1'b0;

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Admit with room, and write only reserved beats, from the cycle of the admission on
  assign admit      = admit_req & room;
  assign beat_valid = beat_req & ((owed_q != '0) | admit);
  assign handshake  = tvalid & tready;

  dln_sfb_skid u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .admit_blk_i    (admit_blk),
      .room_o         (room),
      .beat_valid_i   (beat_valid),
      .beat_data_i    (beat_data),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(tready),
      .m_axis_tdata_o (tdata),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser)
  );

  // Count reserved beats not yet written and written beats not yet delivered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      held_q <= '0;
    end else begin
      owed_q <= owed_q + (admit ? COUNT_W'(HOP) : '0) - COUNT_W'(beat_valid);
      held_q <= held_q + COUNT_W'(beat_valid) - COUNT_W'(handshake);
    end
  end

  assign unread = owed_q + held_q - COUNT_W'(tvalid);

  // A written beat moves to the output register when the register is free or taken
  assign read_now = (held_q != COUNT_W'(tvalid)) & (~tvalid | tready);

  // Track one beat from its write to its delivery
  assign beat_take = beat_valid & arm_beat & ~beat_armed_q;
  assign beat_out = beat_armed_q & handshake & (beat_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_armed_q <= 1'b0;
      beat_ahead_q <= '0;
      beat_data_q  <= '0;
      beat_wait_q  <= '0;
      beat_ptr_q   <= '0;
    end else if (beat_take) begin
      beat_armed_q <= 1'b1;
      beat_ptr_q   <= u_dut.wr_ptr_q;
      beat_ahead_q <= held_q - COUNT_W'(handshake);
      beat_data_q  <= beat_data;
      beat_wait_q  <= '0;
    end else if (beat_armed_q) begin
      if (beat_out) begin
        beat_armed_q <= 1'b0;
      end else if (handshake) begin
        beat_ahead_q <= beat_ahead_q - COUNT_W'(1'b1);
      end
      if (tready && !beat_out) begin
        beat_wait_q <= beat_wait_q + WAIT_W'(1'b1);
      end
    end
  end

  // Track one block from its admission to its last beat
  assign block_take = admit & arm_block & ~block_armed_q;
  assign block_out  = block_armed_q & handshake & (block_ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_armed_q <= 1'b0;
      block_ahead_q <= '0;
      block_q       <= '0;
      block_beat_q  <= '0;
      block_ptr_q   <= '0;
    end else if (block_take) begin
      block_armed_q <= 1'b1;
      block_ptr_q   <= u_dut.resv_ptr_q;
      block_ahead_q <= owed_q + held_q - COUNT_W'(handshake);
      block_q       <= admit_blk;
      block_beat_q  <= '0;
    end else if (block_out) begin
      block_beat_q <= block_beat_q + SLOT_W'(1'b1);
      if (block_beat_q == SLOT_W'(HOP - 1)) begin
        block_armed_q <= 1'b0;
      end
    end else if (block_armed_q && handshake) begin
      block_ahead_q <= block_ahead_q - COUNT_W'(1'b1);
    end
  end

  // Positions of the tracked beat and of the next beat of the tracked block, relative to the read pointer
  assign ptr_owed = {u_dut.resv_ptr_q, SLOT_W'(0)} - u_dut.wr_ptr_q;
  assign ptr_held = u_dut.wr_ptr_q - u_dut.rd_ptr_q;
  assign beat_distance = beat_ptr_q - u_dut.rd_ptr_q;
  assign block_distance = {block_ptr_q, block_beat_q} - u_dut.rd_ptr_q;

  // Properties
  always_comb begin
    if (rst_ni) begin
      // Levels
      a_level_bound : assert (u_dut.level <= (SKID_ADDR_W + 1)'(SKID_DEPTH));
      a_unread_bound : assert (unread <= COUNT_W'(SKID_DEPTH));
      a_room_rule : assert (room == (unread - COUNT_W'(read_now) <= COUNT_W'(ROOM_LIMIT)));
      a_valid_held : assert (!tvalid || held_q != '0);

      // Tracked beat stays inside and leaves in order with its data
      a_beat_inside : assert (!beat_armed_q || beat_ahead_q < held_q);
      a_beat_data : assert (!beat_out || tdata == beat_data_q);
      a_beat_wait :
      assert (!beat_armed_q ||
          beat_wait_q + beat_ahead_q + COUNT_W'(!tvalid) <= COUNT_W'(SKID_DEPTH));

      // Tracked block leaves whole with its own sideband
      a_block_inside : assert (!block_armed_q || block_ahead_q < owed_q + held_q);
      a_block_time : assert (!block_out || tuser.time_at == {block_q.tag_hi, block_beat_q});
      a_block_fields :
      assert (!block_out ||
          {tuser.epoch, tuser.trans, tuser.disc} == {block_q.epoch, block_q.trans, block_q.disc});
      a_block_last : assert (!block_out || tlast == (block_beat_q == SLOT_W'(HOP - 1)));

      // Induction helpers: counts against the pointers, the tracked beat and block in place
      h_owed : assert (owed_q == COUNT_W'(ptr_owed));
      h_held : assert (held_q == COUNT_W'(ptr_held) + COUNT_W'(tvalid));
      h_beat_pos :
      assert (!beat_armed_q ||
          (beat_distance < PTR_W'(SKID_DEPTH) && beat_ahead_q == COUNT_W'(beat_distance) + COUNT_W'(tvalid)) ||
          (beat_distance == '1 && beat_ahead_q == '0 && tvalid));
      h_beat_ram :
      assert (!beat_armed_q || beat_distance >= PTR_W'(SKID_DEPTH) ||
          u_dut.u_beat_ram.mem_q[beat_ptr_q[SKID_ADDR_W-1:0]] == beat_data_q);
      h_beat_reg : assert (!beat_armed_q || beat_distance != '1 || tdata == beat_data_q);
      h_block_pos :
      assert (!block_armed_q ||
          (block_distance < PTR_W'(SKID_DEPTH) && block_ahead_q == COUNT_W'(block_distance) + COUNT_W'(tvalid)) ||
          (block_distance == '1 && block_ahead_q == '0 && tvalid));
      h_block_ahead : assert (!block_armed_q || block_beat_q == '0 || block_ahead_q == '0);
      h_block_side :
      assert (!block_armed_q || (block_distance == '1 && block_beat_q == SLOT_W'(HOP - 1)) ||
          u_dut.blk_q[block_ptr_q[SKID_BLK_W-1:0]] == block_q);
      h_block_reg :
      assert (!block_armed_q || block_distance != '1 ||
          (tuser.time_at == {block_q.tag_hi, block_beat_q} &&
           {tuser.epoch, tuser.trans, tuser.disc} == {block_q.epoch, block_q.trans, block_q.disc} &&
           tlast == (block_beat_q == SLOT_W'(HOP - 1))));
    end
  end

  // Reachability
  always_comb begin
    if (rst_ni) begin
      c_beat_out : cover (beat_out && beat_ahead_q == '0 && held_q > COUNT_W'(2));
      c_block_last : cover (block_out && block_beat_q == SLOT_W'(HOP - 1));
      c_full : cover (unread == COUNT_W'(SKID_DEPTH) && admit_req && !room);
      c_room_on_read : cover (unread == COUNT_W'(ROOM_LIMIT + 1) && read_now && admit);
    end
  end

endmodule
