// Beam output skid buffer and stream master

module dln_sfb_skid
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic         admit_i,
    input  dln_sfb_blk_t admit_blk_i,
    output logic         room_o,

    input logic     beat_valid_i,
    input dln_cpx_t beat_data_i,

    output logic                             m_axis_tvalid_o,
    input  logic                             m_axis_tready_i,
    output logic           [BEAM_DATA_W-1:0] m_axis_tdata_o,
    output logic                             m_axis_tlast_o,
    output dln_beam_user_t                   m_axis_tuser_o
);

  localparam int unsigned PTR_W = SKID_ADDR_W + 1;
  localparam int unsigned RESV_W = SKID_BLK_W + 1;
  localparam int unsigned ROOM_LIMIT = SKID_DEPTH - HOP;

  logic           [RESV_W-1:0] resv_ptr_q;
  logic           [ PTR_W-1:0] wr_ptr_q;
  logic           [ PTR_W-1:0] rd_ptr_q;
  logic           [ PTR_W-1:0] level;
  logic                        rd_avail;
  logic                        rd_fire;
  dln_sfb_blk_t                blk_q      [SKID_BLOCKS];
  dln_sfb_blk_t                rd_blk;
  logic                        tvalid_q;
  logic                        tlast_q;
  dln_beam_user_t              tuser_q;

  // Beats of admitted blocks that have not been read, including beats still to be written
  assign level    = {resv_ptr_q, SLOT_W'(0)} - rd_ptr_q;
  assign rd_avail = (wr_ptr_q != rd_ptr_q);
  assign rd_fire  = rd_avail & (~tvalid_q | m_axis_tready_i);

  // Find room for a block among the beats left after this cycle's read. Note that tready
  // reaches the admission through the read enable and one AND-OR only, because the level
  // compares depend on flops alone.
  assign room_o   = (level <= PTR_W'(ROOM_LIMIT)) | (rd_fire & (level == PTR_W'(ROOM_LIMIT + 1)));

  // Reserve a block and note its sideband
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_ptr_q <= '0;
    end else if (admit_i) begin
      resv_ptr_q <= resv_ptr_q + RESV_W'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < SKID_BLOCKS; i++) begin
        blk_q[i] <= '0;
      end
    end else if (admit_i) begin
      blk_q[resv_ptr_q[SKID_BLK_W-1:0]] <= admit_blk_i;
    end
  end

  // Beat store
  dln_ram_1r1w #(
      .DEPTH(SKID_DEPTH),
      .WIDTH(BEAM_DATA_W)
  ) u_beat_ram (
      .clk_i    (clk_i),
      .wr_en_i  (beat_valid_i),
      .wr_addr_i(wr_ptr_q[SKID_ADDR_W-1:0]),
      .wr_data_i(beat_data_i),
      .rd_en_i  (rd_fire),
      .rd_addr_i(rd_ptr_q[SKID_ADDR_W-1:0]),
      .rd_data_o(m_axis_tdata_o)
  );

  // Advance the write and read pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
    end else if (beat_valid_i) begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
    end else if (rd_fire) begin
      rd_ptr_q <= rd_ptr_q + PTR_W'(1'b1);
    end
  end

  // Load the output register whenever it is empty or taken
  assign rd_blk = blk_q[rd_ptr_q[SKID_ADDR_W-1:SLOT_W]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
    end else if (rd_fire) begin
      tvalid_q <= 1'b1;
    end else if (m_axis_tready_i) begin
      tvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlast_q <= 1'b0;
      tuser_q <= '0;
    end else if (rd_fire) begin
      tlast_q         <= (rd_ptr_q[SLOT_W-1:0] == SLOT_W'(HOP - 1));
      tuser_q.disc    <= rd_blk.disc;
      tuser_q.trans   <= rd_blk.trans;
      tuser_q.epoch   <= rd_blk.epoch;
      tuser_q.time_at <= {rd_blk.tag_hi, rd_ptr_q[SLOT_W-1:0]};
    end
  end

  assign m_axis_tvalid_o = tvalid_q;
  assign m_axis_tlast_o  = tlast_q;
  assign m_axis_tuser_o  = tuser_q;

endmodule
