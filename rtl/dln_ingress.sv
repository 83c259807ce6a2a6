// Element ingress

module dln_ingress
  import dln_pkg::*;
#(
    parameter int unsigned N_ELEM = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic sync_i,

    input  logic [N_ELEM-1:0]                  s_axis_elem_tvalid,
    output logic [N_ELEM-1:0]                  s_axis_elem_tready,
    input  logic [N_ELEM-1:0][ELEM_DATA_W-1:0] s_axis_elem_tdata,
    input  logic [N_ELEM-1:0]                  s_axis_elem_tuser,

    input logic      [TIME_W-1:0]            wbank_ingress_sync_time,
    input logic      [N_ELEM-1:0]            wbank_ingress_lane_en,
    input logic      [      15:0]            wbank_ingress_link_drop_cycles,
    input dln_wgt_t  [       1:0][N_ELEM-1:0] wbank_ingress_cal,
    input dln_pend_t                         wbank_ingress_pend_cal,
    input dln_pend_t                         wbank_ingress_pend_mask,
    input logic      [N_ELEM-1:0]            wbank_ingress_mask_next,

    output dln_cpx_t      [N_ELEM-1:0] ingress_afb_data,
    output dln_side_t                  ingress_afb_side,
    output dln_timebase_t              ingress_wbank_time,
    output logic                       ingress_wbank_sync_event,
    output logic                       ingress_wbank_release,
    output logic                       ingress_wbank_aligning,
    output logic                       ingress_wbank_cal_sel,
    output logic                       ingress_wbank_cal_applied,
    output logic                       ingress_wbank_mask_applied,
    output logic          [N_ELEM-1:0] ingress_wbank_mask_active,
    output logic          [N_ELEM-1:0] ingress_wbank_gap,
    output logic          [N_ELEM-1:0] ingress_wbank_underrun,
    output logic          [N_ELEM-1:0] ingress_wbank_overrun,
    output logic          [N_ELEM-1:0] ingress_wbank_link_drop
);

endmodule
