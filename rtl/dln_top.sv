// Delano-DBF top level

module dln_top
  import dln_pkg::*;
  import dln_wbank_pkg::*;
  import dln_qrd_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic sync_i,

    // Element lanes
    input  logic [N_ELEM-1:0]                  s_axis_elem_tvalid,
    output logic [N_ELEM-1:0]                  s_axis_elem_tready,
    input  logic [N_ELEM-1:0][ELEM_DATA_W-1:0] s_axis_elem_tdata,
    input  logic [N_ELEM-1:0]                  s_axis_elem_tuser,

    // Control and status
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic                    s_apb_pready,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pslverr,

    // Weight loader
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // User beams
    output logic [N_USER-1:0]                  m_axis_beam_tvalid,
    input  logic [N_USER-1:0]                  m_axis_beam_tready,
    output logic [N_USER-1:0][BEAM_DATA_W-1:0] m_axis_beam_tdata,
    output logic [N_USER-1:0]                  m_axis_beam_tlast,
    output logic [N_USER-1:0][BEAM_USER_W-1:0] m_axis_beam_tuser,

    output logic irq_o
);

  localparam int unsigned N_BEAM = N_USER + N_AUX;
  localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1;

  logic                                                           rst_n;

  // Ingress side
  logic                                                           wbank_init_done;
  logic           [    TIME_W-1:0]                                wbank_ingress_sync_time;
  logic           [    N_ELEM-1:0]                                wbank_ingress_lane_en;
  dln_wgt_t       [           1:0][       N_ELEM-1:0]             wbank_ingress_cal;
  dln_pend_t                                                      wbank_ingress_pend_cal;
  dln_pend_t                                                      wbank_ingress_pend_mask;
  logic           [    N_ELEM-1:0]                                wbank_ingress_mask_next;
  dln_cpx_t       [    N_ELEM-1:0]                                ingress_afb_data;
  dln_side_t                                                      ingress_afb_side;
  dln_timebase_t                                                  ingress_wbank_time;
  logic                                                           ingress_wbank_sync_event;
  logic                                                           ingress_wbank_aligning;
  logic                                                           ingress_wbank_cal_sel;
  logic                                                           ingress_wbank_cal_applied;
  logic                                                           ingress_wbank_mask_applied;
  logic           [    N_ELEM-1:0]                                ingress_wbank_mask_active;
  logic           [    N_ELEM-1:0]                                ingress_wbank_gap;
  logic           [    N_ELEM-1:0]                                ingress_wbank_underrun;
  logic           [    N_ELEM-1:0]                                ingress_wbank_overrun;
  logic           [    N_ELEM-1:0]                                ingress_wbank_link_drop;
  logic           [    N_ELEM-1:0]                                ingress_wbank_missed_mark;

  // Analysis bank to beamformer
  dln_cpx_t       [    N_ELEM-1:0][       N_LANE-1:0]             afb_comb_data;
  dln_side_t                                                      afb_comb_side;

  // Beamformer
  logic                                                           comb_wbank_rd_en;
  logic           [    SLOT_W-1:0]                                comb_wbank_rd_slot;
  logic           [      N_USER:0]                                comb_wbank_bank;
  dln_wgt_t       [    N_BEAM-1:0][       N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight;
  dln_pend_t      [      N_USER:0]                                wbank_comb_pend;
  logic           [     N_AUX-1:0]                                wbank_comb_aux_changed;
  logic           [      N_USER:0]                                comb_wbank_applied;
  logic           [    N_BEAM-1:0]                                comb_wbank_sat;
  dln_cpx_t       [    N_USER-1:0][       N_LANE-1:0]             comb_canc_main;
  dln_cpx_t       [     N_AUX-1:0][       N_LANE-1:0]             comb_canc_aux;
  logic           [    N_BEAM-1:0][       N_LANE-1:0]             comb_canc_sat;
  dln_side_t                                                      comb_canc_side;
  logic           [    N_USER-1:0][      EPOCH_W-1:0]             comb_canc_epoch;
  logic           [    N_USER-1:0]                                comb_canc_switch;
  logic           [     N_AUX-1:0]                                comb_snap_aux_changed;

  // Snapshot unit and solver
  logic           [    N_USER-1:0][ADAPT_SHIFT_W-1:0]             wbank_snap_input_shift;
  logic           [    N_USER-1:0][        N_AUX-1:0]             wbank_snap_aux_sel;
  logic           [    N_USER-1:0]                                wbank_snap_reset;
  dln_change_t                                                    wbank_snap_change;
  logic           [    N_USER-1:0]                                snap_wbank_skip;
  dln_qrd_issue_t                                                 snap_qrd_issue;
  logic           [    N_USER-1:0]                                snap_qrd_reset;
  logic           [    N_USER-1:0][        N_AUX-1:0]             snap_qrd_aux_sel;
  logic           [    N_USER-1:0]                                snap_top_keep;
  logic           [    N_USER-1:0]                                top_qrd_keep;
  logic           [    N_USER-1:0][ QRD_LAMBDA_W-1:0]             wbank_qrd_lambda_shift;
  logic           [QRD_DIAG_W-1:0]                                wbank_qrd_delta;
  logic           [QRD_DIAG_W-1:0]                                wbank_qrd_r_floor;
  dln_qrd_stat_t  [    N_USER-1:0]                                qrd_wbank_stat;
  logic           [    N_USER-1:0]                                top_qrd_reset;

  // Canceller
  logic           [    N_USER-1:0]                                wbank_canc_bypass;
  logic                                                           qrd_canc_wr_en;
  logic           [    USER_W-1:0]                                qrd_canc_wr_beam;
  logic           [     SUB_W-1:0]                                qrd_canc_wr_subband;
  dln_wgt_t       [     N_AUX-1:0]                                qrd_canc_wr_weight;
  logic                                                           qrd_canc_post_en;
  logic           [    USER_W-1:0]                                qrd_canc_post_beam;
  logic           [     N_SUB-1:0]                                qrd_canc_post_mask;
  logic           [    N_USER-1:0]                                qrd_canc_zero;
  logic           [    N_USER-1:0]                                top_canc_zero;
  logic           [    N_USER-1:0]                                canc_qrd_flip;
  logic           [    N_USER-1:0]                                canc_wbank_sat;
  dln_cpx_t       [    N_USER-1:0][       N_LANE-1:0]             canc_sfb_data;
  dln_side_t                                                      canc_sfb_side;
  logic           [    N_USER-1:0][      EPOCH_W-1:0]             canc_sfb_epoch;
  logic           [    N_USER-1:0]                                canc_sfb_switch;

  // Synthesis bank
  logic           [    N_USER-1:0]                                sfb_wbank_drop;

  // Reset release
  dln_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Lane control words
  logic [  LINK_DROP_W-1:0] wbank_ingress_link_drop_cycles;
  logic [MARK_PERIOD_W-1:0] wbank_ingress_mark_period;

  // Lanes, alignment, calibration and mask
  dln_ingress #(
      .N_ELEM(N_ELEM)
  ) u_ingress (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .init_done_i                   (wbank_init_done),
      .sync_i                        (sync_i),
      .s_axis_elem_tvalid            (s_axis_elem_tvalid),
      .s_axis_elem_tready            (s_axis_elem_tready),
      .s_axis_elem_tdata             (s_axis_elem_tdata),
      .s_axis_elem_tuser             (s_axis_elem_tuser),
      .wbank_ingress_sync_time       (wbank_ingress_sync_time),
      .wbank_ingress_lane_en         (wbank_ingress_lane_en),
      .wbank_ingress_link_drop_cycles(wbank_ingress_link_drop_cycles),
      .wbank_ingress_mark_period     (wbank_ingress_mark_period),
      .wbank_ingress_cal             (wbank_ingress_cal),
      .wbank_ingress_pend_cal        (wbank_ingress_pend_cal),
      .wbank_ingress_pend_mask       (wbank_ingress_pend_mask),
      .wbank_ingress_mask_next       (wbank_ingress_mask_next),
      .ingress_afb_data              (ingress_afb_data),
      .ingress_afb_side              (ingress_afb_side),
      .ingress_wbank_time            (ingress_wbank_time),
      .ingress_wbank_sync_event      (ingress_wbank_sync_event),
      .ingress_wbank_aligning        (ingress_wbank_aligning),
      .ingress_wbank_cal_sel         (ingress_wbank_cal_sel),
      .ingress_wbank_cal_applied     (ingress_wbank_cal_applied),
      .ingress_wbank_mask_applied    (ingress_wbank_mask_applied),
      .ingress_wbank_mask_active     (ingress_wbank_mask_active),
      .ingress_wbank_gap             (ingress_wbank_gap),
      .ingress_wbank_underrun        (ingress_wbank_underrun),
      .ingress_wbank_overrun         (ingress_wbank_overrun),
      .ingress_wbank_link_drop       (ingress_wbank_link_drop),
      .ingress_wbank_missed_mark     (ingress_wbank_missed_mark)
  );

  // Analysis filter bank
  dln_afb #(
      .N_ELEM(N_ELEM)
  ) u_afb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ingress_afb_data(ingress_afb_data),
      .ingress_afb_side(ingress_afb_side),
      .afb_comb_data   (afb_comb_data),
      .afb_comb_side   (afb_comb_side)
  );

  // User and auxiliary beam sums
  dln_comb #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_comb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .afb_comb_data         (afb_comb_data),
      .afb_comb_side         (afb_comb_side),
      .comb_wbank_rd_en      (comb_wbank_rd_en),
      .comb_wbank_rd_slot    (comb_wbank_rd_slot),
      .comb_wbank_bank       (comb_wbank_bank),
      .wbank_comb_weight     (wbank_comb_weight),
      .wbank_comb_pend       (wbank_comb_pend),
      .wbank_comb_aux_changed(wbank_comb_aux_changed),
      .comb_wbank_applied    (comb_wbank_applied),
      .comb_wbank_sat        (comb_wbank_sat),
      .comb_canc_main        (comb_canc_main),
      .comb_canc_aux         (comb_canc_aux),
      .comb_canc_sat         (comb_canc_sat),
      .comb_canc_side        (comb_canc_side),
      .comb_canc_epoch       (comb_canc_epoch),
      .comb_canc_switch      (comb_canc_switch),
      .comb_snap_aux_changed (comb_snap_aux_changed)
  );

  // Zero a beam's canceller at its adapt reset, or at an auxiliary switch that changes a beam of
  // the selection it restarted with
  always_comb begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      top_canc_zero[u] = wbank_snap_reset[u] || |(comb_snap_aux_changed & snap_qrd_aux_sel[u]);
    end
  end

  // Stop the solver's capture window at the same request. The snapshot unit
  // restarts the problems rounds later, and a window that had already
  // captured the beam would otherwise post pre-reset weights after the zeroing.
  assign top_qrd_reset = snap_qrd_reset | top_canc_zero;

  // A calibration or mask restart keeps the canceller weights in use, unless a zeroing
  // request meets it
  assign top_qrd_keep  = snap_top_keep & ~top_canc_zero;

  // Snapshot capture and pass issue
  dln_snap #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_snap (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .comb_canc_main        (comb_canc_main),
      .comb_canc_aux         (comb_canc_aux),
      .comb_canc_sat         (comb_canc_sat),
      .comb_canc_side        (comb_canc_side),
      .comb_snap_aux_changed (comb_snap_aux_changed),
      .wbank_snap_input_shift(wbank_snap_input_shift),
      .wbank_snap_aux_sel    (wbank_snap_aux_sel),
      .wbank_snap_reset      (wbank_snap_reset),
      .wbank_snap_change     (wbank_snap_change),
      .snap_qrd_issue        (snap_qrd_issue),
      .snap_qrd_reset        (snap_qrd_reset),
      .snap_qrd_aux_sel      (snap_qrd_aux_sel),
      .snap_top_keep         (snap_top_keep),
      .snap_wbank_skip       (snap_wbank_skip)
  );

  // QRD-RLS solver
  dln_qrd #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_qrd (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .snap_qrd_issue        (snap_qrd_issue),
      .top_qrd_reset         (top_qrd_reset),
      .top_qrd_keep          (top_qrd_keep),
      .wbank_qrd_lambda_shift(wbank_qrd_lambda_shift),
      .snap_qrd_aux_sel      (snap_qrd_aux_sel),
      .wbank_qrd_delta       (wbank_qrd_delta),
      .wbank_qrd_r_floor     (wbank_qrd_r_floor),
      .qrd_canc_wr_en        (qrd_canc_wr_en),
      .qrd_canc_wr_beam      (qrd_canc_wr_beam),
      .qrd_canc_wr_subband   (qrd_canc_wr_subband),
      .qrd_canc_wr_weight    (qrd_canc_wr_weight),
      .qrd_canc_post_en      (qrd_canc_post_en),
      .qrd_canc_post_beam    (qrd_canc_post_beam),
      .qrd_canc_post_mask    (qrd_canc_post_mask),
      .qrd_canc_zero         (qrd_canc_zero),
      .canc_qrd_flip         (canc_qrd_flip),
      .qrd_wbank_stat        (qrd_wbank_stat)
  );

  // Interference canceller
  dln_canc #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_canc (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .comb_canc_main     (comb_canc_main),
      .comb_canc_aux      (comb_canc_aux),
      .comb_canc_side     (comb_canc_side),
      .comb_canc_epoch    (comb_canc_epoch),
      .comb_canc_switch   (comb_canc_switch),
      .wbank_canc_bypass  (wbank_canc_bypass),
      .qrd_canc_wr_en     (qrd_canc_wr_en),
      .qrd_canc_wr_beam   (qrd_canc_wr_beam),
      .qrd_canc_wr_subband(qrd_canc_wr_subband),
      .qrd_canc_wr_weight (qrd_canc_wr_weight),
      .qrd_canc_post_en   (qrd_canc_post_en),
      .qrd_canc_post_beam (qrd_canc_post_beam),
      .qrd_canc_post_mask (qrd_canc_post_mask),
      .qrd_canc_zero      (qrd_canc_zero),
      .top_canc_zero      (top_canc_zero),
      .canc_qrd_flip      (canc_qrd_flip),
      .canc_wbank_sat     (canc_wbank_sat),
      .canc_sfb_data      (canc_sfb_data),
      .canc_sfb_side      (canc_sfb_side),
      .canc_sfb_epoch     (canc_sfb_epoch),
      .canc_sfb_switch    (canc_sfb_switch)
  );

  // Synthesis filter bank and beam outputs
  dln_sfb #(
      .N_USER(N_USER)
  ) u_sfb (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .canc_sfb_data     (canc_sfb_data),
      .canc_sfb_side     (canc_sfb_side),
      .canc_sfb_epoch    (canc_sfb_epoch),
      .canc_sfb_switch   (canc_sfb_switch),
      .m_axis_beam_tvalid(m_axis_beam_tvalid),
      .m_axis_beam_tready(m_axis_beam_tready),
      .m_axis_beam_tdata (m_axis_beam_tdata),
      .m_axis_beam_tlast (m_axis_beam_tlast),
      .m_axis_beam_tuser (m_axis_beam_tuser),
      .sfb_wbank_drop    (sfb_wbank_drop)
  );

  // Beam power at the beamformer and canceller outputs
  logic [POWER_FRAMES_W-1:0]                 wbank_power_frames;
  logic                                      wbank_power_restart;
  logic [        N_USER-1:0][APB_DATA_W-1:0] power_wbank_main;
  logic [        N_USER-1:0][APB_DATA_W-1:0] power_wbank_canc;
  logic [    APB_DATA_W-1:0]                 power_wbank_tag;

  dln_power #(
      .N_USER(N_USER)
  ) u_power (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .comb_canc_main     (comb_canc_main),
      .comb_canc_side     (comb_canc_side),
      .canc_sfb_data      (canc_sfb_data),
      .canc_sfb_side      (canc_sfb_side),
      .wbank_power_frames (wbank_power_frames),
      .wbank_power_restart(wbank_power_restart),
      .power_wbank_main   (power_wbank_main),
      .power_wbank_canc   (power_wbank_canc),
      .power_wbank_tag    (power_wbank_tag)
  );

  // Registers, loader, banks and commits
  dln_wbank #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_wbank (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_n),
      .s_apb_psel                    (s_apb_psel),
      .s_apb_penable                 (s_apb_penable),
      .s_apb_pwrite                  (s_apb_pwrite),
      .s_apb_paddr                   (s_apb_paddr),
      .s_apb_pwdata                  (s_apb_pwdata),
      .s_apb_pstrb                   (s_apb_pstrb),
      .s_apb_pprot                   (s_apb_pprot),
      .s_apb_pready                  (s_apb_pready),
      .s_apb_prdata                  (s_apb_prdata),
      .s_apb_pslverr                 (s_apb_pslverr),
      .s_axi_awid                    (s_axi_awid),
      .s_axi_awaddr                  (s_axi_awaddr),
      .s_axi_awlen                   (s_axi_awlen),
      .s_axi_awsize                  (s_axi_awsize),
      .s_axi_awburst                 (s_axi_awburst),
      .s_axi_awvalid                 (s_axi_awvalid),
      .s_axi_awready                 (s_axi_awready),
      .s_axi_wdata                   (s_axi_wdata),
      .s_axi_wstrb                   (s_axi_wstrb),
      .s_axi_wlast                   (s_axi_wlast),
      .s_axi_wvalid                  (s_axi_wvalid),
      .s_axi_wready                  (s_axi_wready),
      .s_axi_bid                     (s_axi_bid),
      .s_axi_bresp                   (s_axi_bresp),
      .s_axi_bvalid                  (s_axi_bvalid),
      .s_axi_bready                  (s_axi_bready),
      .s_axi_arid                    (s_axi_arid),
      .s_axi_araddr                  (s_axi_araddr),
      .s_axi_arlen                   (s_axi_arlen),
      .s_axi_arsize                  (s_axi_arsize),
      .s_axi_arburst                 (s_axi_arburst),
      .s_axi_arvalid                 (s_axi_arvalid),
      .s_axi_arready                 (s_axi_arready),
      .s_axi_rid                     (s_axi_rid),
      .s_axi_rdata                   (s_axi_rdata),
      .s_axi_rresp                   (s_axi_rresp),
      .s_axi_rlast                   (s_axi_rlast),
      .s_axi_rvalid                  (s_axi_rvalid),
      .s_axi_rready                  (s_axi_rready),
      .irq_o                         (irq_o),
      .wbank_init_done               (wbank_init_done),
      .ingress_wbank_time            (ingress_wbank_time),
      .ingress_wbank_sync_event      (ingress_wbank_sync_event),
      .ingress_wbank_aligning        (ingress_wbank_aligning),
      .ingress_wbank_cal_sel         (ingress_wbank_cal_sel),
      .ingress_wbank_cal_applied     (ingress_wbank_cal_applied),
      .ingress_wbank_mask_applied    (ingress_wbank_mask_applied),
      .ingress_wbank_mask_active     (ingress_wbank_mask_active),
      .ingress_wbank_gap             (ingress_wbank_gap),
      .ingress_wbank_underrun        (ingress_wbank_underrun),
      .ingress_wbank_overrun         (ingress_wbank_overrun),
      .ingress_wbank_link_drop       (ingress_wbank_link_drop),
      .ingress_wbank_missed_mark     (ingress_wbank_missed_mark),
      .wbank_ingress_sync_time       (wbank_ingress_sync_time),
      .wbank_ingress_lane_en         (wbank_ingress_lane_en),
      .wbank_ingress_link_drop_cycles(wbank_ingress_link_drop_cycles),
      .wbank_ingress_mark_period     (wbank_ingress_mark_period),
      .wbank_ingress_cal             (wbank_ingress_cal),
      .wbank_ingress_pend_cal        (wbank_ingress_pend_cal),
      .wbank_ingress_pend_mask       (wbank_ingress_pend_mask),
      .wbank_ingress_mask_next       (wbank_ingress_mask_next),
      .comb_wbank_rd_en              (comb_wbank_rd_en),
      .comb_wbank_rd_slot            (comb_wbank_rd_slot),
      .comb_wbank_bank               (comb_wbank_bank),
      .wbank_comb_weight             (wbank_comb_weight),
      .wbank_comb_pend               (wbank_comb_pend),
      .wbank_comb_aux_changed        (wbank_comb_aux_changed),
      .comb_wbank_applied            (comb_wbank_applied),
      .comb_wbank_sat                (comb_wbank_sat),
      .wbank_canc_bypass             (wbank_canc_bypass),
      .canc_wbank_sat                (canc_wbank_sat),
      .wbank_snap_input_shift        (wbank_snap_input_shift),
      .wbank_snap_aux_sel            (wbank_snap_aux_sel),
      .wbank_snap_reset              (wbank_snap_reset),
      .wbank_snap_change             (wbank_snap_change),
      .snap_wbank_skip               (snap_wbank_skip),
      .wbank_qrd_lambda_shift        (wbank_qrd_lambda_shift),
      .wbank_qrd_delta               (wbank_qrd_delta),
      .wbank_qrd_r_floor             (wbank_qrd_r_floor),
      .qrd_wbank_stat                (qrd_wbank_stat),
      .sfb_wbank_drop                (sfb_wbank_drop),
      .wbank_power_frames            (wbank_power_frames),
      .wbank_power_restart           (wbank_power_restart),
      .power_wbank_main              (power_wbank_main),
      .power_wbank_canc              (power_wbank_canc),
      .power_wbank_tag               (power_wbank_tag)
  );

endmodule
