// Interference canceller

module dln_canc
  import dln_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX,
    localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] comb_canc_main,
    input dln_cpx_t  [ N_AUX-1:0][ N_LANE-1:0] comb_canc_aux,
    input logic      [N_BEAM-1:0][ N_LANE-1:0] comb_canc_sat,
    input dln_side_t                           comb_canc_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch,

    input logic [N_USER-1:0][N_AUX-1:0] wbank_canc_aux_sel,
    input logic [N_USER-1:0]            wbank_canc_bypass,

    input  logic                        qrd_canc_wr_en,
    input  logic     [USER_W-1:0]       qrd_canc_wr_beam,
    input  logic     [ SUB_W-1:0]       qrd_canc_wr_subband,
    input  dln_wgt_t [ N_AUX-1:0]       qrd_canc_wr_weight,
    input  logic                        qrd_canc_post_en,
    input  logic     [USER_W-1:0]       qrd_canc_post_beam,
    input  logic     [ N_SUB-1:0]       qrd_canc_post_mask,
    input  logic     [N_USER-1:0]       qrd_canc_zero,
    output logic     [N_USER-1:0]       canc_qrd_flip,
    output logic     [N_USER-1:0]       canc_wbank_sat,

    output dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] canc_sfb_data,
    output dln_side_t                           canc_sfb_side,
    output logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch
);

endmodule
