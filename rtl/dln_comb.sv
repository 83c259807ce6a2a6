// User and auxiliary beamformer

module dln_comb
  import dln_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_ELEM-1:0][N_LANE-1:0] afb_comb_data,
    input dln_side_t                          afb_comb_side,

    output logic                                          comb_wbank_rd_en,
    output logic      [SLOT_W-1:0]                        comb_wbank_rd_slot,
    output logic      [  N_USER:0]                        comb_wbank_bank,
    input  dln_wgt_t  [N_BEAM-1:0][N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight,
    input  dln_pend_t [  N_USER:0]                        wbank_comb_pend,
    output logic      [  N_USER:0]                        comb_wbank_applied,
    output logic      [N_BEAM-1:0]                        comb_wbank_sat,

    output dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] comb_canc_main,
    output dln_cpx_t  [ N_AUX-1:0][ N_LANE-1:0] comb_canc_aux,
    output logic      [N_BEAM-1:0][ N_LANE-1:0] comb_canc_sat,
    output dln_side_t                           comb_canc_side,
    output logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch
);

endmodule
