// Analysis filter bank

module dln_afb
  import dln_pkg::*;
#(
    parameter int unsigned N_ELEM = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_ELEM-1:0] ingress_afb_data,
    input dln_side_t              ingress_afb_side,

    output dln_cpx_t  [N_ELEM-1:0][N_LANE-1:0] afb_comb_data,
    output dln_side_t                          afb_comb_side
);

endmodule
