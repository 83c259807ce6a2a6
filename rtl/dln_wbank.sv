// Weight banks, register file, loader and commit controller

module dln_wbank
  import dln_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX
) (
    input logic clk_i,
    input logic rst_ni,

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

    output logic irq_o,
    output logic wbank_init_done,

    input dln_timebase_t              ingress_wbank_time,
    input logic                       ingress_wbank_sync_event,
    input logic                       ingress_wbank_release,
    input logic                       ingress_wbank_aligning,
    input logic                       ingress_wbank_cal_sel,
    input logic                       ingress_wbank_cal_applied,
    input logic                       ingress_wbank_mask_applied,
    input logic          [N_ELEM-1:0] ingress_wbank_mask_active,
    input logic          [N_ELEM-1:0] ingress_wbank_gap,
    input logic          [N_ELEM-1:0] ingress_wbank_underrun,
    input logic          [N_ELEM-1:0] ingress_wbank_overrun,
    input logic          [N_ELEM-1:0] ingress_wbank_link_drop,

    output logic      [TIME_W-1:0]            wbank_ingress_sync_time,
    output logic      [N_ELEM-1:0]            wbank_ingress_lane_en,
    output logic      [      15:0]            wbank_ingress_link_drop_cycles,
    output dln_wgt_t  [       1:0][N_ELEM-1:0] wbank_ingress_cal,
    output dln_pend_t                         wbank_ingress_pend_cal,
    output dln_pend_t                         wbank_ingress_pend_mask,
    output logic      [N_ELEM-1:0]            wbank_ingress_mask_next,

    input  logic                                          comb_wbank_rd_en,
    input  logic      [SLOT_W-1:0]                        comb_wbank_rd_slot,
    input  logic      [  N_USER:0]                        comb_wbank_bank,
    output dln_wgt_t  [N_BEAM-1:0][N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight,
    output dln_pend_t [  N_USER:0]                        wbank_comb_pend,
    input  logic      [  N_USER:0]                        comb_wbank_applied,
    input  logic      [N_BEAM-1:0]                        comb_wbank_sat,

    output logic [N_USER-1:0][N_AUX-1:0] wbank_canc_aux_sel,
    output logic [N_USER-1:0]            wbank_canc_bypass,
    input  logic [N_USER-1:0]            canc_wbank_sat,

    input logic [N_USER-1:0] sfb_wbank_drop
);

endmodule
