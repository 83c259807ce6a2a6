// Synthesis polyphase filter and overlap-add

module dln_sfb_ola
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dln_sfb_fft_t [N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t              in_pos_i,

    output dln_cpx_t              out_data_o,
    output logic     [SLOT_W-1:0] out_slot_o
);

  // The weighting is cut in two so that each part can be laid out on its own
  localparam int unsigned N_WEIGHT_PART = 2;
  localparam int unsigned PART_GROUPS = TAP_GRP / N_WEIGHT_PART;

  if (PART_GROUPS * N_WEIGHT_PART != TAP_GRP) begin : g_param_check
    $error("dln_sfb_ola needs TAP_GRP to split evenly between the weighting parts");
  end

  dln_sfb_acc_t [TAP_GRP-1:0] weight_sum_prod;

  // Weight the tap groups
  for (genvar part = 0; part < N_WEIGHT_PART; part++) begin : g_weight
    dln_sfb_ola_weight #(
        .FIRST_GROUP(part * PART_GROUPS),
        .N_GROUP    (PART_GROUPS)
    ) u_weight (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_data_i (in_data_i),
        .in_pos_i  (in_pos_i),
        .out_prod_o(weight_sum_prod[part*PART_GROUPS+:PART_GROUPS])
    );
  end

  // Add the groups and round
  dln_sfb_ola_sum u_sum (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .in_slot_i (in_pos_i.slot),
      .in_prod_i (weight_sum_prod),
      .out_data_o(out_data_o),
      .out_slot_o(out_slot_o)
  );

endmodule
