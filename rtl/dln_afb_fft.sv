// Analysis bank 32-point FFT

module dln_afb_fft
  import dln_pkg::*;
  import dln_afb_pkg::*;
(
    input logic clk_i,

    input dln_afb_branch_t branch_fft_even_p6,
    input dln_afb_branch_t branch_fft_odd_p6,
    input dln_afb_ctrl_t   ctrl_fft_steer,

    output dln_cpx_t [N_LANE-1:0] fft_comb_data_p37
);

  // Stop elaboration if a new prototype table could overflow a stage word. After
  // stage s a value sums the taps n = first + (32 >> s) i of a full-scale input,
  // and the stage s words hold magnitudes below 2^(11 + s) sample LSBs.
  for (genvar stage = 1; stage <= 5; stage++) begin : g_bound
    if (dln_afb_coef_l1(N_SUB >> stage) * FULL_SCALE_MAG >= (64'd1 << (30 + stage))) begin : g_over
      $error("prototype L1 norm too large for FFT stage %0d", stage);
    end
  end

  localparam int unsigned S1_UPPER_SHIFT = BRANCH_FRAC - S2_IN_FRAC;
  localparam int unsigned S1_LOWER_SHIFT = BRANCH_FRAC - S1_MUL_FRAC;
  localparam int unsigned S1_TWID_SHIFT = S1_MUL_FRAC + TWID_FRAC - S2_IN_FRAC;
  localparam int unsigned S2_TWID_SHIFT = S2_IN_FRAC + TWID_FRAC - S3_IN_FRAC;
  localparam int unsigned S3_TWID_SHIFT = TWID_FRAC;
  localparam int unsigned OUT_SHIFT = S3_IN_FRAC;
  localparam int unsigned OUT_W = SAMPLE_W;
  localparam int unsigned OUT_ROUND_W = S5_OUT_W - OUT_SHIFT + 1;
  localparam logic signed [BRANCH_W-1:0] S1_UPPER_HALF = 1 <<< (S1_UPPER_SHIFT - 1);
  localparam logic signed [BRANCH_W-1:0] S1_LOWER_HALF = 1 <<< (S1_LOWER_SHIFT - 1);
  localparam logic signed [OUT_ROUND_W-1:0] OUT_MAX = 2 ** (OUT_W - 1) - 1;
  localparam logic signed [OUT_ROUND_W-1:0] OUT_MIN = -(2 ** (OUT_W - 1));
  localparam logic signed [S5_OUT_W:0] OUT_HALF = (S5_OUT_W + 1)'(2 ** (OUT_SHIFT - 1));

  // Stage 1
  dln_afb_branch_t sum1_p7;
  dln_afb_branch_t diff1_p7;
  logic signed [BRANCH_W-1:0] round1_upper_re_p7;
  logic signed [BRANCH_W-1:0] round1_upper_im_p7;
  logic signed [BRANCH_W-1:0] round1_lower_re_p7;
  logic signed [BRANCH_W-1:0] round1_lower_im_p7;
  dln_afb_s2in_t upper1_p8;
  dln_afb_s1mul_t lower1_p8;
  dln_afb_s2in_t upper1_p9;
  dln_afb_s2in_t upper1_p10;
  dln_afb_s2in_t upper1_p11;
  dln_afb_s2in_t lower1_p11;

  // Stage 2
  dln_afb_s2in_t upper2_p19;
  dln_afb_s2in_t lower2_p19;
  dln_afb_s2mul_t sum2_p20;
  dln_afb_s2mul_t diff2_p20;
  logic signed [S2_MUL_W:0] round2_upper_re_p20;
  logic signed [S2_MUL_W:0] round2_upper_im_p20;
  dln_afb_s3in_t upper2_p21;
  dln_afb_s3in_t upper2_p22;
  dln_afb_s3in_t upper2_p23;
  dln_afb_s3in_t lower2_p23;

  // Stage 3
  dln_afb_s3in_t upper3_p27;
  dln_afb_s3in_t lower3_p27;
  dln_afb_s3mul_t sum3_p28;
  dln_afb_s3mul_t diff3_p28;
  dln_afb_s3mul_t upper3_p29;
  dln_afb_s3mul_t upper3_p30;
  dln_afb_s3mul_t upper3_p31;
  dln_afb_s3mul_t lower3_p31;

  // Stages 4 and 5
  dln_afb_s3mul_t upper4_p33;
  dln_afb_s3mul_t lower4_p33;
  dln_afb_s4_t sum4_p34;
  dln_afb_s4_t diff4_p34;
  dln_afb_s4_t upper5_p35;
  dln_afb_s4_t lower5_p35;
  dln_afb_s5_t sum5_p36;
  dln_afb_s5_t diff5_p36;
  logic signed [OUT_ROUND_W-1:0] round_upper_re_p36;
  logic signed [OUT_ROUND_W-1:0] round_upper_im_p36;
  logic signed [OUT_ROUND_W-1:0] round_lower_re_p36;
  logic signed [OUT_ROUND_W-1:0] round_lower_im_p36;

  // Saturate a rounded stage 5 value to a sample
  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [OUT_ROUND_W-1:0] value);
    if (value > OUT_MAX) begin
      saturate = OUT_W'(OUT_MAX);
    end else if (value < OUT_MIN) begin
      saturate = OUT_W'(OUT_MIN);
    end else begin
      saturate = OUT_W'(value);
    end
  endfunction

  // Stage 1 butterfly on branches j and j + 16
  always_ff @(posedge clk_i) begin
    sum1_p7.re  <= branch_fft_even_p6.re + branch_fft_odd_p6.re;
    sum1_p7.im  <= branch_fft_even_p6.im + branch_fft_odd_p6.im;
    diff1_p7.re <= branch_fft_even_p6.re - branch_fft_odd_p6.re;
    diff1_p7.im <= branch_fft_even_p6.im - branch_fft_odd_p6.im;
  end

  // Round the upper path to the stage 2 format and the lower to the multiplier
  assign round1_upper_re_p7 = sum1_p7.re + S1_UPPER_HALF;
  assign round1_upper_im_p7 = sum1_p7.im + S1_UPPER_HALF;
  assign round1_lower_re_p7 = diff1_p7.re + S1_LOWER_HALF;
  assign round1_lower_im_p7 = diff1_p7.im + S1_LOWER_HALF;

  always_ff @(posedge clk_i) begin
    upper1_p8.re <= S2_IN_W'(round1_upper_re_p7 >>> S1_UPPER_SHIFT);
    upper1_p8.im <= S2_IN_W'(round1_upper_im_p7 >>> S1_UPPER_SHIFT);
    lower1_p8.re <= S1_MUL_W'(round1_lower_re_p7 >>> S1_LOWER_SHIFT);
    lower1_p8.im <= S1_MUL_W'(round1_lower_im_p7 >>> S1_LOWER_SHIFT);
  end

  dln_afb_twiddle #(
      .in_t (dln_afb_s1mul_t),
      .out_t(dln_afb_s2in_t),
      .SHIFT(S1_TWID_SHIFT)
  ) u_twiddle1 (
      .clk_i                (clk_i),
      .stage_twiddle_data_p0(lower1_p8),
      .ctrl_twiddle_value_p0(ctrl_fft_steer.twiddle1),
      .twiddle_stage_data_p3(lower1_p11)
  );

  // Match the upper path to the multiplier
  always_ff @(posedge clk_i) begin
    upper1_p9  <= upper1_p8;
    upper1_p10 <= upper1_p9;
    upper1_p11 <= upper1_p10;
  end

  dln_afb_comm #(
      .data_t(dln_afb_s2in_t),
      .DELAY (8)
  ) u_comm1 (
      .clk_i           (clk_i),
      .stage_comm_upper(upper1_p11),
      .stage_comm_lower(lower1_p11),
      .ctrl_comm_swap  (ctrl_fft_steer.swap1),
      .comm_stage_upper(upper2_p19),
      .comm_stage_lower(lower2_p19)
  );

  // Stage 2 butterfly
  always_ff @(posedge clk_i) begin
    sum2_p20.re  <= S2_MUL_W'(upper2_p19.re) + S2_MUL_W'(lower2_p19.re);
    sum2_p20.im  <= S2_MUL_W'(upper2_p19.im) + S2_MUL_W'(lower2_p19.im);
    diff2_p20.re <= S2_MUL_W'(upper2_p19.re) - S2_MUL_W'(lower2_p19.re);
    diff2_p20.im <= S2_MUL_W'(upper2_p19.im) - S2_MUL_W'(lower2_p19.im);
  end

  dln_afb_twiddle #(
      .in_t (dln_afb_s2mul_t),
      .out_t(dln_afb_s3in_t),
      .SHIFT(S2_TWID_SHIFT)
  ) u_twiddle2 (
      .clk_i                (clk_i),
      .stage_twiddle_data_p0(diff2_p20),
      .ctrl_twiddle_value_p0(ctrl_fft_steer.twiddle2),
      .twiddle_stage_data_p3(lower2_p23)
  );

  // Round the upper path by one bit and match the multiplier
  assign round2_upper_re_p20 = (S2_MUL_W + 1)'(sum2_p20.re) + (S2_MUL_W + 1)'(1);
  assign round2_upper_im_p20 = (S2_MUL_W + 1)'(sum2_p20.im) + (S2_MUL_W + 1)'(1);

  always_ff @(posedge clk_i) begin
    upper2_p21.re <= S3_IN_W'(round2_upper_re_p20 >>> 1);
    upper2_p21.im <= S3_IN_W'(round2_upper_im_p20 >>> 1);
    upper2_p22 <= upper2_p21;
    upper2_p23 <= upper2_p22;
  end

  dln_afb_comm #(
      .data_t(dln_afb_s3in_t),
      .DELAY (4)
  ) u_comm2 (
      .clk_i           (clk_i),
      .stage_comm_upper(upper2_p23),
      .stage_comm_lower(lower2_p23),
      .ctrl_comm_swap  (ctrl_fft_steer.swap2),
      .comm_stage_upper(upper3_p27),
      .comm_stage_lower(lower3_p27)
  );

  // Stage 3 butterfly
  always_ff @(posedge clk_i) begin
    sum3_p28.re  <= S3_MUL_W'(upper3_p27.re) + S3_MUL_W'(lower3_p27.re);
    sum3_p28.im  <= S3_MUL_W'(upper3_p27.im) + S3_MUL_W'(lower3_p27.im);
    diff3_p28.re <= S3_MUL_W'(upper3_p27.re) - S3_MUL_W'(lower3_p27.re);
    diff3_p28.im <= S3_MUL_W'(upper3_p27.im) - S3_MUL_W'(lower3_p27.im);
  end

  dln_afb_twiddle #(
      .in_t (dln_afb_s3mul_t),
      .out_t(dln_afb_s3mul_t),
      .SHIFT(S3_TWID_SHIFT)
  ) u_twiddle3 (
      .clk_i                (clk_i),
      .stage_twiddle_data_p0(diff3_p28),
      .ctrl_twiddle_value_p0(ctrl_fft_steer.twiddle3),
      .twiddle_stage_data_p3(lower3_p31)
  );

  always_ff @(posedge clk_i) begin
    upper3_p29 <= sum3_p28;
    upper3_p30 <= upper3_p29;
    upper3_p31 <= upper3_p30;
  end

  dln_afb_comm #(
      .data_t(dln_afb_s3mul_t),
      .DELAY (2)
  ) u_comm3 (
      .clk_i           (clk_i),
      .stage_comm_upper(upper3_p31),
      .stage_comm_lower(lower3_p31),
      .ctrl_comm_swap  (ctrl_fft_steer.swap3),
      .comm_stage_upper(upper4_p33),
      .comm_stage_lower(lower4_p33)
  );

  // Stage 4 butterfly, the lower output times -j on odd positions
  always_ff @(posedge clk_i) begin
    sum4_p34.re <= S4_OUT_W'(upper4_p33.re) + S4_OUT_W'(lower4_p33.re);
    sum4_p34.im <= S4_OUT_W'(upper4_p33.im) + S4_OUT_W'(lower4_p33.im);
    if (ctrl_fft_steer.rotate4) begin
      diff4_p34.re <= S4_OUT_W'(upper4_p33.im) - S4_OUT_W'(lower4_p33.im);
      diff4_p34.im <= S4_OUT_W'(lower4_p33.re) - S4_OUT_W'(upper4_p33.re);
    end else begin
      diff4_p34.re <= S4_OUT_W'(upper4_p33.re) - S4_OUT_W'(lower4_p33.re);
      diff4_p34.im <= S4_OUT_W'(upper4_p33.im) - S4_OUT_W'(lower4_p33.im);
    end
  end

  dln_afb_comm #(
      .data_t(dln_afb_s4_t),
      .DELAY (1)
  ) u_comm4 (
      .clk_i           (clk_i),
      .stage_comm_upper(sum4_p34),
      .stage_comm_lower(diff4_p34),
      .ctrl_comm_swap  (ctrl_fft_steer.swap4),
      .comm_stage_upper(upper5_p35),
      .comm_stage_lower(lower5_p35)
  );

  // Stage 5 butterfly gives subbands k and k + 16
  always_ff @(posedge clk_i) begin
    sum5_p36.re  <= S5_OUT_W'(upper5_p35.re) + S5_OUT_W'(lower5_p35.re);
    sum5_p36.im  <= S5_OUT_W'(upper5_p35.im) + S5_OUT_W'(lower5_p35.im);
    diff5_p36.re <= S5_OUT_W'(upper5_p35.re) - S5_OUT_W'(lower5_p35.re);
    diff5_p36.im <= S5_OUT_W'(upper5_p35.im) - S5_OUT_W'(lower5_p35.im);
  end

  // Round to nearest and saturate
  assign round_upper_re_p36 = OUT_ROUND_W'((sum5_p36.re + OUT_HALF) >>> OUT_SHIFT);
  assign round_upper_im_p36 = OUT_ROUND_W'((sum5_p36.im + OUT_HALF) >>> OUT_SHIFT);
  assign round_lower_re_p36 = OUT_ROUND_W'((diff5_p36.re + OUT_HALF) >>> OUT_SHIFT);
  assign round_lower_im_p36 = OUT_ROUND_W'((diff5_p36.im + OUT_HALF) >>> OUT_SHIFT);

  always_ff @(posedge clk_i) begin
    fft_comb_data_p37[0].re <= saturate(round_upper_re_p36);
    fft_comb_data_p37[0].im <= saturate(round_upper_im_p36);
    fft_comb_data_p37[1].re <= saturate(round_lower_re_p36);
    fft_comb_data_p37[1].im <= saturate(round_lower_im_p36);
  end

endmodule
