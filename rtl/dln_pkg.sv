// Delano-DBF shared definitions

package dln_pkg;

  // Frame and filter bank geometry
  localparam int unsigned N_SUB = 32;
  localparam int unsigned HOP = 16;
  localparam int unsigned N_SLOT = 16;
  localparam int unsigned N_LANE = 2;
  localparam int unsigned PROTO_LEN = 256;
  localparam int unsigned SUB_W = 5;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned LANE_W = 1;

  // Largest build
  localparam int unsigned MAX_ELEM = 32;
  localparam int unsigned MAX_USER = 4;
  localparam int unsigned MAX_AUX = 8;

  // Word widths
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned WEIGHT_FRAC = 14;
  localparam int unsigned CANC_W = 16;
  localparam int unsigned CANC_FRAC = 12;
  localparam int unsigned CAL_FRAC = 14;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned EPOCH_W = 8;
  localparam int unsigned GEN_W = 4;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_POS_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_NEG_MAX = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Commit rules
  localparam int unsigned COMMIT_MIN_LEAD = 64;

  // Lane control words
  localparam int unsigned LINK_DROP_W = 16;
  localparam int unsigned MARK_PERIOD_W = 16;

  // Port widths
  localparam int unsigned ELEM_DATA_W = 2 * SAMPLE_W;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 17;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned BEAM_DATA_W = 2 * SAMPLE_W;

  // Complex sample, real part in the low half as on the stream ports
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } dln_cpx_t;

  // Complex weight (Q2.14 for beam and calibration weights, Q4.12 for canceller weights)
  typedef struct packed {
    logic signed [WEIGHT_W-1:0] im;
    logic signed [WEIGHT_W-1:0] re;
  } dln_wgt_t;

  // Frame sideband, travels with the data through every unit
  typedef struct packed {
    logic              valid;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] tag;
    logic [SLOT_W-1:0] slot;
  } dln_side_t;

  // Time base as seen by the commit controller
  typedef struct packed {
    logic              running;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] now;
  } dln_timebase_t;

  // One target's view of its pending commit
  typedef struct packed {
    logic               valid;
    logic [GEN_W-1:0]   gen;
    logic [TIME_W-1:0]  time_at;
    logic [EPOCH_W-1:0] epoch;
  } dln_pend_t;

  // Calibration or mask switch at the ingress, a one-cycle pulse with its commit time
  typedef struct packed {
    logic              valid;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] time_at;
  } dln_change_t;

  // Output stream sideband (tuser of the beam ports)
  typedef struct packed {
    logic               disc;
    logic               trans;
    logic [EPOCH_W-1:0] epoch;
    logic [TIME_W-1:0]  time_at;
  } dln_beam_user_t;

  localparam int unsigned BEAM_USER_W = $bits(dln_beam_user_t);

  // Commit and cancel status codes
  typedef enum logic [3:0] {
    CODE_OK          = 4'd0,
    CODE_UNALIGNED   = 4'd1,
    CODE_LATE        = 4'd2,
    CODE_PENDING     = 4'd3,
    CODE_AXI_OPEN    = 4'd4,
    CODE_NO_TARGET   = 4'd5,
    CODE_NO_TIME     = 4'd6,
    CODE_SYNC_CANCEL = 4'd7,
    CODE_CANCEL_OK   = 4'd8,
    CODE_CANCEL_LATE = 4'd9,
    CODE_CANCEL_NONE = 4'd10
  } dln_code_e;

  // AXI responses
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Reverse the four slot bits
  function automatic logic [SLOT_W-1:0] dln_bitrev4(input logic [SLOT_W-1:0] value);
    for (int unsigned i = 0; i < SLOT_W; i++) begin
      dln_bitrev4[i] = value[SLOT_W-1-i];
    end
  endfunction

  // Wide signed word for rounding and saturating sums to the sample format
  localparam int unsigned WIDE_W = 48;
  typedef logic signed [WIDE_W-1:0] dln_wide_t;

  // Add half an LSB of the bits kept after dropping frac fraction bits
  function automatic dln_wide_t dln_round_half(input dln_wide_t value, input int unsigned frac);
    dln_round_half = value + (dln_wide_t'(1) <<< (frac - 1));
  endfunction

  // Round to nearest, halves up, and drop frac fraction bits
  function automatic dln_wide_t dln_round_shift(input dln_wide_t value, input int unsigned frac);
    dln_round_shift = dln_round_half(value, frac) >>> frac;
  endfunction

  // Flag a value outside the sample range
  function automatic logic dln_clips(input dln_wide_t value);
    dln_clips = (value > dln_wide_t'(SAMPLE_POS_MAX)) || (value < dln_wide_t'(SAMPLE_NEG_MAX));
  endfunction

  // Clip a value to the sample range
  function automatic logic signed [SAMPLE_W-1:0] dln_saturate(input dln_wide_t value);
    if (value > dln_wide_t'(SAMPLE_POS_MAX)) begin
      dln_saturate = SAMPLE_POS_MAX;
    end else if (value < dln_wide_t'(SAMPLE_NEG_MAX)) begin
      dln_saturate = SAMPLE_NEG_MAX;
    end else begin
      dln_saturate = SAMPLE_W'(value);
    end
  endfunction

  // Subband carried on (slot, lane): lane 0 holds 0 to 15, lane 1 holds 16 to 31
  function automatic logic [SUB_W-1:0] dln_subband(input logic [SLOT_W-1:0] slot,
                                                   input logic [LANE_W-1:0] lane);
    dln_subband = {lane, dln_bitrev4(slot)};
  endfunction

  // Slot that carries a subband
  function automatic logic [SLOT_W-1:0] dln_slot_of(input logic [SUB_W-1:0] subband);
    dln_slot_of = dln_bitrev4(subband[SLOT_W-1:0]);
  endfunction

  // Lane that carries a subband
  function automatic logic [LANE_W-1:0] dln_lane_of(input logic [SUB_W-1:0] subband);
    dln_lane_of = subband[SUB_W-1];
  endfunction

endpackage
