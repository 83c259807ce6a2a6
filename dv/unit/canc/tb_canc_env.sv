// Canceller test environment

module tb_canc_env
  import dln_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    parameter string       NAME   = "large",
    parameter int unsigned ROUNDS = 200
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1;
  localparam int unsigned MAX_LATENCY = 16;
  localparam int unsigned FLIP_WINDOW = 4;
  localparam int unsigned HIST = 64;
  localparam logic [TIME_W-1:0] MARK_TAG = 64'h5A5A_0000_0000_0000;
  localparam int unsigned MAX_PRINT = 20;

  typedef enum int unsigned {
    OP_WRITE_POST,
    OP_HELD,
    OP_ZERO,
    OP_ZERO_AND_POST,
    OP_ZERO_NOW,
    OP_BYPASS,
    OP_AUX_SEL,
    OP_RESYNC,
    OP_COUNT
  } op_e;

  // Requests that can give the solver a new selection, as the canceller sees them
  typedef enum int unsigned {
    KIND_RESET,
    KIND_SWITCH_MEETS,
    KIND_SWITCH_MISSES,
    KIND_CHANGE,
    N_KIND
  } kind_e;

  typedef dln_wgt_t [N_AUX-1:0] aux_weight_t;

  typedef struct {
    dln_side_t                         side;
    logic [N_USER-1:0][EPOCH_W-1:0]    epoch;
    logic [N_USER-1:0]                 switch_flag;
    dln_cpx_t [N_USER-1:0][N_LANE-1:0] beam;
    logic [N_USER-1:0][N_LANE-1:0]     clip;
  } expect_t;

  // Device under test
  logic                                rst_n;
  dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] comb_canc_main;
  dln_cpx_t  [ N_AUX-1:0][ N_LANE-1:0] comb_canc_aux;
  dln_side_t                           comb_canc_side;
  logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch;
  logic      [N_USER-1:0]              comb_canc_switch;
  logic      [N_USER-1:0]              wbank_canc_bypass;
  logic                                qrd_canc_wr_en;
  logic      [USER_W-1:0]              qrd_canc_wr_beam;
  logic      [ SUB_W-1:0]              qrd_canc_wr_subband;
  dln_wgt_t  [ N_AUX-1:0]              qrd_canc_wr_weight;
  logic                                qrd_canc_post_en;
  logic      [USER_W-1:0]              qrd_canc_post_beam;
  logic      [ N_SUB-1:0]              qrd_canc_post_mask;
  logic      [N_USER-1:0]              qrd_canc_zero;
  logic      [N_USER-1:0]              top_canc_zero;
  logic      [N_USER-1:0]              canc_qrd_flip;
  logic      [N_USER-1:0]              canc_wbank_sat;
  dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] canc_sfb_data;
  dln_side_t                           canc_sfb_side;
  logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch;
  logic      [N_USER-1:0]              canc_sfb_switch;

  dln_canc #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .comb_canc_main     (comb_canc_main),
      .comb_canc_aux      (comb_canc_aux),
      .comb_canc_side     (comb_canc_side),
      .comb_canc_epoch    (comb_canc_epoch),
      .comb_canc_switch   (comb_canc_switch),
      .wbank_canc_bypass  (wbank_canc_bypass),
      .qrd_canc_wr_en     (qrd_canc_wr_en),
      .qrd_canc_wr_beam   (qrd_canc_wr_beam),
      .qrd_canc_wr_subband(qrd_canc_wr_subband),
      .qrd_canc_wr_weight (qrd_canc_wr_weight),
      .qrd_canc_post_en   (qrd_canc_post_en),
      .qrd_canc_post_beam (qrd_canc_post_beam),
      .qrd_canc_post_mask (qrd_canc_post_mask),
      .qrd_canc_zero      (qrd_canc_zero),
      .top_canc_zero      (top_canc_zero),
      .canc_qrd_flip      (canc_qrd_flip),
      .canc_wbank_sat     (canc_wbank_sat),
      .canc_sfb_data      (canc_sfb_data),
      .canc_sfb_side      (canc_sfb_side),
      .canc_sfb_epoch     (canc_sfb_epoch),
      .canc_sfb_switch    (canc_sfb_switch)
  );

  // Reference state: weights by value, the active and shadow copy of every subband
  aux_weight_t ref_active[N_USER][N_SUB];
  aux_weight_t ref_shadow[N_USER][N_SUB];
  bit ref_active_known[N_USER][N_SUB];
  bit ref_shadow_known[N_USER][N_SUB];
  bit ref_zero[N_USER][N_SUB];

  // Selection each copy of the weights was solved for, which the canceller never sees
  logic [N_AUX-1:0] ref_active_sel[N_USER][N_SUB];
  logic [N_AUX-1:0] ref_shadow_sel[N_USER][N_SUB];
  bit ref_post_pend[N_USER];
  logic [N_SUB-1:0] ref_post_mask[N_USER];
  bit ref_zero_pend[N_USER];
  logic [N_USER-1:0] ref_bypass;
  expect_t expect_q[HIST];

  // Bookkeeping
  longint unsigned cycle;
  longint unsigned mark_cycle;
  int unsigned latency;
  bit latency_known;
  bit mark_sent;
  bit flip_open[N_USER];
  longint unsigned flip_due[N_USER];
  int unsigned errors;
  int unsigned compare_count;
  int unsigned clip_count;
  int unsigned plain_count;
  int unsigned flip_count;
  int unsigned split_count;
  int unsigned zero_count;
  int unsigned zero_win_count;
  int unsigned zero_now_count;
  int unsigned zero_now_start_count;
  int unsigned zero_meets_post_count;
  int unsigned bypass_count;
  int unsigned partial_sel_count;
  int unsigned mixed_sel_count;
  int unsigned unlatched_count;
  int unsigned switch_count;
  int unsigned switch_keep_count;
  logic [N_USER-1:0][EPOCH_W-1:0] prior_epoch;
  int unsigned restart_kind_count[N_KIND];
  int unsigned cancel_count;

  // The solver's selection, taken at a restart, and the AUX_SEL value written since
  logic [N_USER-1:0][N_AUX-1:0] solve_sel;
  logic [N_USER-1:0][N_AUX-1:0] written_sel;

  // Stimulus state shared with the scenario
  logic [GEN_W-1:0] gen;
  logic [TIME_W-1:0] next_tag;
  logic frame_valid;
  bit resync_req;
  logic [TIME_W-1:0] resync_tag;
  int unsigned data_mode;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_PRINT) begin
      $display("[%s] ERROR cycle %0d: %s", NAME, cycle, message);
    end
  endfunction

  // Subband carried on a lane in a slot: lane 0 holds 0 to 15 in bit-reversed slot order
  function automatic int unsigned subband_of(input int unsigned slot, input int unsigned lane);
    int unsigned reversed;
    reversed   = {slot[0], slot[1], slot[2], slot[3]};
    subband_of = lane * 16 + reversed;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] draw_sample(input int unsigned mode);
    case (mode)
      0: draw_sample = SAMPLE_W'($urandom());
      1: draw_sample = SAMPLE_W'(int'($urandom_range(2047)) - 1024);
      2: begin
        case ($urandom_range(
            3
        ))
          0: draw_sample = 16'sh8000;
          1: draw_sample = 16'sh7FFF;
          2: draw_sample = 16'sh8001;
          default: draw_sample = '0;
        endcase
      end
      default: draw_sample = '0;
    endcase
  endfunction

  // Draw canceller weights (Q4.12) in one of several ranges
  function automatic aux_weight_t draw_weights();
    int unsigned mode;
    aux_weight_t w;
    mode = $urandom_range(4);
    for (int unsigned a = 0; a < N_AUX; a++) begin
      case (mode)
        0: begin
          w[a].re = WEIGHT_W'($urandom());
          w[a].im = WEIGHT_W'($urandom());
        end
        1: begin
          w[a].re = WEIGHT_W'(int'($urandom_range(2047)) - 1024);
          w[a].im = WEIGHT_W'(int'($urandom_range(2047)) - 1024);
        end
        2: begin
          w[a].re = $urandom_range(1) ? 16'sh8000 : 16'sh7FFF;
          w[a].im = $urandom_range(1) ? 16'sh8000 : 16'sh7FFF;
        end
        3: begin
          // Unity on one auxiliary beam
          w[a].re = (a == 0) ? 16'sh1000 : '0;
          w[a].im = '0;
        end
        default: w[a] = '0;
      endcase
    end
    draw_weights = w;
  endfunction

  function automatic logic signed [15:0] sat16(input longint value, inout logic clip);
    if (value > 32767) begin
      clip  = 1'b1;
      sat16 = 16'sh7FFF;
    end else if (value < -32768) begin
      clip  = 1'b1;
      sat16 = 16'sh8000;
    end else begin
      sat16 = 16'(value);
    end
  endfunction

  // Expected output from the canceller formula
  function automatic dln_cpx_t canc_out(input int unsigned u, input int unsigned l,
                                        output logic clip);
    int unsigned k;
    longint acc_re;
    longint acc_im;
    dln_wgt_t v;
    dln_cpx_t x;
    k      = subband_of(comb_canc_side.slot, l);
    acc_re = longint'(comb_canc_main[u][l].re) * 4096;
    acc_im = longint'(comb_canc_main[u][l].im) * 4096;
    if (!ref_zero[u][k] && !ref_bypass[u]) begin
      if (!ref_active_known[u][k]) begin
        fail($sformatf("testbench applies unknown weights of beam %0d subband %0d", u, k));
      end
      for (int unsigned a = 0; a < N_AUX; a++) begin
        v = ref_active[u][k][a];
        x = comb_canc_aux[a][l];
        acc_re -= longint'(v.re) * longint'(x.re) + longint'(v.im) * longint'(x.im);
        acc_im -= longint'(v.re) * longint'(x.im) - longint'(v.im) * longint'(x.re);
      end
    end
    clip = 1'b0;
    canc_out.re = sat16((acc_re + 2048) >>> 12, clip);
    canc_out.im = sat16((acc_im + 2048) >>> 12, clip);
  endfunction

  // Reference step for the input cycle that ends at this edge
  task automatic reference_step();
    expect_t ex;
    logic clip;
    aux_weight_t swap;
    bit swap_known;
    logic [N_AUX-1:0] swap_sel;
    int unsigned partner;
    logic [N_USER-1:0] zero_applied;

    // Requests from earlier cycles, and frame-aligned zero requests of this
    // cycle, take effect as a frame starts
    zero_applied = '0;
    if (comb_canc_side.slot == 0) begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        if (ref_zero_pend[u] || top_canc_zero[u]) begin
          for (int unsigned k = 0; k < N_SUB; k++) begin
            ref_zero[u][k] = 1'b1;
          end
          zero_applied[u] = 1'b1;
          zero_count++;
          if (top_canc_zero[u]) begin
            zero_now_start_count++;
          end
          if (ref_post_pend[u]) begin
            zero_win_count++;
          end
        end else if (ref_post_pend[u]) begin
          for (int unsigned k = 0; k < N_SUB; k++) begin
            if (ref_post_mask[u][k]) begin
              swap                   = ref_active[u][k];
              swap_known             = ref_active_known[u][k];
              swap_sel               = ref_active_sel[u][k];
              ref_active[u][k]       = ref_shadow[u][k];
              ref_active_known[u][k] = ref_shadow_known[u][k];
              ref_active_sel[u][k]   = ref_shadow_sel[u][k];
              ref_shadow[u][k]       = swap;
              ref_shadow_known[u][k] = swap_known;
              ref_shadow_sel[u][k]   = swap_sel;
              ref_zero[u][k]         = 1'b0;
              partner                = k ^ 16;
              if (!ref_post_mask[u][partner]) begin
                split_count++;
              end
            end
          end
          flip_count++;
        end

        // A post taken at the frame start, applied or dropped, answers with a flip
        if (ref_post_pend[u]) begin
          if (flip_open[u]) begin
            fail($sformatf("beam %0d takes a post before its last flip was reported", u));
          end
          flip_open[u] = 1'b1;
          flip_due[u]  = cycle;
        end
        ref_zero_pend[u] = 1'b0;
        ref_post_pend[u] = 1'b0;
      end
      ref_bypass = wbank_canc_bypass;

      // Note frames whose weights mix selections, or differ from the AUX_SEL written last
      for (int unsigned u = 0; u < N_USER; u++) begin
        bit mixed;
        bit unlatched;
        int first;
        mixed = 1'b0;
        unlatched = 1'b0;
        first = -1;
        for (int unsigned k = 0; k < N_SUB; k++) begin
          if (ref_zero[u][k]) begin
            continue;
          end
          if (first < 0) begin
            first = int'(k);
          end else if (ref_active_sel[u][k] != ref_active_sel[u][first]) begin
            mixed = 1'b1;
          end
          if (ref_active_sel[u][k] != written_sel[u]) begin
            unlatched = 1'b1;
          end
        end
        if (comb_canc_side.valid && !ref_bypass[u]) begin
          mixed_sel_count += mixed;
          unlatched_count += unlatched;
        end
      end
    end

    // Expected output of this cycle
    ex.side = comb_canc_side;
    ex.epoch = comb_canc_epoch;
    ex.switch_flag = comb_canc_switch;
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        ex.beam[u][l] = canc_out(u, l, clip);
        ex.clip[u][l] = clip && comb_canc_side.valid;
      end
      if (comb_canc_side.valid && ref_bypass[u]) begin
        bypass_count++;
      end
      for (int unsigned l = 0; l < N_LANE; l++) begin
        int unsigned k;
        k = subband_of(comb_canc_side.slot, l);
        if (comb_canc_side.valid && !ref_bypass[u] && !ref_zero[u][k] &&
            ref_active_sel[u][k] != '0 && ref_active_sel[u][k] != '1) begin
          partial_sel_count++;
        end
      end
    end
    expect_q[cycle%HIST] = ex;

    // Requests of this cycle wait for a later frame start
    if (qrd_canc_wr_en) begin
      ref_shadow[qrd_canc_wr_beam][qrd_canc_wr_subband]       = qrd_canc_wr_weight;
      ref_shadow_known[qrd_canc_wr_beam][qrd_canc_wr_subband] = 1'b1;
      ref_shadow_sel[qrd_canc_wr_beam][qrd_canc_wr_subband]   = solve_sel[qrd_canc_wr_beam];
    end
    if (qrd_canc_post_en) begin
      ref_post_pend[qrd_canc_post_beam] = 1'b1;
      ref_post_mask[qrd_canc_post_beam] = qrd_canc_post_mask;
    end
    for (int unsigned u = 0; u < N_USER; u++) begin
      if (qrd_canc_zero[u]) begin
        ref_zero_pend[u] = 1'b1;
      end
      if (top_canc_zero[u]) begin
        zero_now_count++;
        if (comb_canc_side.slot != 0) begin
          ref_zero_pend[u] = 1'b1;
        end
      end
      if (zero_applied[u] && qrd_canc_post_en && qrd_canc_post_beam == USER_W'(u)) begin
        ref_zero_pend[u] = 1'b1;
        zero_meets_post_count++;
      end
    end

    if (!mark_sent && comb_canc_side.tag == MARK_TAG) begin
      mark_sent  = 1'b1;
      mark_cycle = cycle;
    end
  endtask

  // Compare the outputs of the cycle that ends at this edge
  task automatic compare_step();
    expect_t ex;
    if (!latency_known) begin
      if (mark_sent && canc_sfb_side.tag == MARK_TAG) begin
        latency       = int'(cycle - mark_cycle);
        latency_known = 1'b1;
        $display("[%s] latency %0d cycles", NAME, latency);
        if (latency > MAX_LATENCY) begin
          fail($sformatf("latency %0d exceeds %0d", latency, MAX_LATENCY));
        end
      end else if (mark_sent && cycle > mark_cycle + MAX_LATENCY + 4) begin
        fail("first frame never reached the outputs");
        mark_sent = 1'b0;
      end
      return;
    end

    ex = expect_q[(cycle-latency)%HIST];
    compare_count++;
    if (canc_sfb_side != ex.side) begin
      fail($sformatf("side %p, expected %p", canc_sfb_side, ex.side));
    end
    if (canc_sfb_epoch != ex.epoch) begin
      fail($sformatf("epochs %h, expected %h", canc_sfb_epoch, ex.epoch));
    end
    if (canc_sfb_switch !== ex.switch_flag) begin
      fail($sformatf(
           "switch flags %b, expected %b (tag %h slot %0d)",
           canc_sfb_switch,
           ex.switch_flag,
           ex.side.tag,
           ex.side.slot
           ));
    end
    if (ex.side.slot == 0) begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        if (ex.switch_flag[u]) begin
          switch_count++;
          switch_keep_count += (ex.epoch[u] == prior_epoch[u]);
        end
      end
      prior_epoch = ex.epoch;
    end
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        if (canc_sfb_data[u][l] !== ex.beam[u][l]) begin
          fail($sformatf(
               "beam %0d lane %0d tag %h slot %0d: %h, expected %h",
               u,
               l,
               ex.side.tag,
               ex.side.slot,
               canc_sfb_data[u][l],
               ex.beam[u][l]
               ));
        end
        if (ex.clip[u][l]) begin
          clip_count++;
        end else if (ex.side.valid && ex.beam[u][l] != '0) begin
          plain_count++;
        end
      end
      if (canc_wbank_sat[u] !== |ex.clip[u]) begin
        fail($sformatf(
             "beam %0d saturation pulse %b, expected %b", u, canc_wbank_sat[u], |ex.clip[u]));
      end
    end
  endtask

  // Every applied post pulses its flip once, soon after the frame start
  task automatic flip_step();
    for (int unsigned u = 0; u < N_USER; u++) begin
      if (canc_qrd_flip[u]) begin
        if (!flip_open[u]) begin
          fail($sformatf("beam %0d flip pulse without a post taken", u));
        end
        flip_open[u] = 1'b0;
      end else if (flip_open[u] && cycle > flip_due[u] + FLIP_WINDOW) begin
        fail($sformatf("beam %0d flip not reported", u));
        flip_open[u] = 1'b0;
      end
    end
  endtask

  // Drive the next input cycle
  task automatic drive_step();
    dln_side_t side;
    side = comb_canc_side;
    if (resync_req) begin
      resync_req  = 1'b0;
      side.slot   = '0;
      side.tag    = resync_tag;
      side.gen    = gen;
      side.valid  = 1'b1;
      frame_valid = 1'b1;
    end else if (side.slot == SLOT_W'(N_SLOT - 1)) begin
      side.slot  = '0;
      side.tag   = next_tag;
      side.gen   = gen;
      side.valid = frame_valid;
    end else begin
      side.slot = side.slot + 1'b1;
    end
    if (side.slot == 0) begin
      next_tag  = side.tag + TIME_W'(HOP);
      data_mode = $urandom_range(9) < 5 ? 0 : $urandom_range(9) < 5 ? 1 : 2;
      // Switch some beams, as the beamformer does, sometimes to the same epoch number
      for (int unsigned u = 0; u < N_USER; u++) begin
        comb_canc_switch[u] <= 1'b0;
        if ($urandom_range(2) == 0) begin
          comb_canc_switch[u] <= 1'b1;
          if ($urandom_range(1) == 0) begin
            comb_canc_epoch[u] <= EPOCH_W'($urandom());
          end
        end
      end
    end
    comb_canc_side <= side;
    for (int unsigned l = 0; l < N_LANE; l++) begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        comb_canc_main[u][l].re <= draw_sample(data_mode);
        comb_canc_main[u][l].im <= draw_sample(data_mode);
      end
      for (int unsigned a = 0; a < N_AUX; a++) begin
        comb_canc_aux[a][l].re <= draw_sample(data_mode);
        comb_canc_aux[a][l].im <= draw_sample(data_mode);
      end
    end
  endtask

  // Hold the inputs while the design is in reset
  always @(posedge clk_i) begin
    if (rst_n) begin
      reference_step();
      compare_step();
      flip_step();
      cycle++;
      drive_step();
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  // Wait until a cycle whose input slot lies in a range
  task automatic wait_slot(input int unsigned first, input int unsigned last);
    while (comb_canc_side.slot < first || comb_canc_side.slot > last) begin
      wait_cycles(1);
    end
  endtask

  // Wait until a beam has no outstanding post
  task automatic wait_post_done(input int unsigned u);
    while (ref_post_pend[u]) begin
      wait_cycles(1);
    end
  endtask

  // Solver port: one request per cycle, with zero weights outside the selection solved for
  task automatic write_shadow(input int unsigned u, input int unsigned k);
    aux_weight_t weight;
    weight = draw_weights();
    for (int unsigned a = 0; a < N_AUX; a++) begin
      if (!solve_sel[u][a]) begin
        weight[a] = '0;
      end
    end
    qrd_canc_wr_en      = 1'b1;
    qrd_canc_wr_beam    = USER_W'(u);
    qrd_canc_wr_subband = SUB_W'(k);
    qrd_canc_wr_weight  = weight;
    wait_cycles(1);
    qrd_canc_wr_en = 1'b0;
  endtask

  // Draw a selection of one to N_AUX - 1 auxiliary beams that differs from the given one
  function automatic logic [N_AUX-1:0] other_selection(input logic [N_AUX-1:0] old);
    logic [N_AUX-1:0] value;
    do begin
      value = N_AUX'($urandom());
    end while (value == '0 || value == '1 || value == old);
    return value;
  endfunction

  task automatic post(input int unsigned u, input logic [N_SUB-1:0] mask);
    qrd_canc_post_en   = 1'b1;
    qrd_canc_post_beam = USER_W'(u);
    qrd_canc_post_mask = mask;
    wait_cycles(1);
    qrd_canc_post_en = 1'b0;
  endtask

  task automatic zero(input int unsigned u);
    qrd_canc_zero[u] = 1'b1;
    wait_cycles(1);
    qrd_canc_zero = '0;
  endtask

  task automatic zero_now(input int unsigned u);
    top_canc_zero[u] = 1'b1;
    wait_cycles(1);
    top_canc_zero = '0;
  endtask

  // Post and frame-aligned zero in one cycle
  task automatic post_and_zero_now(input int unsigned u, input logic [N_SUB-1:0] mask);
    qrd_canc_post_en   = 1'b1;
    qrd_canc_post_beam = USER_W'(u);
    qrd_canc_post_mask = mask;
    top_canc_zero[u]   = 1'b1;
    wait_cycles(1);
    qrd_canc_post_en = 1'b0;
    top_canc_zero    = '0;
  endtask

  // Restrict a mask to subbands whose shadow holds known weights
  function automatic logic [N_SUB-1:0] known_mask(input int unsigned u,
                                                  input logic [N_SUB-1:0] mask);
    for (int unsigned k = 0; k < N_SUB; k++) begin
      known_mask[k] = mask[k] && ref_shadow_known[u][k];
    end
  endfunction

  // Write some subbands and post a mask over them
  task automatic write_and_post(input int unsigned u, input logic [N_SUB-1:0] write_mask,
                                input logic [N_SUB-1:0] post_mask);
    wait_post_done(u);
    for (int unsigned k = 0; k < N_SUB; k++) begin
      if (write_mask[k]) begin
        write_shadow(u, k);
      end
    end
    post(u, known_mask(u, post_mask));
  endtask

  // Scenario
  initial begin
    op_e op;
    int unsigned user;
    int unsigned held;
    logic [N_SUB-1:0] mask;

    done_o                = 1'b0;
    errors                = 0;
    cycle                 = 0;
    latency_known         = 1'b0;
    mark_sent             = 1'b0;
    compare_count         = 0;
    clip_count            = 0;
    plain_count           = 0;
    flip_count            = 0;
    split_count           = 0;
    zero_count            = 0;
    zero_win_count        = 0;
    zero_now_count        = 0;
    zero_now_start_count  = 0;
    zero_meets_post_count = 0;
    bypass_count          = 0;
    partial_sel_count     = 0;
    mixed_sel_count       = 0;
    unlatched_count       = 0;
    restart_kind_count    = '{default: 0};
    solve_sel             = '1;
    written_sel           = '1;
    gen                   = '0;
    frame_valid           = 1'b0;
    resync_req            = 1'b0;
    data_mode             = 0;
    next_tag              = MARK_TAG;
    comb_canc_main        = '0;
    comb_canc_aux         = '0;
    comb_canc_epoch       = '0;
    comb_canc_switch      = '0;
    switch_count          = 0;
    switch_keep_count     = 0;
    prior_epoch           = '0;
    wbank_canc_bypass     = '0;
    qrd_canc_wr_en        = 1'b0;
    qrd_canc_wr_beam      = '0;
    qrd_canc_wr_subband   = '0;
    qrd_canc_wr_weight    = '0;
    qrd_canc_post_en      = 1'b0;
    qrd_canc_post_beam    = '0;
    qrd_canc_post_mask    = '0;
    qrd_canc_zero         = '0;
    top_canc_zero         = '0;
    reset_reference();

    rst_n = 1'b0;
    comb_canc_side = '{
        valid: 1'b0,
        gen: '0,
        tag: MARK_TAG - TIME_W'(HOP),
        slot: SLOT_W'(N_SLOT - 1)
    };
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2 * N_SLOT);
    gen        = gen + 1'b1;
    resync_tag = 64'h0000_0200_0000_0000;
    resync_req = 1'b1;
    $display("[%s] first release, every subband zeroed", NAME);
    wait_cycles(2 * N_SLOT);

    // Full solution for every beam
    for (int unsigned u = 0; u < N_USER; u++) begin
      $display("[%s] write and post every subband of beam %0d", NAME, u);
      write_and_post(u, '1, '1);
    end
    wait_cycles(2 * N_SLOT);

    // One lane of a slot held, the other flips
    for (int unsigned u = 0; u < N_USER; u++) begin
      held = $urandom_range(N_SUB - 1);
      $display("[%s] beam %0d: post holds subband %0d, flips subband %0d", NAME, u, held,
               held ^ 16);
      mask = '1;
      mask[held] = 1'b0;
      write_and_post(u, '1, mask);
    end
    wait_cycles(2 * N_SLOT);

    // Zero request alone
    user = $urandom_range(N_USER - 1);
    $display("[%s] zero beam %0d", NAME, user);
    zero(user);
    wait_cycles(2 * N_SLOT);

    // Zero and post meeting at one frame start: the zero wins
    user = $urandom_range(N_USER - 1);
    $display("[%s] zero and post of beam %0d at one frame start", NAME, user);
    wait_post_done(user);
    for (int unsigned k = 0; k < N_SUB; k++) begin
      write_shadow(user, k);
    end
    wait_slot(1, 8);
    post(user, '1);
    zero(user);
    wait_cycles(2 * N_SLOT);
    write_and_post(user, '0, '1);
    wait_cycles(2 * N_SLOT);

    // Frame-aligned zero in the first slot of a frame, then inside a frame
    user = $urandom_range(N_USER - 1);
    $display("[%s] frame-aligned zero of beam %0d at a frame start and inside a frame", NAME, user);
    write_and_post(user, '1, '1);
    wait_cycles(2 * N_SLOT);
    wait_slot(0, 0);
    zero_now(user);
    wait_cycles(N_SLOT);
    write_and_post(user, '0, '1);
    wait_cycles(2 * N_SLOT);
    wait_slot(5, 5);
    zero_now(user);
    wait_cycles(2 * N_SLOT);

    // A post that arrives as a frame-aligned zero applies is dropped at the next frame start
    user = $urandom_range(N_USER - 1);
    $display("[%s] post of beam %0d in the cycle its zero applies", NAME, user);
    write_and_post(user, '1, '1);
    wait_cycles(2 * N_SLOT);
    wait_post_done(user);
    wait_slot(0, 0);
    post_and_zero_now(user, '1);
    wait_cycles(2 * N_SLOT);
    write_and_post(user, '0, '1);
    wait_cycles(2 * N_SLOT);

    // Bypass and auxiliary selection
    $display("[%s] bypass every beam", NAME);
    wbank_canc_bypass = '1;
    wait_cycles(2 * N_SLOT);
    wbank_canc_bypass = '0;
    $display("[%s] weights solved for a partial auxiliary selection", NAME);
    for (int unsigned u = 0; u < N_USER; u++) begin
      solve_sel[u]   = N_AUX'(32'h5 << u);
      written_sel[u] = solve_sel[u];
      write_and_post(u, '1, '1);
    end
    wait_cycles(2 * N_SLOT);

    // The solver takes AUX_SEL only at a restart, and the canceller sums the posted weights
    for (int unsigned u = 0; u < N_USER; u++) begin
      $display("[%s] beam %0d: selection written without a reset, then taken at each restart",
               NAME, u);

      // Write AUX_SEL and let an auxiliary switch miss the old selection: no request, and
      // posts keep the old selection
      written_sel[u] = other_selection(solve_sel[u]);
      write_and_post(u, '1, '1);
      wait_cycles(2 * N_SLOT);
      restart_kind_count[KIND_SWITCH_MISSES]++;

      // Adapt reset: zero at the request, zero again at the restart, then post
      wait_slot(3, 12);
      zero_now(u);
      wait_cycles(2 * N_SLOT);
      zero(u);
      solve_sel[u] = written_sel[u];
      write_and_post(u, '1, '1);
      wait_cycles(2 * N_SLOT);
      restart_kind_count[KIND_RESET]++;

      // Auxiliary switch that meets the selection: zero on the switching frame
      written_sel[u] = other_selection(solve_sel[u]);
      wait_cycles(N_SLOT);
      wait_slot(0, 0);
      zero_now(u);
      wait_cycles(2 * N_SLOT);
      zero(u);
      solve_sel[u] = written_sel[u];
      write_and_post(u, '1, '1);
      wait_cycles(2 * N_SLOT);
      restart_kind_count[KIND_SWITCH_MEETS]++;

      // Calibration or mask restart: nothing zeroed, and a subband held in the first post
      // keeps the weights of the earlier selection until a later post
      written_sel[u] = other_selection(solve_sel[u]);
      solve_sel[u] = written_sel[u];
      held = $urandom_range(N_SUB - 1);
      mask = '1;
      mask[held] = 1'b0;
      write_and_post(u, '1, mask);
      wait_cycles(3 * N_SLOT);
      write_and_post(u, '1, '1);
      wait_cycles(2 * N_SLOT);
      restart_kind_count[KIND_CHANGE]++;
    end

    // Random solver traffic
    $display("[%s] %0d rounds of random requests", NAME, ROUNDS);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      op   = op_e'($urandom_range(OP_COUNT - 1));
      user = $urandom_range(N_USER - 1);
      case (op)
        OP_WRITE_POST: begin
          mask = N_SUB'($urandom());
          write_and_post(user, mask, $urandom_range(3) == 0 ? N_SUB'($urandom()) : mask);
        end
        OP_HELD: begin
          held = $urandom_range(N_SUB - 1);
          mask = '0;
          mask[held] = 1'b1;
          mask[held^16] = 1'b1;
          mask = mask | N_SUB'($urandom());
          write_and_post(user, mask, mask & ~(N_SUB'(1) << held));
        end
        OP_ZERO:   zero(user);
        OP_ZERO_AND_POST: begin
          wait_post_done(user);
          mask = N_SUB'($urandom());
          for (int unsigned k = 0; k < N_SUB; k++) begin
            if (mask[k]) begin
              write_shadow(user, k);
            end
          end
          wait_slot(1, 6);
          post(user, known_mask(user, mask));
          wait_cycles($urandom_range(6));
          zero(user);
        end
        OP_ZERO_NOW: begin
          // Frame-aligned zero near a frame start, with or without a post
          wait_post_done(user);
          mask = N_SUB'($urandom());
          for (int unsigned k = 0; k < N_SUB; k++) begin
            if (mask[k]) begin
              write_shadow(user, k);
            end
          end
          case ($urandom_range(
              3
          ))
            0: begin
              wait_slot(N_SLOT - 2, N_SLOT - 1);
              post(user, known_mask(user, mask));
              zero_now(user);
            end
            1: begin
              wait_slot(0, 1);
              post_and_zero_now(user, known_mask(user, mask));
            end
            2: begin
              wait_slot(0, 0);
              zero_now(user);
              post(user, known_mask(user, mask));
            end
            default: begin
              post(user, known_mask(user, mask));
              wait_cycles($urandom_range(2 * N_SLOT));
              zero_now(user);
            end
          endcase
        end
        OP_BYPASS: wbank_canc_bypass = N_USER'($urandom()) & N_USER'($urandom());
        OP_AUX_SEL: begin
          // A write alone changes nothing. An adapt reset or an auxiliary switch zeroes and takes
          // it, and a calibration or mask restart takes it and keeps the weights.
          written_sel[user] = ($urandom_range(2) == 0) ? '1 : N_AUX'($urandom());
          case ($urandom_range(
              2
          ))
            0: begin
              zero_now(user);
              solve_sel[user] = written_sel[user];
            end
            1: solve_sel[user] = written_sel[user];
            default: ;
          endcase
        end
        default: begin
          frame_valid = 1'b0;
          wait_cycles($urandom_range(N_SLOT, 3 * N_SLOT));
          gen        = gen + 1'b1;
          resync_tag = next_tag + TIME_W'(HOP * $urandom_range(4));
          resync_req = 1'b1;
        end
      endcase
      wait_cycles($urandom_range(N_SLOT));
      if (round % 50 == 49) begin
        $display("[%s] round %0d: %0d flips, %0d zero requests, %0d errors", NAME, round + 1,
                 flip_count, zero_count, errors);
      end
    end

    // Reset in mid-traffic: every subband zeroed, no post left
    $display("[%s] reset in mid-traffic", NAME);
    wait_post_done(0);
    wbank_canc_bypass = '0;
    rst_n = 1'b0;
    comb_canc_epoch = '0;
    comb_canc_switch = '0;
    wait_cycles(3);
    if (canc_qrd_flip != '0 || canc_wbank_sat != '0) begin
      fail("flip or saturation pulse during reset");
    end
    if (canc_sfb_epoch != '0 || canc_sfb_switch !== '0) begin
      fail("epoch or switch flag not cleared by reset");
    end
    reset_reference();
    solve_sel   = '1;
    written_sel = '1;
    next_tag    = MARK_TAG;
    rst_n       = 1'b1;
    wait_cycles(2 * N_SLOT);
    $display("[%s] write and post beam 0 after reset", NAME);
    write_and_post(0, '1, '1);
    wait_cycles(3 * N_SLOT);

    // Require every case to have happened
    if (clip_count == 0 || plain_count == 0 || flip_count == 0 || split_count == 0 ||
        zero_win_count == 0 || bypass_count == 0 || partial_sel_count == 0 ||
        zero_now_start_count == 0 || zero_meets_post_count == 0 || mixed_sel_count == 0 ||
        unlatched_count == 0) begin
      fail($sformatf(
           "missing case: %0d clipped, %0d unclipped, %0d flips, %0d split lanes",
           clip_count,
           plain_count,
           flip_count,
           split_count
           ));
      fail($sformatf(
           "missing case: %0d zero wins, %0d bypass, %0d partial selection",
           zero_win_count,
           bypass_count,
           partial_sel_count
           ));
      fail($sformatf(
           "missing case: %0d frame-aligned zeros at a frame start, %0d posts meeting a zero",
           zero_now_start_count,
           zero_meets_post_count
           ));
      fail($sformatf(
           "missing case: %0d frames with mixed selections, %0d unlike the written AUX_SEL",
           mixed_sel_count,
           unlatched_count
           ));
    end
    if (!latency_known || compare_count < 1000) begin
      fail($sformatf("only %0d cycles compared", compare_count));
    end
    if (switch_count == 0 || switch_keep_count == 0) begin
      fail($sformatf(
           "only %0d switch frames, %0d keeping the epoch number", switch_count, switch_keep_count
           ));
    end
    $display("[%s] %0d cycles compared, %0d clipped samples, %0d flips, %0d split lanes", NAME,
             compare_count, clip_count, flip_count, split_count);
    $display("[%s] %0d switch frames carried, %0d keeping the epoch number", NAME, switch_count,
             switch_keep_count);
    $display("[%s] %0d zeros applied, %0d zero wins, %0d errors", NAME, zero_count, zero_win_count,
             errors);
    $display("[%s] %0d frame-aligned zero requests, %0d at a frame start, %0d met by a post", NAME,
             zero_now_count, zero_now_start_count, zero_meets_post_count);
    $display(
        "[%s] restarts: %0d adapt resets, %0d switches meeting and %0d missing the selection, %0d calibration or mask",
        NAME, restart_kind_count[KIND_RESET], restart_kind_count[KIND_SWITCH_MEETS],
        restart_kind_count[KIND_SWITCH_MISSES], restart_kind_count[KIND_CHANGE]);
    $display(
        "[%s] %0d frames with weights of two selections, %0d with weights unlike the written AUX_SEL, %0d partial-selection samples",
        NAME, mixed_sel_count, unlatched_count, partial_sel_count);
    errors_o = errors;
    done_o   = 1'b1;
  end

  // Reset values: every subband zeroed, weights unknown, nothing pending
  task automatic reset_reference();
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned k = 0; k < N_SUB; k++) begin
        ref_zero[u][k]         = 1'b1;
        ref_active_known[u][k] = 1'b0;
        ref_shadow_known[u][k] = 1'b0;
        ref_active_sel[u][k]   = '0;
        ref_shadow_sel[u][k]   = '0;
      end
      ref_post_pend[u] = 1'b0;
      ref_zero_pend[u] = 1'b0;
      flip_open[u]     = 1'b0;
    end
    ref_bypass    = '1;
    latency_known = 1'b0;
    mark_sent     = 1'b0;
  endtask

endmodule
