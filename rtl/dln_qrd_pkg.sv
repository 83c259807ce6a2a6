// QRD-RLS solver definitions

package dln_qrd_pkg;

  import dln_pkg::*;

  // Round geometry
  localparam int unsigned QRD_N_PASS = 8;
  localparam int unsigned QRD_PASS_W = 3;
  localparam int unsigned QRD_N_SLOT = 128;
  localparam int unsigned QRD_PROB_W = 7;
  localparam int unsigned QRD_PERIOD_W = 6;
  localparam int unsigned QRD_PAIR_W = 4;

  // Word formats
  localparam int unsigned QRD_R_W = 27;
  localparam int unsigned QRD_R_FRAC = 8;
  localparam int unsigned QRD_DIAG_W = QRD_R_W - 1;
  localparam int unsigned QRD_C_W = 32;
  localparam int unsigned QRD_C_GUARD = 2;
  localparam int unsigned QRD_ITER = 27;
  localparam int unsigned QRD_LAMBDA_W = 4;
  localparam int unsigned QRD_LAMBDA_MIN = 6;
  localparam int unsigned QRD_LAMBDA_MAX = 12;

  // Applied updates a problem needs before its solution is posted
  localparam int unsigned QRD_MIN_UPDATES = 32;
  localparam int unsigned QRD_COUNT_W = $clog2(QRD_MIN_UPDATES + 1);

  // Back-substitution formats
  localparam int unsigned QRD_SOL_W = 18;
  localparam int unsigned QRD_SOL_FRAC = 14;
  localparam int unsigned QRD_RECIP_W = 16;
  localparam int unsigned QRD_EXP_W = 5;
  localparam int unsigned QRD_SPLIT_W = 16;

  // Pipeline latencies
  localparam int unsigned QRD_CMUL_LAT = 4;
  localparam int unsigned QRD_FORGET_LAT = 3;
  localparam int unsigned QRD_A_LAT = QRD_ITER + 1;
  localparam int unsigned QRD_B_LAT = QRD_ITER;
  localparam int unsigned QRD_ROW_OFS = QRD_A_LAT - QRD_FORGET_LAT - QRD_CMUL_LAT;
  localparam int unsigned QRD_CELL_LAT = QRD_A_LAT + QRD_B_LAT + QRD_CMUL_LAT + 1;
  localparam int unsigned QRD_RECIP_LAT = 12;

  // Complex word of R, z and the rotated vector
  typedef struct packed {
    logic signed [QRD_R_W-1:0] im;
    logic signed [QRD_R_W-1:0] re;
  } dln_qrd_cpx_t;

  // One pass issue from the snapshot unit; main and aux are read at pass 0 only
  typedef struct packed {
    dln_cpx_t [MAX_AUX-1:0] aux;
    dln_cpx_t               main;
    logic                   skip;
    logic [QRD_PASS_W-1:0]  pass;
    logic [QRD_PROB_W-1:0]  problem;
    logic                   valid;
  } dln_qrd_issue_t;

  // Per-beam status for the register file; the events are one-cycle pulses
  typedef struct packed {
    logic waiting;
    logic fault;
    logic fault_event;
    logic held_event;
    logic post_event;
  } dln_qrd_stat_t;

  // Round a CORDIC word to the R format, ties to even, saturating; the top bit flags saturation.
  // Rounding ties up would add a bias that a long forgetting time (s = 12) integrates.
  function automatic logic [QRD_R_W:0] qrd_narrow(input logic signed [QRD_C_W-1:0] value);
    localparam int unsigned SCALED_W = QRD_C_W - QRD_C_GUARD;
    logic signed [SCALED_W-1:0] scaled;
    logic [SCALED_W-QRD_R_W:0] top;
    logic carry;
    carry  = value[QRD_C_GUARD-1] & ((|value[QRD_C_GUARD-2:0]) | value[QRD_C_GUARD]);
    scaled = SCALED_W'(value >>> QRD_C_GUARD) + SCALED_W'(carry);
    top    = scaled[SCALED_W-1:QRD_R_W-1];
    if (top == '0 || top == '1) begin
      return {1'b0, scaled[QRD_R_W-1:0]};
    end else if (scaled[SCALED_W-1]) begin
      return {2'b11, {(QRD_R_W - 1) {1'b0}}};
    end else begin
      return {2'b10, {(QRD_R_W - 1) {1'b1}}};
    end
  endfunction

endpackage
