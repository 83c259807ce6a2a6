// Analysis filter bank definitions

package dln_afb_pkg;

  import dln_pkg::*;
  import dln_proto_pkg::*;

  // History geometry
  localparam int unsigned N_FRAME = PROTO_LEN / HOP;
  localparam int unsigned FRAME_W = $clog2(N_FRAME);

  // Pipeline taps, counted in cycles after the sample enters the unit
  localparam int unsigned AFB_TW1_P = 8;
  localparam int unsigned AFB_SWAP1_P = 11;
  localparam int unsigned AFB_TW2_P = 20;
  localparam int unsigned AFB_SWAP2_P = 23;
  localparam int unsigned AFB_TW3_P = 28;
  localparam int unsigned AFB_SWAP3_P = 31;
  localparam int unsigned AFB_ROT4_P = 33;
  localparam int unsigned AFB_SWAP4_P = 34;
  localparam int unsigned AFB_LATENCY = 37;

  // Word widths and fraction bits (sample LSB = 1)
  localparam int unsigned BRANCH_W = 32;
  localparam int unsigned BRANCH_FRAC = PROTO_FRAC;
  localparam int unsigned S1_MUL_W = 18;
  localparam int unsigned S1_MUL_FRAC = 5;
  localparam int unsigned S2_IN_W = 17;
  localparam int unsigned S2_IN_FRAC = 4;
  localparam int unsigned S2_MUL_W = 18;
  localparam int unsigned S3_IN_W = 17;
  localparam int unsigned S3_IN_FRAC = 3;
  localparam int unsigned S3_MUL_W = 18;
  localparam int unsigned S4_OUT_W = 19;
  localparam int unsigned S5_OUT_W = 20;
  localparam int unsigned TWID_W = 16;
  localparam int unsigned TWID_FRAC = 14;

  // Largest complex sample magnitude, ceil(32768 * sqrt(2))
  localparam longint FULL_SCALE_MAG = 46341;

  typedef struct packed {
    logic signed [BRANCH_W-1:0] im;
    logic signed [BRANCH_W-1:0] re;
  } dln_afb_branch_t;

  typedef struct packed {
    logic signed [S1_MUL_W-1:0] im;
    logic signed [S1_MUL_W-1:0] re;
  } dln_afb_s1mul_t;

  typedef struct packed {
    logic signed [S2_IN_W-1:0] im;
    logic signed [S2_IN_W-1:0] re;
  } dln_afb_s2in_t;

  typedef struct packed {
    logic signed [S2_MUL_W-1:0] im;
    logic signed [S2_MUL_W-1:0] re;
  } dln_afb_s2mul_t;

  typedef struct packed {
    logic signed [S3_IN_W-1:0] im;
    logic signed [S3_IN_W-1:0] re;
  } dln_afb_s3in_t;

  typedef struct packed {
    logic signed [S3_MUL_W-1:0] im;
    logic signed [S3_MUL_W-1:0] re;
  } dln_afb_s3mul_t;

  typedef struct packed {
    logic signed [S4_OUT_W-1:0] im;
    logic signed [S4_OUT_W-1:0] re;
  } dln_afb_s4_t;

  typedef struct packed {
    logic signed [S5_OUT_W-1:0] im;
    logic signed [S5_OUT_W-1:0] re;
  } dln_afb_s5_t;

  typedef logic signed [PROTO_W-1:0] dln_afb_coef_t;

  // Twiddle, Q2.14
  typedef struct packed {
    logic signed [TWID_W-1:0] im;
    logic signed [TWID_W-1:0] re;
  } dln_afb_twid_t;

  // FFT controls, each aligned with the data it steers
  typedef struct packed {
    dln_afb_twid_t twiddle1;
    dln_afb_twid_t twiddle2;
    dln_afb_twid_t twiddle3;
    logic          swap1;
    logic          swap2;
    logic          swap3;
    logic          rotate4;
    logic          swap4;
  } dln_afb_ctrl_t;

  // Twiddles exp(-j 2 pi m / 32) for m = 0 to 15
  localparam dln_afb_twid_t [HOP-1:0] TWIDDLE = '{
      0: '{im: 16'sd0, re: 16'sd16384},
      1: '{im: -16'sd3196, re: 16'sd16069},
      2: '{im: -16'sd6270, re: 16'sd15137},
      3: '{im: -16'sd9102, re: 16'sd13623},
      4: '{im: -16'sd11585, re: 16'sd11585},
      5: '{im: -16'sd13623, re: 16'sd9102},
      6: '{im: -16'sd15137, re: 16'sd6270},
      7: '{im: -16'sd16069, re: 16'sd3196},
      8: '{im: -16'sd16384, re: 16'sd0},
      9: '{im: -16'sd16069, re: -16'sd3196},
      10: '{im: -16'sd15137, re: -16'sd6270},
      11: '{im: -16'sd13623, re: -16'sd9102},
      12: '{im: -16'sd11585, re: -16'sd11585},
      13: '{im: -16'sd9102, re: -16'sd13623},
      14: '{im: -16'sd6270, re: -16'sd15137},
      15: '{im: -16'sd3196, re: -16'sd16069}
  };

  // Prototype table as one vector, so a lookup is a part select rather than a
  // memory read port
  function automatic logic [PROTO_LEN*PROTO_W-1:0] dln_afb_coef_flat();
    for (int unsigned n = 0; n < PROTO_LEN; n++) begin
      dln_afb_coef_flat[n*PROTO_W+:PROTO_W] = unsigned'(PROTO_COEF[n]);
    end
  endfunction

  localparam logic [PROTO_LEN*PROTO_W-1:0] COEF_FLAT = dln_afb_coef_flat();

  // Largest sum of |PROTO_COEF[n]| over the taps n = first + stride * i
  function automatic longint dln_afb_coef_l1(input int unsigned stride);
    longint worst = 0;
    for (int unsigned first = 0; first < stride; first++) begin
      longint total = 0;
      for (int unsigned n = first; n < PROTO_LEN; n += stride) begin
        longint coef_value = longint'(PROTO_COEF[n]);
        total += coef_value < 0 ? -coef_value : coef_value;
      end
      if (total > worst) begin
        worst = total;
      end
    end
    return worst;
  endfunction

endpackage
