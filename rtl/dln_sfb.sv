// Synthesis filter bank and beam outputs

module dln_sfb
  import dln_pkg::*;
  import dln_sfb_pkg::*;
#(
    parameter int unsigned N_USER = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] canc_sfb_data,
    input dln_side_t                           canc_sfb_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch,
    input logic      [N_USER-1:0]              canc_sfb_switch,

    output logic [N_USER-1:0]                  m_axis_beam_tvalid,
    input  logic [N_USER-1:0]                  m_axis_beam_tready,
    output logic [N_USER-1:0][BEAM_DATA_W-1:0] m_axis_beam_tdata,
    output logic [N_USER-1:0]                  m_axis_beam_tlast,
    output logic [N_USER-1:0][BEAM_USER_W-1:0] m_axis_beam_tuser,

    output logic [N_USER-1:0] sfb_wbank_drop
);

  localparam int unsigned TAG_LO_W = 32 - SLOT_W;

  dln_sfb_pos_t                   in_pos;
  logic                           frame_open_q;
  logic                           push;
  dln_sfb_hist_t                  push_entry;
  dln_sfb_hist_t                  hist_q         [HIST_LEN];
  logic                           decide_q;
  dln_sfb_hist_t                  block_frame;
  dln_sfb_hist_t                  prior_frame;
  logic                           considered;
  logic                           after_ok;
  logic                           first;
  logic                           ended;
  logic                           deliver;
  logic           [   TAG_LO_W:0] tag_lo_p1;
  logic           [TIME_W-1-32:0] tag_hi_p1;
  logic           [ TAG_HI_W-1:0] tag_blk_p2;
  logic           [ TAG_HI_W-1:0] tag_blk_q;
  logic           [   SLOT_W-1:0] unused_tag_low;
  dln_beam_user_t [   N_USER-1:0] beam_tuser;

  assign in_pos.odd     = canc_sfb_side.tag[SLOT_W];
  assign in_pos.slot    = canc_sfb_side.slot;
  assign unused_tag_low = canc_sfb_side.tag[SLOT_W-1:0];

  // Close a frame at slot 15, or at a slot 0 that cuts it short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
    end else if (canc_sfb_side.slot == '0) begin
      frame_open_q <= 1'b1;
    end else if (canc_sfb_side.slot == SLOT_W'(HOP - 1)) begin
      frame_open_q <= 1'b0;
    end
  end

  assign push = (canc_sfb_side.slot == SLOT_W'(HOP - 1)) | ((canc_sfb_side.slot == '0) & frame_open_q);

  // A frame is complete only if all 16 slots arrived after reset
  assign push_entry.complete = (canc_sfb_side.slot == SLOT_W'(HOP - 1)) & frame_open_q;
  assign push_entry.valid = canc_sfb_side.valid;
  assign push_entry.gen = canc_sfb_side.gen;

  // Shift the frame into the history, newest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < HIST_LEN; i++) begin
        hist_q[i] <= '0;
      end
    end else if (push) begin
      hist_q[NEWEST] <= push_entry;
      for (int unsigned i = 1; i < HIST_LEN; i++) begin
        hist_q[i] <= hist_q[i-1];
      end
    end
  end

  // Decide one cycle after the history moves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= 1'b0;
    end else begin
      decide_q <= push;
    end
  end

  // Classify the block of the frame 15 frames before the newest
  assign block_frame = hist_q[BLOCK_FRAME];
  assign prior_frame = hist_q[PRIOR_FRAME];
  assign considered  = block_frame.valid & block_frame.complete;

  always_comb begin
    after_ok = 1'b1;
    for (int unsigned i = NEWEST; i < BLOCK_FRAME; i++) begin
      after_ok &= hist_q[i].complete & (hist_q[i].gen == block_frame.gen);
    end
  end

  assign ended = considered & ~after_ok;
  assign deliver = considered & after_ok;

  // Mark a block that follows no considered frame of its generation
  assign first = ~(prior_frame.valid & prior_frame.complete) | (prior_frame.gen != block_frame.gen);

  // Subtract 240 from the newest frame tag in two halves of at most 32 bits
  always_ff @(posedge clk_i) begin
    tag_lo_p1  <= {1'b0, canc_sfb_side.tag[31:SLOT_W]} - (TAG_LO_W + 1)'(TAP_GRP - 1);
    tag_hi_p1  <= canc_sfb_side.tag[TIME_W-1:32];
    tag_blk_p2 <= {tag_hi_p1 - (TIME_W - 32)'(tag_lo_p1[TAG_LO_W]), tag_lo_p1[TAG_LO_W-1:0]};
  end

  // Hold the block time of the newest frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_blk_q <= '0;
    end else if (push) begin
      tag_blk_q <= tag_blk_p2;
    end
  end

  // One channel per user beam
  for (genvar beam = 0; beam < N_USER; beam++) begin : g_chan
    dln_sfb_chan u_chan (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .in_data_i      (canc_sfb_data[beam]),
        .in_pos_i       (in_pos),
        .in_epoch_i     (canc_sfb_epoch[beam]),
        .in_switch_i    (canc_sfb_switch[beam]),
        .push_i         (push),
        .decide_i       (decide_q),
        .first_i        (first),
        .ended_i        (ended),
        .deliver_i      (deliver),
        .tag_hi_i       (tag_blk_q),
        .drop_o         (sfb_wbank_drop[beam]),
        .m_axis_tvalid_o(m_axis_beam_tvalid[beam]),
        .m_axis_tready_i(m_axis_beam_tready[beam]),
        .m_axis_tdata_o (m_axis_beam_tdata[beam]),
        .m_axis_tlast_o (m_axis_beam_tlast[beam]),
        .m_axis_tuser_o (beam_tuser[beam])
    );

    assign m_axis_beam_tuser[beam] = beam_tuser[beam];
  end

endmodule
