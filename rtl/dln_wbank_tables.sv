// Beam weight RAMs and calibration banks

module dln_wbank_tables
  import dln_pkg::*;
  import dln_wbank_pkg::*;
#(
    parameter  int unsigned N_ELEM = 32,
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX,
    localparam int unsigned BEAM_W = $clog2(N_BEAM)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic tables_init_done,

    input logic                  loader_tables_wr_en,
    input logic                  loader_tables_wr_cal,
    input logic [    BEAM_W-1:0] loader_tables_wr_beam,
    input logic [     SUB_W-1:0] loader_tables_wr_subband,
    input logic [   GROUP_W-1:0] loader_tables_wr_group,
    input logic [AXI_DATA_W-1:0] loader_tables_wr_data,

    input  logic                                          comb_wbank_rd_en,
    input  logic     [SLOT_W-1:0]                         comb_wbank_rd_slot,
    input  logic     [  N_USER:0]                         comb_wbank_bank,
    output dln_wgt_t [N_BEAM-1:0][N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight,

    input  logic                       ingress_wbank_cal_sel,
    output dln_wgt_t [1:0][N_ELEM-1:0] wbank_ingress_cal
);

  localparam int unsigned N_GROUP = N_ELEM / GROUP_ELEMS;
  localparam int unsigned ADDR_W = SLOT_W + 1;
  localparam int unsigned WORD_W = $bits(dln_wgt_t);
  localparam int unsigned ROW_W = N_ELEM * WORD_W;
  localparam int unsigned SEL_W = $clog2(N_USER + 1);
  localparam dln_wgt_t CAL_UNITY = '{re: 16'sh4000, im: 16'sh0000};

  logic                              init_done_q;
  logic     [ADDR_W-1:0]             sweep_addr_q;
  logic                              loader_bank;
  logic                              beam_write;
  logic     [LANE_W-1:0]             wr_lane;
  logic     [SLOT_W-1:0]             wr_slot;
  logic     [ADDR_W-1:0]             wr_addr;
  logic     [ ROW_W-1:0]             wr_data;
  logic     [ ROW_W-1:0]             wr_mask;

  dln_wgt_t [       1:0][N_ELEM-1:0] cal_q;

  // Clear both banks of every RAM, one address per cycle, after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      sweep_addr_q <= '0;
    end else if (!init_done_q) begin
      sweep_addr_q <= sweep_addr_q + ADDR_W'(1'b1);
      if (sweep_addr_q == '1) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign tables_init_done = init_done_q;

  // Loader writes go to the half the beamformer is not reading
  always_comb begin
    if (32'(loader_tables_wr_beam) < N_USER) begin
      loader_bank = !comb_wbank_bank[SEL_W'(loader_tables_wr_beam)];
    end else begin
      loader_bank = !comb_wbank_bank[N_USER];
    end
  end

  assign beam_write = loader_tables_wr_en && !loader_tables_wr_cal;
  assign wr_lane    = dln_lane_of(loader_tables_wr_subband);
  assign wr_slot    = dln_bitrev4(loader_tables_wr_subband[SLOT_W-1:0]);
  assign wr_addr    = init_done_q ? {loader_bank, wr_slot} : sweep_addr_q;

  // Place the beat on its four elements of the row and mask the rest. A
  // read-merge-write is impossible because the read port is busy every cycle.
  always_comb begin
    for (int unsigned g = 0; g < N_GROUP; g++) begin
      wr_data[g*AXI_DATA_W+:AXI_DATA_W] = init_done_q ? loader_tables_wr_data : '0;
      wr_mask[g*AXI_DATA_W+:AXI_DATA_W] = {AXI_DATA_W{!init_done_q ||
                                                      (32'(loader_tables_wr_group) == g)}};
    end
  end

  // One RAM per beam and lane, each word a whole row of elements
  for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
    localparam int unsigned SEL = (b < N_USER) ? b : N_USER;

    for (genvar l = 0; l < N_LANE; l++) begin : g_lane
      logic             wr_en;
      logic [ROW_W-1:0] rd_data;

      assign wr_en = !init_done_q ||
                     (beam_write && (32'(loader_tables_wr_beam) == b) && (32'(wr_lane) == l));

      dln_ram_1r1w #(
          .DEPTH(2 * N_SLOT),
          .WIDTH(ROW_W)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en),
          .wr_addr_i(wr_addr),
          .wr_data_i(wr_data),
          .wr_mask_i(wr_mask),
          .rd_en_i  (comb_wbank_rd_en),
          .rd_addr_i({comb_wbank_bank[SEL], comb_wbank_rd_slot}),
          .rd_data_o(rd_data)
      );

      assign wbank_comb_weight[b][l] = rd_data;
    end
  end

  // Calibration banks reset to unity; the loader fills the inactive one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < 2; bank++) begin
        for (int unsigned e = 0; e < N_ELEM; e++) begin
          cal_q[bank][e] <= CAL_UNITY;
        end
      end
    end else if (loader_tables_wr_en && loader_tables_wr_cal) begin
      for (int unsigned e = 0; e < N_ELEM; e++) begin
        if (32'(loader_tables_wr_group) == e / GROUP_ELEMS) begin
          cal_q[!ingress_wbank_cal_sel][e] <= loader_tables_wr_data[WORD_W*(e%GROUP_ELEMS)+:WORD_W];
        end
      end
    end
  end

  assign wbank_ingress_cal = cal_q;

endmodule
