// Stage taps for the exact checks

package dln_tap_pkg;
  import dln_pkg::*;

  localparam int unsigned MAX_BEAM = MAX_USER + MAX_AUX;

  typedef struct packed {
    logic [63:0]       cycle;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
  } dln_tap_slot_t;

  // Element samples leaving the ingress
  typedef struct packed {
    dln_tap_slot_t             at;
    logic [MAX_ELEM-1:0][31:0] data;
  } dln_tap_element_t;

  // Subband samples entering the beamformer
  typedef struct packed {
    dln_tap_slot_t                         at;
    logic [MAX_ELEM-1:0][N_LANE-1:0][31:0] data;
  } dln_tap_subband_t;

  // Beam samples, user beams first, then auxiliary beams
  typedef struct packed {
    dln_tap_slot_t                         at;
    logic [MAX_BEAM-1:0][N_LANE-1:0][31:0] data;
  } dln_tap_beam_t;

  bit capture = 1'b0;
  int ingress_taps = 0;
  int comb_taps = 0;
  int canc_taps = 0;

  dln_tap_element_t element_log[$];
  dln_tap_subband_t subband_log[$];
  dln_tap_beam_t comb_log[$];
  dln_tap_beam_t canc_log[$];

  function automatic logic [31:0] word_of(dln_cpx_t value);
    return {16'(value.im), 16'(value.re)};
  endfunction

  function automatic dln_tap_slot_t slot_of(dln_side_t side);
    dln_tap_slot_t at;
    at.cycle = dln_tb_pkg::dln_report::cycle_now;
    at.gen   = side.gen;
    at.tag   = side.tag;
    at.slot  = side.slot;
    return at;
  endfunction

  function void clear();
    element_log.delete();
    subband_log.delete();
    comb_log.delete();
    canc_log.delete();
  endfunction
endpackage

module dln_ingress_tap
  import dln_pkg::*;
  import dln_tap_pkg::*;
#(
    parameter int unsigned N_ELEM = 32
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input dln_cpx_t  [N_ELEM-1:0] data_i,
    input dln_side_t              side_i
);

  initial ingress_taps++;

  // Keep the samples of valid frames
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && capture && side_i.valid === 1'b1) begin
      dln_tap_element_t entry = '0;
      entry.at = slot_of(side_i);
      for (int e = 0; e < N_ELEM; e++) entry.data[e] = word_of(data_i[e]);
      element_log.push_back(entry);
    end
  end

endmodule

module dln_comb_tap
  import dln_pkg::*;
  import dln_tap_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input dln_cpx_t  [N_ELEM-1:0][N_LANE-1:0] subband_i,
    input dln_side_t                          subband_side_i,
    input dln_cpx_t  [N_USER-1:0][N_LANE-1:0] main_i,
    input dln_cpx_t  [ N_AUX-1:0][N_LANE-1:0] aux_i,
    input dln_side_t                          beam_side_i
);

  initial comb_taps++;

  // Keep the inputs and outputs of valid frames
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && capture) begin
      if (subband_side_i.valid === 1'b1) begin
        dln_tap_subband_t entry = '0;
        entry.at = slot_of(subband_side_i);
        for (int e = 0; e < N_ELEM; e++)
        for (int l = 0; l < N_LANE; l++) entry.data[e][l] = word_of(subband_i[e][l]);
        subband_log.push_back(entry);
      end
      if (beam_side_i.valid === 1'b1) begin
        dln_tap_beam_t entry = '0;
        entry.at = slot_of(beam_side_i);
        for (int l = 0; l < N_LANE; l++) begin
          for (int u = 0; u < N_USER; u++) entry.data[u][l] = word_of(main_i[u][l]);
          for (int a = 0; a < N_AUX; a++) entry.data[N_USER+a][l] = word_of(aux_i[a][l]);
        end
        comb_log.push_back(entry);
      end
    end
  end

endmodule

module dln_canc_tap
  import dln_pkg::*;
  import dln_tap_pkg::*;
#(
    parameter int unsigned N_USER = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input dln_cpx_t  [N_USER-1:0][N_LANE-1:0] data_i,
    input dln_side_t                          side_i
);

  initial canc_taps++;

  // Keep the outputs of valid frames
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1 && capture && side_i.valid === 1'b1) begin
      dln_tap_beam_t entry = '0;
      entry.at = slot_of(side_i);
      for (int u = 0; u < N_USER; u++)
      for (int l = 0; l < N_LANE; l++) entry.data[u][l] = word_of(data_i[u][l]);
      canc_log.push_back(entry);
    end
  end

endmodule

// The gate-level netlist keeps no unit boundaries to tap
`ifndef DLN_GATES
bind dln_ingress dln_ingress_tap #(
    .N_ELEM(N_ELEM)
) u_ingress_tap (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(ingress_afb_data),
    .side_i(ingress_afb_side)
);

bind dln_comb dln_comb_tap #(
    .N_ELEM(N_ELEM),
    .N_USER(N_USER),
    .N_AUX (N_AUX)
) u_comb_tap (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .subband_i     (afb_comb_data),
    .subband_side_i(afb_comb_side),
    .main_i        (comb_canc_main),
    .aux_i         (comb_canc_aux),
    .beam_side_i   (comb_canc_side)
);

bind dln_canc dln_canc_tap #(
    .N_USER(N_USER)
) u_canc_tap (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .data_i(canc_sfb_data),
    .side_i(canc_sfb_side)
);
`endif
