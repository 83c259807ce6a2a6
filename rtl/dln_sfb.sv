// Synthesis filter bank and beam outputs

module dln_sfb
  import dln_pkg::*;
#(
    parameter int unsigned N_USER = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] canc_sfb_data,
    input dln_side_t                           canc_sfb_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch,

    output logic [N_USER-1:0]                  m_axis_beam_tvalid,
    input  logic [N_USER-1:0]                  m_axis_beam_tready,
    output logic [N_USER-1:0][BEAM_DATA_W-1:0] m_axis_beam_tdata,
    output logic [N_USER-1:0]                  m_axis_beam_tlast,
    output logic [N_USER-1:0][BEAM_USER_W-1:0] m_axis_beam_tuser,

    output logic [N_USER-1:0] sfb_wbank_drop
);

endmodule
