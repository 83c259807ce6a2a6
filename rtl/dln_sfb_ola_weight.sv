// Overlap-add tap-group weighting

module dln_sfb_ola_weight
  import dln_pkg::*;
  import dln_proto_pkg::*;
  import dln_sfb_pkg::*;
#(
    parameter int unsigned FIRST_GROUP = 0,
    parameter int unsigned N_GROUP     = TAP_GRP
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_sfb_fft_t [N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t              in_pos_i,

    output dln_sfb_acc_t [N_GROUP-1:0] out_prod_o
);

  localparam int unsigned VAL_SUM_W = FFT_W + 1;
  localparam int unsigned MUL_W = VAL_W + PROTO_W;

  if (N_GROUP == 0 || FIRST_GROUP + N_GROUP > TAP_GRP) begin : g_param_check
    $error("dln_sfb_ola_weight groups must lie within the TAP_GRP tap groups");
  end

  typedef struct packed {
    logic signed [VAL_W-1:0] im;
    logic signed [VAL_W-1:0] re;
  } val_t;

  val_t         [ N_LANE-1:0] val_p1;
  logic                       odd_p1;
  logic signed  [PROTO_W-1:0] coef_p1 [N_GROUP];
  val_t         [N_GROUP-1:0] tap_val;
  dln_sfb_acc_t [N_GROUP-1:0] prod_p2;

  // Round an inverse FFT output to the value width and clip it
  function automatic logic signed [VAL_W-1:0] round_val(input logic signed [FFT_W-1:0] value);
    logic signed [VAL_SUM_W-1:0] scaled;
    scaled = (VAL_SUM_W'(value) + VAL_SUM_W'(1 << (VAL_SHIFT - 1))) >>> VAL_SHIFT;
    if (scaled > VAL_SUM_W'((1 << (VAL_W - 1)) - 1)) begin
      round_val = $signed({1'b0, {(VAL_W - 1) {1'b1}}});
    end else if (scaled < -VAL_SUM_W'(1 << (VAL_W - 1))) begin
      round_val = $signed({1'b1, {(VAL_W - 1) {1'b0}}});
    end else begin
      round_val = $signed(scaled[VAL_W-1:0]);
    end
  endfunction

  // Scale a coefficient product to the accumulator
  function automatic logic signed [ACC_W-1:0] scale_prod(input logic signed [MUL_W-1:0] value);
    scale_prod = ACC_W'(value >>> PROD_SHIFT);
  endfunction

  // Scale both inverse FFT outputs to the multiplier width
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < N_LANE; lane++) begin
      val_p1[lane].re <= round_val(in_data_i[lane].re);
      val_p1[lane].im <= round_val(in_data_i[lane].im);
    end
  end

  // Look up the coefficient of each tap group for the next position
  always_ff @(posedge clk_i) begin
    for (int unsigned group = FIRST_GROUP; group < FIRST_GROUP + N_GROUP; group++) begin
      coef_p1[group-FIRST_GROUP] <= PROTO_COEF[HOP*group+32'(in_pos_i.slot)];
    end
  end

  // Carry the frame parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odd_p1 <= 1'b0;
    end else begin
      odd_p1 <= in_pos_i.odd;
    end
  end

  // Pick the point for each tap group, n + 16 when frame + group is even
  always_comb begin
    for (int unsigned group = FIRST_GROUP; group < FIRST_GROUP + N_GROUP; group++) begin
      tap_val[group-FIRST_GROUP] = val_p1[~(odd_p1^group[0])];
    end
  end

  // Weight each tap group
  always_ff @(posedge clk_i) begin
    for (int unsigned group = 0; group < N_GROUP; group++) begin
      prod_p2[group].re <= scale_prod(tap_val[group].re * coef_p1[group]);
      prod_p2[group].im <= scale_prod(tap_val[group].im * coef_p1[group]);
    end
  end

  assign out_prod_o = prod_p2;

endmodule
