// Back-substitution engine

module dln_qrd_bsub
  import dln_pkg::*;
  import dln_qrd_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX = 8,
    localparam int unsigned N_OFF = N_AUX - 1,
    localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1,
    localparam int unsigned ROW_IDX_W = $clog2(N_AUX)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         cap_valid_i,
    input logic                         cap_bank_i,
    input logic                         cap_slot_i,
    input logic         [ROW_IDX_W-1:0] cap_row_i,
    input logic signed  [  QRD_R_W-1:0] cap_diag_i,
    input dln_qrd_cpx_t [    N_OFF-1:0] cap_off_i,
    input dln_qrd_cpx_t                 cap_z_i,

    input logic                  start_i,
    input logic [    USER_W-1:0] start_beam_i,
    input logic [QRD_PAIR_W-1:0] start_pair_i,

    input logic [    N_USER-1:0][N_AUX-1:0] aux_sel_i,
    input logic [QRD_DIAG_W-1:0]            r_floor_i,

    output logic                  done_o,
    output logic     [USER_W-1:0] done_beam_o,
    output logic     [ SUB_W-1:0] done_subband_o,
    output logic                  done_held_o,
    output dln_wgt_t [ N_AUX-1:0] done_weight_o
);

  localparam int unsigned BUF_DEPTH = 4 * N_AUX;
  localparam int unsigned MUL_LAT = 4;
  localparam int unsigned FIN_LAT = 6;
  localparam int unsigned STEP_MAC = 2;
  localparam int unsigned STEP_ACC = STEP_MAC + MUL_LAT + N_OFF;
  localparam int unsigned STEP_RECIP = STEP_MAC + QRD_RECIP_LAT;
  localparam int unsigned STEP_FIN = (STEP_ACC > STEP_RECIP + 1) ? STEP_ACC : STEP_RECIP + 1;
  localparam int unsigned STEP_W = STEP_FIN + FIN_LAT;
  localparam int unsigned ROW_STEPS = STEP_W + 1;
  localparam int unsigned STEP_CNT_W = $clog2(ROW_STEPS);
  localparam int unsigned PROD_W = QRD_R_W + QRD_SOL_W;
  localparam int unsigned TERM_W = PROD_W - (QRD_SOL_FRAC - QRD_C_GUARD);
  localparam int unsigned ACC_W = TERM_W + 1 + $clog2(N_AUX);
  localparam int unsigned CLAMP_W = 2 * QRD_SPLIT_W;
  localparam int unsigned SCALED_W = CLAMP_W + QRD_RECIP_W + 1;
  localparam int unsigned FINE_W = 3;

  typedef struct packed {
    dln_qrd_cpx_t              z;
    dln_qrd_cpx_t [N_OFF-1:0]  off;
    logic signed [QRD_R_W-1:0] diag;
  } row_t;

  typedef struct packed {
    logic signed [QRD_SOL_W-1:0] im;
    logic signed [QRD_SOL_W-1:0] re;
  } sol_t;

  // Sequencer state
  logic                                        busy_q;
  logic                                        bank_q;
  logic                                        slot_q;
  logic        [     USER_W-1:0]               beam_q;
  logic        [ QRD_PAIR_W-1:0]               pair_q;
  logic        [  ROW_IDX_W-1:0]               row_idx_q;
  logic        [ STEP_CNT_W-1:0]               step_q;
  logic                                        held_q;
  logic                                        finish_q;
  logic                                        finish_slot_q;
  logic                                        row_last;

  // Row data
  row_t                                        buf_rd_data;
  row_t                                        row_q;
  logic                                        row_sel;
  logic                                        row_held;
  logic                                        row_held_q;
  sol_t        [      N_AUX-1:0]               sol_q;

  // Multiply-accumulate pipeline
  logic                                        mac_valid;
  logic signed [    QRD_R_W-1:0]               mac_r_re;
  logic signed [    QRD_R_W-1:0]               mac_r_im;
  sol_t                                        mac_w;
  logic                                        mac_valid_p0;
  logic                                        mac_first_p0;
  logic signed [    QRD_R_W-1:0]               mac_r_re_p0;
  logic signed [    QRD_R_W-1:0]               mac_r_im_p0;
  sol_t                                        mac_w_p0;
  logic        [            1:0]               mac_valid_p;
  logic        [            1:0]               mac_first_p;
  logic                                        mac_valid_p3;
  logic                                        mac_first_p3;
  logic        [            3:0][  PROD_W-1:0] part_hi_p1;
  logic        [            3:0][  PROD_W-1:0] part_lo_p1;
  logic        [            3:0][  TERM_W-1:0] prod_p2;
  logic signed [       TERM_W:0]               term_re_p3;
  logic signed [       TERM_W:0]               term_im_p3;
  logic signed [      ACC_W-1:0]               acc_re_q;
  logic signed [      ACC_W-1:0]               acc_im_q;

  // Reciprocal and final scaling
  logic        [QRD_RECIP_W-1:0]               recip;
  logic        [  QRD_EXP_W-1:0]               recip_exp;
  logic        [QRD_RECIP_W-1:0]               recip_q;
  logic        [  QRD_EXP_W-1:0]               recip_exp_q;
  logic signed [    CLAMP_W-1:0]               fin_re_f1;
  logic signed [    CLAMP_W-1:0]               fin_im_f1;
  logic        [QRD_RECIP_W-1:0]               fin_recip_f1;
  logic        [  QRD_EXP_W-1:0]               fin_shift_f1;
  logic        [            3:0][SCALED_W-1:0] fin_part_f2;
  logic        [  QRD_EXP_W-1:0]               fin_shift_f2;
  logic signed [   SCALED_W-1:0]               fin_re_f3;
  logic signed [   SCALED_W-1:0]               fin_im_f3;
  logic        [  QRD_EXP_W-1:0]               fin_shift_f3;
  logic signed [   SCALED_W-1:0]               fin_re_f4;
  logic signed [   SCALED_W-1:0]               fin_im_f4;
  logic        [     FINE_W-1:0]               fin_shift_f4;
  logic signed [   SCALED_W-1:0]               fin_re_f5;
  logic signed [   SCALED_W-1:0]               fin_im_f5;
  sol_t                                        fin_sol_f6;

  localparam logic signed [ACC_W-1:0] CLAMP_MAX = (ACC_W'(1) <<< (CLAMP_W - 1)) - 1;
  localparam logic signed [ACC_W-1:0] CLAMP_MIN = -CLAMP_MAX - 1;
  localparam logic signed [SCALED_W-1:0] SOL_MAX = (SCALED_W'(1) <<< (QRD_SOL_W - 1)) - 1;
  localparam logic signed [SCALED_W-1:0] SOL_MIN = -SOL_MAX - 1;

  // Clamp the sum to 32 bits
  function automatic logic signed [CLAMP_W-1:0] clamp_acc(input logic signed [ACC_W-1:0] value);
    if (value > CLAMP_MAX) begin
      return CLAMP_MAX[CLAMP_W-1:0];
    end else if (value < CLAMP_MIN) begin
      return CLAMP_MIN[CLAMP_W-1:0];
    end else begin
      return value[CLAMP_W-1:0];
    end
  endfunction

  // Halve with rounding and saturate to Q4.14
  function automatic logic signed [QRD_SOL_W-1:0] round_sol(
      input logic signed [SCALED_W-1:0] value);
    logic signed [SCALED_W-1:0] rounded;
    rounded = (value + SCALED_W'(1)) >>> 1;
    if (rounded > SOL_MAX) begin
      return SOL_MAX[QRD_SOL_W-1:0];
    end else if (rounded < SOL_MIN) begin
      return SOL_MIN[QRD_SOL_W-1:0];
    end else begin
      return rounded[QRD_SOL_W-1:0];
    end
  endfunction

  localparam logic signed [QRD_SOL_W:0] WGT_MAX = ((QRD_SOL_W + 1)'(1) <<< (CANC_W - 1)) - 1;
  localparam logic signed [QRD_SOL_W:0] WGT_MIN = -WGT_MAX - 1;

  // Convert a Q4.14 solution part to the Q4.12 weight format
  function automatic logic signed [CANC_W-1:0] to_weight(input logic signed [QRD_SOL_W:0] value);
    logic signed [QRD_SOL_W:0] rounded;
    rounded = (value + (QRD_SOL_W + 1)'(2)) >>> 2;
    if (rounded > WGT_MAX) begin
      return WGT_MAX[CANC_W-1:0];
    end else if (rounded < WGT_MIN) begin
      return WGT_MIN[CANC_W-1:0];
    end else begin
      return rounded[CANC_W-1:0];
    end
  endfunction

  // Row buffer: two pairs of problems, one row per word
  dln_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH($bits(row_t))
  ) u_buf_ram (
      .clk_i    (clk_i),
      .wr_en_i  (cap_valid_i),
      .wr_addr_i({cap_bank_i, cap_slot_i, cap_row_i}),
      .wr_data_i({cap_z_i, cap_off_i, cap_diag_i}),
      .rd_en_i  (busy_q && step_q == '0),
      .rd_addr_i({bank_q, slot_q, row_idx_q}),
      .rd_data_o(buf_rd_data)
  );

  assign row_last = step_q == STEP_CNT_W'(ROW_STEPS - 1);

  // Step through rows bottom up, two problems per start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      bank_q        <= 1'b0;
      slot_q        <= 1'b0;
      beam_q        <= '0;
      pair_q        <= '0;
      row_idx_q     <= '0;
      step_q        <= '0;
      finish_q      <= 1'b0;
      finish_slot_q <= 1'b0;
    end else begin
      finish_q <= busy_q && row_last && row_idx_q == '0;
      if (busy_q && row_last && row_idx_q == '0) begin
        finish_slot_q <= slot_q;
      end

      if (!busy_q) begin
        if (start_i) begin
          busy_q    <= 1'b1;
          bank_q    <= start_pair_i[0];
          slot_q    <= 1'b0;
          beam_q    <= start_beam_i;
          pair_q    <= start_pair_i;
          row_idx_q <= ROW_IDX_W'(N_AUX - 1);
          step_q    <= '0;
        end
      end else if (!row_last) begin
        step_q <= step_q + 1'b1;
      end else begin
        step_q <= '0;
        if (row_idx_q != '0) begin
          row_idx_q <= row_idx_q - 1'b1;
        end else if (!slot_q) begin
          slot_q    <= 1'b1;
          row_idx_q <= ROW_IDX_W'(N_AUX - 1);
        end else begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Latch the row
  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_CNT_W'(1)) begin
      row_q <= buf_rd_data;
    end
  end

  // Hold when a selected diagonal is below the floor
  assign row_sel  = aux_sel_i[beam_q][row_idx_q];
  assign row_held = row_sel && (row_q.diag <= 0 || row_q.diag < $signed({1'b0, r_floor_i}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_held_q <= 1'b0;
      held_q     <= 1'b0;
    end else if (busy_q && step_q == STEP_CNT_W'(STEP_MAC)) begin
      row_held_q <= row_held;
      held_q     <= (row_idx_q == ROW_IDX_W'(N_AUX - 1)) ? row_held : (held_q | row_held);
    end
  end

  // Pick the next off-diagonal term and its solved weight
  always_comb begin
    int unsigned term;
    int unsigned column;
    term      = int'(step_q) - STEP_MAC;
    column    = int'(row_idx_q) + 1 + term;
    mac_valid = busy_q && step_q >= STEP_CNT_W'(STEP_MAC) && term < N_OFF;
    mac_r_re  = '0;
    mac_r_im  = '0;
    mac_w     = '0;
    for (int unsigned k = 0; k < N_OFF; k++) begin
      if (mac_valid && term == k) begin
        mac_r_re = row_q.off[k].re;
        mac_r_im = row_q.off[k].im;
      end
    end
    for (int unsigned a = 1; a < N_AUX; a++) begin
      if (mac_valid && column == a) begin
        mac_w = sol_q[a];
      end
    end
  end

  // Register the operands. The select and the multiply do not fit in one stage together.
  always_ff @(posedge clk_i) begin
    mac_r_re_p0 <= mac_r_re;
    mac_r_im_p0 <= mac_r_im;
    mac_w_p0    <= mac_w;
  end

  // Partial products, with R split into a signed high and an unsigned low half
  always_ff @(posedge clk_i) begin
    logic [3:0][  QRD_R_W-1:0] r_part;
    logic [3:0][QRD_SOL_W-1:0] w_part;
    r_part = {mac_r_im_p0, mac_r_re_p0, mac_r_im_p0, mac_r_re_p0};
    w_part = {mac_w_p0.re, mac_w_p0.im, mac_w_p0.im, mac_w_p0.re};
    for (int unsigned i = 0; i < 4; i++) begin
      part_hi_p1[i] <= PROD_W'($signed(r_part[i][QRD_R_W-1:QRD_SPLIT_W]) * $signed(w_part[i]));
      part_lo_p1[i] <= PROD_W'($signed({1'b0, r_part[i][QRD_SPLIT_W-1:0]}) * $signed(w_part[i]));
    end
  end

  // Join the halves and drop to a quarter of the R LSB
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < 4; i++) begin
      prod_p2[i] <= TERM_W'(($signed(part_hi_p1[i]) <<< QRD_SPLIT_W) + $signed(part_lo_p1[i]) >>>
                            (PROD_W - TERM_W));
    end
  end

  // Complex product r w
  always_ff @(posedge clk_i) begin
    term_re_p3 <= (TERM_W + 1)'($signed(prod_p2[0])) - (TERM_W + 1)'($signed(prod_p2[1]));
    term_im_p3 <= (TERM_W + 1)'($signed(prod_p2[2])) + (TERM_W + 1)'($signed(prod_p2[3]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_valid_p0 <= 1'b0;
      mac_first_p0 <= 1'b0;
      mac_valid_p  <= '0;
      mac_first_p  <= '0;
      mac_valid_p3 <= 1'b0;
      mac_first_p3 <= 1'b0;
    end else begin
      mac_valid_p0 <= mac_valid;
      mac_first_p0 <= mac_valid && step_q == STEP_CNT_W'(STEP_MAC);
      mac_valid_p  <= {mac_valid_p[0], mac_valid_p0};
      mac_first_p  <= {mac_first_p[0], mac_first_p0};
      mac_valid_p3 <= mac_valid_p[1];
      mac_first_p3 <= mac_first_p[1];
    end
  end

  // Accumulate z - sum r w
  always_ff @(posedge clk_i) begin
    if (mac_valid_p3) begin
      if (mac_first_p3) begin
        acc_re_q <= (ACC_W'(row_q.z.re) <<< QRD_C_GUARD) - ACC_W'(term_re_p3);
        acc_im_q <= (ACC_W'(row_q.z.im) <<< QRD_C_GUARD) - ACC_W'(term_im_p3);
      end else begin
        acc_re_q <= acc_re_q - ACC_W'(term_re_p3);
        acc_im_q <= acc_im_q - ACC_W'(term_im_p3);
      end
    end
  end

  // Reciprocal of the diagonal
  dln_recip #(
      .WIDTH(QRD_DIAG_W)
  ) u_recip (
      .clk_i  (clk_i),
      .value_i(row_q.diag[QRD_DIAG_W-1:0]),
      .recip_o(recip),
      .exp_o  (recip_exp)
  );

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_CNT_W'(STEP_RECIP)) begin
      recip_q     <= recip;
      recip_exp_q <= recip_exp;
    end
  end

  // Clamp the sum; a clamped sum saturates the weight anyway
  always_ff @(posedge clk_i) begin
    fin_re_f1    <= clamp_acc(acc_re_q);
    fin_im_f1    <= clamp_acc(acc_im_q);
    fin_recip_f1 <= recip_q;
    fin_shift_f1 <= recip_exp_q + QRD_EXP_W'(2);
  end

  // Multiply by the reciprocal mantissa
  always_ff @(posedge clk_i) begin
    logic signed [QRD_RECIP_W:0] mantissa;
    mantissa = $signed({1'b0, fin_recip_f1});
    fin_part_f2[0] <= SCALED_W'($signed(fin_re_f1[CLAMP_W-1:QRD_SPLIT_W]) * mantissa);
    fin_part_f2[1] <= SCALED_W'($signed({1'b0, fin_re_f1[QRD_SPLIT_W-1:0]}) * mantissa);
    fin_part_f2[2] <= SCALED_W'($signed(fin_im_f1[CLAMP_W-1:QRD_SPLIT_W]) * mantissa);
    fin_part_f2[3] <= SCALED_W'($signed({1'b0, fin_im_f1[QRD_SPLIT_W-1:0]}) * mantissa);
    fin_shift_f2   <= fin_shift_f1;
  end

  always_ff @(posedge clk_i) begin
    fin_re_f3    <= ($signed(fin_part_f2[0]) <<< QRD_SPLIT_W) + $signed(fin_part_f2[1]);
    fin_im_f3    <= ($signed(fin_part_f2[2]) <<< QRD_SPLIT_W) + $signed(fin_part_f2[3]);
    fin_shift_f3 <= fin_shift_f2;
  end

  // Scale by the exponent in two steps, coarse then fine
  always_ff @(posedge clk_i) begin
    fin_re_f4    <= fin_re_f3 >>> {fin_shift_f3[QRD_EXP_W-1:FINE_W], FINE_W'(0)};
    fin_im_f4    <= fin_im_f3 >>> {fin_shift_f3[QRD_EXP_W-1:FINE_W], FINE_W'(0)};
    fin_shift_f4 <= fin_shift_f3[FINE_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    fin_re_f5 <= fin_re_f4 >>> fin_shift_f4;
    fin_im_f5 <= fin_im_f4 >>> fin_shift_f4;
  end

  always_ff @(posedge clk_i) begin
    fin_sol_f6.re <= round_sol(fin_re_f5);
    fin_sol_f6.im <= round_sol(fin_im_f5);
  end

  // Store the solved weight, zero for unselected or held rows
  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < N_AUX; a++) begin
      if (busy_q && row_last && int'(row_idx_q) == a) begin
        sol_q[a] <= (row_sel && !row_held_q) ? fin_sol_f6 : '0;
      end
    end
  end

  // Report each solved problem with conjugated Q4.12 weights
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= finish_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_q) begin
      done_beam_o    <= beam_q;
      done_subband_o <= {pair_q, finish_slot_q};
      done_held_o    <= held_q;
      for (int unsigned a = 0; a < N_AUX; a++) begin
        done_weight_o[a].re <= to_weight((QRD_SOL_W + 1)'(sol_q[a].re));
        done_weight_o[a].im <= to_weight(-(QRD_SOL_W + 1)'(sol_q[a].im));
      end
    end
  end

endmodule
