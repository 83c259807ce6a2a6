// Synthesis bank channel of one user beam

module dln_sfb_chan
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t     [ N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t               in_pos_i,
    input logic         [EPOCH_W-1:0] in_epoch_i,
    input logic                       in_switch_i,

    input logic                push_i,
    input logic                decide_i,
    input logic                first_i,
    input logic                ended_i,
    input logic                deliver_i,
    input logic [TAG_HI_W-1:0] tag_hi_i,

    output logic drop_o,

    output logic                             m_axis_tvalid_o,
    input  logic                             m_axis_tready_i,
    output logic           [BEAM_DATA_W-1:0] m_axis_tdata_o,
    output logic                             m_axis_tlast_o,
    output dln_beam_user_t                   m_axis_tuser_o
);

  // The bank classifies a block 16 cycles after its newest frame starts, and the block's first
  // sample leaves the overlap-add FFT_LAT + OLA_LAT cycles after that frame starts
  localparam int unsigned ADMIT_DLY = FFT_LAT + OLA_LAT - HOP;

  dln_sfb_fft_t      [     N_LANE-1:0] fft_data;
  dln_sfb_pos_t                        fft_pos;
  dln_cpx_t                            ola_data;
  logic              [     SLOT_W-1:0] ola_slot;
  logic              [    EPOCH_W-1:0] epoch_q        [TAP_GRP];
  logic              [BLOCK_FRAME-1:0] switch_q;
  logic                                trans;
  dln_sfb_decision_t                   decision;
  dln_sfb_decision_t [  ADMIT_DLY-1:0] decision_dly_q;
  dln_sfb_decision_t                   decision_out;
  logic              [   TAG_HI_W-1:0] held_tag_hi_q;
  logic              [    EPOCH_W-1:0] held_epoch_q;
  logic                                held_trans_q;
  logic                                held_first_q;
  logic                                room;
  logic                                admit;
  logic                                drop;
  dln_sfb_blk_t                        admit_blk;
  logic                                disc_pend_q;
  logic                                drop_q;
  logic                                write_q;
  logic                                beat_valid;

  // Inverse FFT
  dln_ifft32 u_ifft (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_data_i (in_data_i),
      .in_pos_i  (in_pos_i),
      .out_data_o(fft_data),
      .out_pos_o (fft_pos)
  );

  // Polyphase filter and overlap-add
  dln_sfb_ola u_ola (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_data_i (fft_data),
      .in_pos_i  (fft_pos),
      .out_data_o(ola_data),
      .out_slot_o(ola_slot)
  );

  // Shift the frame epoch and switch into the block history, newest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < TAP_GRP; i++) begin
        epoch_q[i] <= '0;
      end
      switch_q <= '0;
    end else if (push_i) begin
      epoch_q[0] <= in_epoch_i;
      for (int unsigned i = 1; i < TAP_GRP; i++) begin
        epoch_q[i] <= epoch_q[i-1];
      end
      switch_q <= {switch_q[BLOCK_FRAME-2:0], in_switch_i};
    end
  end

  // Flag a block whose newer frames include a switch. The flags are compared rather than
  // the epochs, because a switch can keep the epoch number.
  assign trans = |switch_q;

  // Carry every decision to the cycle that writes its block's first sample
  assign decision.ended = decide_i & ended_i;
  assign decision.deliver = decide_i & deliver_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_dly_q <= '0;
    end else begin
      decision_dly_q <= {decision_dly_q[ADMIT_DLY-2:0], decision};
    end
  end

  assign decision_out = decision_dly_q[ADMIT_DLY-1];

  // Hold the sideband of the block in flight. One register is enough because a block can be
  // delivered only with a complete newest frame, so two such blocks are at least 16 cycles apart.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_tag_hi_q <= '0;
      held_epoch_q  <= '0;
      held_trans_q  <= 1'b0;
      held_first_q  <= 1'b0;
    end else if (decision.deliver) begin
      held_tag_hi_q <= tag_hi_i;
      held_epoch_q  <= epoch_q[BLOCK_FRAME];
      held_trans_q  <= trans;
      held_first_q  <= first_i;
    end
  end

  // Admit the block if the skid buffer has room for it, else drop it
  assign admit = decision_out.deliver & room;
  assign drop = decision_out.ended | (decision_out.deliver & ~room);

  assign admit_blk.tag_hi = held_tag_hi_q;
  assign admit_blk.epoch = held_epoch_q;
  assign admit_blk.trans = held_trans_q;
  assign admit_blk.disc = disc_pend_q | held_first_q;

  // Flag the next delivered block after a drop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disc_pend_q <= 1'b1;
    end else if (drop) begin
      disc_pend_q <= 1'b1;
    end else if (admit) begin
      disc_pend_q <= 1'b0;
    end
  end

  // Pulse the drop counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop;
    end
  end

  // Write the 16 samples of an admitted block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else if (ola_slot == '0) begin
      write_q <= admit;
    end
  end

  assign beat_valid = (ola_slot == '0) ? admit : write_q;

  // Skid buffer and stream master
  dln_sfb_skid u_skid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .admit_i        (admit),
      .admit_blk_i    (admit_blk),
      .room_o         (room),
      .beat_valid_i   (beat_valid),
      .beat_data_i    (ola_data),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  assign drop_o = drop_q;

endmodule
