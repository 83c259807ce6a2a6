// Register map and loader constants

package dln_wbank_pkg;

  // Block code DLN and release 1.0
  localparam logic [23:0] ID_CODE = 24'h44_4C4E;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [31:0] ID_VALUE = {ID_CODE, ID_MAJOR, ID_MINOR};

  // Fixed register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_LANE_EN = 12'h00C;
  localparam logic [11:0] REG_SYNC_TIME_LO = 12'h010;
  localparam logic [11:0] REG_SYNC_TIME_HI = 12'h014;
  localparam logic [11:0] REG_LINK_DROP_CYCLES = 12'h018;
  localparam logic [11:0] REG_LANE_MARK_PERIOD = 12'h058;
  localparam logic [11:0] REG_TIME_LO = 12'h01C;
  localparam logic [11:0] REG_TIME_HI = 12'h020;
  localparam logic [11:0] REG_COMMIT_TIME_LO = 12'h024;
  localparam logic [11:0] REG_COMMIT_TIME_HI = 12'h028;
  localparam logic [11:0] REG_COMMIT = 12'h02C;
  localparam logic [11:0] REG_CANCEL = 12'h030;
  localparam logic [11:0] REG_COMMIT_STATUS = 12'h034;
  localparam logic [11:0] REG_PENDING = 12'h038;
  localparam logic [11:0] REG_AXI_OPEN = 12'h03C;
  localparam logic [11:0] REG_EPOCH_USER = 12'h040;
  localparam logic [11:0] REG_EPOCH_OTHER = 12'h044;
  localparam logic [11:0] REG_MASK_SHADOW = 12'h048;
  localparam logic [11:0] REG_MASK_ACTIVE = 12'h04C;
  localparam logic [11:0] REG_AUX_CHANGED = 12'h05C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h050;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h054;
  localparam logic [11:0] REG_DELTA = 12'h0A0;
  localparam logic [11:0] REG_R_FLOOR = 12'h0A4;
  localparam logic [11:0] REG_POWER_FRAMES = 12'h0A8;
  localparam logic [11:0] REG_POWER_TAG = 12'h0AC;

  // Register arrays: base offsets and strides
  localparam logic [11:0] REG_ADAPT_CTRL = 12'h080;
  localparam logic [11:0] REG_SOLVER_STATUS = 12'h0B0;
  localparam logic [11:0] REG_COMB_SAT = 12'h100;
  localparam logic [11:0] REG_CANC_SAT = 12'h140;
  localparam logic [11:0] REG_OUT_DROP = 12'h150;
  localparam logic [11:0] REG_SKIPS = 12'h160;
  localparam logic [11:0] REG_FAULTS = 12'h170;
  localparam logic [11:0] REG_HELD = 12'h180;
  localparam logic [11:0] REG_POSTS = 12'h190;
  localparam logic [11:0] REG_POWER = 12'h1A0;
  localparam logic [11:0] REG_LANE_STATS = 12'h200;
  localparam logic [11:0] REG_MISSED_MARKS = 12'h400;

  // Per-lane counters inside one lane's block of four words
  localparam int unsigned N_LANE_STAT = 4;
  localparam int unsigned STAT_GAPS = 0;
  localparam int unsigned STAT_UNDERRUNS = 1;
  localparam int unsigned STAT_OVERRUNS = 2;
  localparam int unsigned STAT_LINK_DROPS = 3;

  // Register array index widths
  localparam int unsigned REG_WORD_LSB = 2;
  localparam int unsigned ADAPT_INDEX_W = 5;
  localparam int unsigned COMB_SAT_INDEX_W = 4;
  localparam int unsigned USER_INDEX_W = 2;
  localparam int unsigned LANE_INDEX_W = 5;
  localparam int unsigned LANE_STAT_INDEX_W = $clog2(N_LANE_STAT);
  localparam int unsigned MISSED_INDEX_W = 5;
  localparam int unsigned POWER_INDEX_W = 2;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_ALIGNING = 1;
  localparam int unsigned STATUS_RUNNING = 2;
  localparam int unsigned STATUS_GEN_LSB = 4;

  // COMMIT, CANCEL, PENDING and AXI_OPEN target bits
  localparam int unsigned TGT_BIT_AUX = 8;
  localparam int unsigned TGT_BIT_CAL = 9;
  localparam int unsigned TGT_BIT_MASK = 10;
  localparam int unsigned COMMIT_EPOCH_LSB = 16;

  // BUILD fields
  localparam int unsigned BUILD_FIELD_W = 8;
  typedef struct packed {
    logic [BUILD_FIELD_W-1:0] n_sub;
    logic [BUILD_FIELD_W-1:0] n_aux;
    logic [BUILD_FIELD_W-1:0] n_user;
    logic [BUILD_FIELD_W-1:0] n_elem;
  } dln_build_reg_t;

  // COMMIT_STATUS fields
  localparam int unsigned CSTAT_COMMIT_LSB = 0;
  localparam int unsigned CSTAT_CANCEL_LSB = 4;
  localparam int unsigned CSTAT_SYNC_LSB = 8;
  localparam int unsigned CSTAT_CODE_W = $bits(dln_pkg::dln_code_e);

  // EPOCH_OTHER fields
  localparam int unsigned EPOCH_AUX_LSB = 0;
  localparam int unsigned EPOCH_CAL_LSB = 8;
  localparam int unsigned EPOCH_MASK_LSB = 16;

  // ADAPT_CTRL fields
  localparam int unsigned ADAPT_ENABLE = 0;
  localparam int unsigned ADAPT_RESET = 1;
  localparam int unsigned ADAPT_LAMBDA_LSB = 4;
  localparam int unsigned ADAPT_INPUT_LSB = 8;
  localparam int unsigned ADAPT_AUX_SEL_LSB = 16;
  localparam int unsigned ADAPT_SHIFT_W = 4;

  // SOLVER_STATUS fields
  localparam int unsigned SOLVER_FAULT = 0;
  localparam int unsigned SOLVER_WAITING = 1;

  // IRQ_STATUS and IRQ_ENABLE bits
  localparam int unsigned IRQ_COMMIT_ERR = 0;
  localparam int unsigned IRQ_CANCEL_ERR = 1;
  localparam int unsigned IRQ_SYNC_CANCEL = 2;
  localparam int unsigned IRQ_ALIGN_FAIL = 3;
  localparam int unsigned IRQ_LINK_DROP = 4;
  localparam int unsigned IRQ_LANE_ERR = 5;
  localparam int unsigned IRQ_COMB_SAT = 6;
  localparam int unsigned IRQ_CANC_SAT = 7;
  localparam int unsigned IRQ_OUT_DROP = 8;
  localparam int unsigned IRQ_AXI_ERR = 9;
  localparam int unsigned IRQ_SOLVER_FAULT = 10;
  localparam int unsigned N_IRQ = 11;

  localparam logic [dln_pkg::LINK_DROP_W-1:0] LINK_DROP_RESET = dln_pkg::LINK_DROP_W'(64);
  localparam logic [31:0] DELTA_RESET = 32'h400;
  localparam logic [31:0] R_FLOOR_RESET = 32'h800;

  // Cycles of the post-reset table clear, from the first edge out of reset to INIT_DONE
  localparam int unsigned INIT_SWEEP_CYCLES = 2 * dln_pkg::N_SLOT;

  // POWER_FRAMES, and the word offset of POWER_CANC in a beam's pair
  localparam int unsigned POWER_FRAMES_W = 4;
  localparam logic [POWER_FRAMES_W-1:0] POWER_FRAMES_RESET = 4'd10;
  localparam int unsigned POWER_CANC_BIT = 2;

  // Loader address map
  localparam int unsigned REGION_W = 12;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned BURST_MAX = 256;
  localparam int unsigned GROUP_ELEMS = 4;
  localparam int unsigned GROUP_W = $clog2(dln_pkg::MAX_ELEM / GROUP_ELEMS);
  localparam logic [16:0] AUX_BASE = 17'h0_8000;
  localparam logic [16:0] CAL_BASE = 17'h1_0000;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd4;

endpackage
