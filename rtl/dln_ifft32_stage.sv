// Inverse FFT radix-2 stage

module dln_ifft32_stage
  import dln_pkg::*;
  import dln_sfb_pkg::*;
#(
    parameter int unsigned STAGE = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_sfb_fft_t [N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t              in_pos_i,

    output dln_sfb_fft_t [N_LANE-1:0] out_data_o,
    output dln_sfb_pos_t              out_pos_o
);

  // Pairs are SPAN slots apart, and twiddle index q steps by 16 / SPAN / 2
  localparam int unsigned SPAN = 1 << (STAGE - 2);
  localparam int unsigned SPAN_LOG2 = STAGE - 2;
  localparam int unsigned TWID_STEP_LOG2 = 5 - STAGE;
  localparam int unsigned SUM_W = FFT_W + 1;
  localparam int unsigned PROD_W = FFT_W + TWID_W;
  localparam int unsigned ROUND_W = PROD_W + 1;
  localparam int ROUND_HALF = 1 << (TWID_FRAC - 1);

  dln_sfb_fft_t lo_dly_q [SPAN];
  dln_sfb_fft_t up_dly_q [SPAN];
  dln_sfb_pos_t pos_dly_q[SPAN];
  logic         swap;
  dln_sfb_fft_t pair_up;
  dln_sfb_fft_t pair_lo;
  dln_sfb_fft_t pair_x0;
  dln_sfb_pos_t pair_pos;

  // Clip a butterfly sum to the stage width
  function automatic logic signed [FFT_W-1:0] clip_sum(input logic signed [SUM_W-1:0] value);
    if (value[SUM_W-1] != value[SUM_W-2]) begin
      clip_sum = $signed({value[SUM_W-1], {(FFT_W - 1) {~value[SUM_W-1]}}});
    end else begin
      clip_sum = $signed(value[FFT_W-1:0]);
    end
  endfunction

  // Scale a rounded twiddle product back to the stage width and clip it
  function automatic logic signed [FFT_W-1:0] clip_prod(input logic signed [ROUND_W-1:0] value);
    logic signed [ROUND_W-1:0] scaled;
    scaled = value >>> TWID_FRAC;
    if (scaled > ROUND_W'((1 << (FFT_W - 1)) - 1)) begin
      clip_prod = $signed({1'b0, {(FFT_W - 1) {1'b1}}});
    end else if (scaled < -ROUND_W'(1 << (FFT_W - 1))) begin
      clip_prod = $signed({1'b1, {(FFT_W - 1) {1'b0}}});
    end else begin
      clip_prod = $signed(scaled[FFT_W-1:0]);
    end
  endfunction

  // Delay lane 1 by SPAN slots
  always_ff @(posedge clk_i) begin
    lo_dly_q[0] <= in_data_i[1];
    for (int unsigned i = 1; i < SPAN; i++) begin
      lo_dly_q[i] <= lo_dly_q[i-1];
    end
  end

  // Swap lanes in the upper half of every 2 * SPAN slots
  assign swap    = in_pos_i.slot[SPAN_LOG2];
  assign pair_up = swap ? lo_dly_q[SPAN-1] : in_data_i[0];
  assign pair_lo = swap ? in_data_i[0] : lo_dly_q[SPAN-1];

  // Delay the upper lane by SPAN slots to complete the pair
  always_ff @(posedge clk_i) begin
    up_dly_q[0] <= pair_up;
    for (int unsigned i = 1; i < SPAN; i++) begin
      up_dly_q[i] <= up_dly_q[i-1];
    end
  end

  // Delay the position with the pair
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < SPAN; i++) begin
        pos_dly_q[i] <= '0;
      end
    end else begin
      pos_dly_q[0] <= in_pos_i;
      for (int unsigned i = 1; i < SPAN; i++) begin
        pos_dly_q[i] <= pos_dly_q[i-1];
      end
    end
  end

  assign pair_x0  = up_dly_q[SPAN-1];
  assign pair_pos = pos_dly_q[SPAN-1];

  if (STAGE == 2) begin : g_trivial

    dln_sfb_fft_t              twiddled;
    dln_sfb_fft_t [N_LANE-1:0] out_p1;
    dln_sfb_pos_t              pos_p1;
    logic signed  [ SUM_W-1:0] neg_im;

    // Multiply by 1 in even slots and by j in odd slots
    assign neg_im = -SUM_W'(pair_lo.im);

    always_comb begin
      twiddled = pair_lo;
      if (pair_pos.slot[0]) begin
        twiddled.re = clip_sum(neg_im);
        twiddled.im = pair_lo.re;
      end
    end

    // Butterfly
    always_ff @(posedge clk_i) begin
      out_p1[0].re <= clip_sum(SUM_W'(pair_x0.re) + SUM_W'(twiddled.re));
      out_p1[0].im <= clip_sum(SUM_W'(pair_x0.im) + SUM_W'(twiddled.im));
      out_p1[1].re <= clip_sum(SUM_W'(pair_x0.re) - SUM_W'(twiddled.re));
      out_p1[1].im <= clip_sum(SUM_W'(pair_x0.im) - SUM_W'(twiddled.im));
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pos_p1 <= '0;
      end else begin
        pos_p1 <= pair_pos;
      end
    end

    assign out_data_o = out_p1;
    assign out_pos_o  = pos_p1;

  end else begin : g_twiddle

    logic signed  [PROD_W-1:0] prod_rr_p1;
    logic signed  [PROD_W-1:0] prod_ii_p1;
    logic signed  [PROD_W-1:0] prod_ri_p1;
    logic signed  [PROD_W-1:0] prod_ir_p1;
    dln_sfb_fft_t              x0_p1;
    dln_sfb_pos_t              pos_p1;
    dln_sfb_fft_t              twiddled_p2;
    dln_sfb_fft_t              x0_p2;
    dln_sfb_pos_t              pos_p2;
    dln_sfb_fft_t [N_LANE-1:0] out_p3;
    dln_sfb_pos_t              pos_p3;
    logic signed  [TWID_W-1:0] twid_cos;
    logic signed  [TWID_W-1:0] twid_sin;
    logic         [SLOT_W-1:0] twid_idx;

    // Twiddle W^(q * 16 / SPAN / 2) with q the pair position modulo 2 * SPAN
    assign twid_idx = (pair_pos.slot & SLOT_W'(2 * SPAN - 1)) << TWID_STEP_LOG2;
    assign twid_cos = TWID_COS[twid_idx];
    assign twid_sin = TWID_SIN[twid_idx];

    // Multiply the lower input by the twiddle, with the rounding offset in one product of each part
    always_ff @(posedge clk_i) begin
      prod_rr_p1 <= PROD_W'(pair_lo.re) * PROD_W'(twid_cos) + PROD_W'(ROUND_HALF);
      prod_ii_p1 <= PROD_W'(pair_lo.im) * PROD_W'(twid_sin);
      prod_ri_p1 <= PROD_W'(pair_lo.re) * PROD_W'(twid_sin) + PROD_W'(ROUND_HALF);
      prod_ir_p1 <= PROD_W'(pair_lo.im) * PROD_W'(twid_cos);
      x0_p1      <= pair_x0;
    end

    // Add the partial products
    always_ff @(posedge clk_i) begin
      twiddled_p2.re <= clip_prod(ROUND_W'(prod_rr_p1) - ROUND_W'(prod_ii_p1));
      twiddled_p2.im <= clip_prod(ROUND_W'(prod_ri_p1) + ROUND_W'(prod_ir_p1));
      x0_p2          <= x0_p1;
    end

    // Butterfly
    always_ff @(posedge clk_i) begin
      out_p3[0].re <= clip_sum(SUM_W'(x0_p2.re) + SUM_W'(twiddled_p2.re));
      out_p3[0].im <= clip_sum(SUM_W'(x0_p2.im) + SUM_W'(twiddled_p2.im));
      out_p3[1].re <= clip_sum(SUM_W'(x0_p2.re) - SUM_W'(twiddled_p2.re));
      out_p3[1].im <= clip_sum(SUM_W'(x0_p2.im) - SUM_W'(twiddled_p2.im));
    end

    // Carry the position
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pos_p1 <= '0;
        pos_p2 <= '0;
        pos_p3 <= '0;
      end else begin
        pos_p1 <= pair_pos;
        pos_p2 <= pos_p1;
        pos_p3 <= pos_p2;
      end
    end

    assign out_data_o = out_p3;
    assign out_pos_o  = pos_p3;

  end

endmodule
