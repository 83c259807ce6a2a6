// Synthesis bank constants and types

package dln_sfb_pkg;

  import dln_pkg::*;
  import dln_proto_pkg::*;

  // Analysis gain G_A = 2^GA_LOG2, as set by the analysis bank
  localparam int unsigned GA_LOG2 = 0;

  // Inverse FFT words
  localparam int unsigned FFT_W = 18;
  localparam int unsigned TWID_W = 16;
  localparam int unsigned TWID_FRAC = 14;
  localparam int unsigned N_FFT_STAGE = 5;

  // Overlap-add words
  localparam int unsigned TAP_GRP = PROTO_LEN / HOP;
  localparam int unsigned VAL_W = 16;
  localparam int unsigned VAL_SHIFT = 1 + GA_LOG2;
  localparam int unsigned GUARD_W = 6;

  // Products are scaled by G_S * 2^VAL_SHIFT = 2^5, independent of G_A
  localparam int unsigned PROD_SHIFT = PROTO_FRAC - 5 - GUARD_W;

  // Size the accumulator for the largest tap group sum at full-scale values
  function automatic int unsigned dln_sfb_acc_width();
    longint bound;
    longint sum;
    bound = 0;
    for (int unsigned r = 0; r < HOP; r++) begin
      sum = 0;
      for (int unsigned p = 0; p < TAP_GRP; p++) begin
        if (PROTO_COEF[HOP*p+r] < 0) begin
          sum = sum - longint'(PROTO_COEF[HOP*p+r]);
        end else begin
          sum = sum + longint'(PROTO_COEF[HOP*p+r]);
        end
      end
      if (sum > bound) begin
        bound = sum;
      end
    end
    bound = ((bound <<< (VAL_W - 1)) >>> PROD_SHIFT) + longint'(TAP_GRP);
    return unsigned'($clog2(bound + 1) + 1);
  endfunction

  localparam int unsigned ACC_W = dln_sfb_acc_width();

  // Pipeline latencies in cycles
  localparam int unsigned FFT_LAT = 26;
  localparam int unsigned OLA_LAT = 4;

  // Skid buffer and sideband history
  localparam int unsigned SKID_DEPTH = 64;
  localparam int unsigned SKID_BLOCKS = SKID_DEPTH / HOP;
  localparam int unsigned SKID_ADDR_W = $clog2(SKID_DEPTH);
  localparam int unsigned SKID_BLK_W = $clog2(SKID_BLOCKS);
  localparam int unsigned HIST_LEN = TAP_GRP + 1;
  localparam int unsigned NEWEST = 0;
  localparam int unsigned BLOCK_FRAME = TAP_GRP - 1;
  localparam int unsigned PRIOR_FRAME = TAP_GRP;
  localparam int unsigned TAG_HI_W = TIME_W - SLOT_W;

  // Inverse FFT sample
  typedef struct packed {
    logic signed [FFT_W-1:0] im;
    logic signed [FFT_W-1:0] re;
  } dln_sfb_fft_t;

  // Overlap-add partial sum
  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } dln_sfb_acc_t;

  // Position in the frame and parity of the frame index (tag bit 4)
  typedef struct packed {
    logic              odd;
    logic [SLOT_W-1:0] slot;
  } dln_sfb_pos_t;

  // One frame of the delivery history
  typedef struct packed {
    logic             complete;
    logic             valid;
    logic [GEN_W-1:0] gen;
  } dln_sfb_hist_t;

  // Delivery decision of one block, each flag qualified by the decision strobe
  typedef struct packed {
    logic ended;
    logic deliver;
  } dln_sfb_decision_t;

  // Fields of an admitted block
  typedef struct packed {
    logic [TAG_HI_W-1:0] tag_hi;
    logic [EPOCH_W-1:0]  epoch;
    logic                trans;
    logic                disc;
  } dln_sfb_blk_t;

  // Twiddles W^e = exp(j 2 pi e / 32) for e = 0 to 15, Q2.14
  localparam logic signed [TWID_W-1:0] TWID_COS[16] = '{
      16'sd16384,
      16'sd16069,
      16'sd15137,
      16'sd13623,
      16'sd11585,
      16'sd9102,
      16'sd6270,
      16'sd3196,
      16'sd0,
      -16'sd3196,
      -16'sd6270,
      -16'sd9102,
      -16'sd11585,
      -16'sd13623,
      -16'sd15137,
      -16'sd16069
  };
  localparam logic signed [TWID_W-1:0] TWID_SIN[16] = '{
      16'sd0,
      16'sd3196,
      16'sd6270,
      16'sd9102,
      16'sd11585,
      16'sd13623,
      16'sd15137,
      16'sd16069,
      16'sd16384,
      16'sd16069,
      16'sd15137,
      16'sd13623,
      16'sd11585,
      16'sd9102,
      16'sd6270,
      16'sd3196
  };

endpackage
