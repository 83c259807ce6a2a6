// Snapshot unit test environment

module tb_snap_env
  import dln_pkg::*;
  import dln_qrd_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    parameter string       NAME   = "large",
    parameter int unsigned SEED   = 1
) (
    input  logic        clk_i,
    input  logic        start_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned N_BEAM = N_USER + N_AUX;
  localparam int unsigned N_PROB = N_USER * N_SUB;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned ROUND = 1024;
  localparam int unsigned FRAMES = 64;
  localparam int unsigned ROUND_W = QRD_PASS_W + QRD_PROB_W;

  // Timing rules of the unit, in port cycles
  localparam int unsigned FIRST_ISSUE = 3;
  localparam int unsigned ISSUE_LAG = 5;
  localparam int unsigned HOLD_LAG = 4;

  localparam int unsigned MAX_PRINT = 25;

  typedef struct {
    bit                                valid;
    bit                                settle;
    dln_cpx_t [N_USER-1:0][N_LANE-1:0] main;
    dln_cpx_t [N_AUX-1:0][N_LANE-1:0]  aux;
    logic [N_BEAM-1:0][N_LANE-1:0]     sat;
  } sample_t;

  // Restart requests by kind
  typedef enum int {
    KIND_RESET,
    KIND_SWITCH,
    KIND_CHANGE,
    N_KIND
  } kind_e;

  typedef struct {
    longint at;
    int     clean_round;
    bit     zero;
    kind_e  kind;
  } event_t;

  // Calibration and mask run as the specification describes it
  typedef struct {
    bit                active;
    bit                started;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] first;
    logic [TIME_W-1:0] restart;
  } run_t;

  // Device under test
  logic                                     rst_n;
  dln_cpx_t       [N_USER-1:0][ N_LANE-1:0] comb_canc_main;
  dln_cpx_t       [ N_AUX-1:0][ N_LANE-1:0] comb_canc_aux;
  logic           [N_BEAM-1:0][ N_LANE-1:0] comb_canc_sat;
  dln_side_t                                comb_canc_side;
  logic           [ N_AUX-1:0]              comb_snap_aux_changed;
  dln_change_t                              wbank_snap_change;
  logic           [N_USER-1:0][SHIFT_W-1:0] wbank_snap_input_shift;
  logic           [N_USER-1:0][  N_AUX-1:0] wbank_snap_aux_sel;
  logic           [N_USER-1:0]              wbank_snap_reset;
  dln_qrd_issue_t                           snap_qrd_issue;
  logic           [N_USER-1:0]              snap_qrd_reset;
  logic           [N_USER-1:0]              snap_top_keep;
  logic           [N_USER-1:0]              snap_wbank_skip;

  dln_snap #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .comb_canc_main        (comb_canc_main),
      .comb_canc_aux         (comb_canc_aux),
      .comb_canc_sat         (comb_canc_sat),
      .comb_canc_side        (comb_canc_side),
      .comb_snap_aux_changed (comb_snap_aux_changed),
      .wbank_snap_input_shift(wbank_snap_input_shift),
      .wbank_snap_aux_sel    (wbank_snap_aux_sel),
      .wbank_snap_reset      (wbank_snap_reset),
      .wbank_snap_change     (wbank_snap_change),
      .snap_qrd_issue        (snap_qrd_issue),
      .snap_qrd_reset        (snap_qrd_reset),
      .snap_top_keep         (snap_top_keep),
      .snap_wbank_skip       (snap_wbank_skip)
  );

  // Model: beamformer samples by (round, frame, slot) and round starts in port cycles
  sample_t samples[longint];
  int slot_frames[longint];
  longint round_start[int];
  bit tone_round[int];
  event_t pending[N_USER][$];
  int ready_round;

  // Generator state
  longint t;
  bit in_reset = 1'b1;
  int unsigned reset_left = 0;
  event cycle_done;
  bit started;
  int cur_round;
  int cur_frame;
  int slot;
  int frame_len;
  bit frame_valid;
  int trunc_left;
  logic [TIME_W-1:0] frame_tag;
  logic [GEN_W-1:0] frame_gen;
  bit frame_settle;
  bit change_restart_now;
  bit release_pending;
  logic [TIME_W-1:0] release_tag;
  run_t run;
  run_t last_run;
  bit change_pending;
  logic [TIME_W-1:0] change_time;
  logic [GEN_W-1:0] change_gen;

  // Scenario knobs
  int unsigned sat_rate;
  int unsigned invalid_rate;
  int unsigned reset_period;
  int unsigned switch_period;
  int unsigned config_period;
  int unsigned shift_max;
  bit full_select;
  bit allow_empty_select;
  bit tone_on;
  bit tone_pending_on;
  bit tone_pending_off;
  bit [N_USER-1:0] fire_before;
  bit [N_USER-1:0] fire_at;
  bit [N_USER-1:0] fire_after;
  bit switch_next_round;
  bit [N_USER-1:0] fire_after_pending;
  bit config_pending;
  int collide_offset[N_USER];
  longint collide_at[N_USER];
  logic [N_USER-1:0][SHIFT_W-1:0] next_shift;
  logic [N_USER-1:0][N_AUX-1:0] next_sel;

  // Config as driven in the previous cycle, which the unit applies at the port
  logic [N_USER-1:0][SHIFT_W-1:0] shift_prev;
  logic [N_USER-1:0][N_AUX-1:0] sel_prev;

  // Selection and input shift each beam took at its last restart pulse
  logic [N_USER-1:0][N_AUX-1:0] sel_taken;
  logic [N_USER-1:0][SHIFT_W-1:0] shift_taken;

  // Auxiliary switch with a given change mask at the next frame start
  bit switch_pending;
  logic [N_AUX-1:0] switch_mask;

  // Selection writes aimed at a beam's restart pulse, and fill frames of a re-sync
  int sel_offset[N_USER];
  longint sel_write_at[N_USER];
  bit fill_on;
  logic [N_USER-1:0] reset_prev;
  logic [N_USER-1:0] keep_prev;

  // Results
  int unsigned errors;
  int unsigned checked;
  int unsigned matched;
  int unsigned skipped;
  int unsigned held;
  int unsigned missing;
  int unsigned ambiguous;
  int unsigned restarts;
  int unsigned events;
  int unsigned switches;
  int unsigned sat_skips;
  int unsigned invalid_skips;
  int unsigned unselected_sat;
  int unsigned settle_frames;
  int unsigned settle_skips;
  int unsigned changes;
  int unsigned change_extends;
  int unsigned change_drops;
  int unsigned foreign_hits;
  int unsigned change_restarts;
  int unsigned keep_restarts[N_USER];
  int unsigned zero_restarts[N_USER];
  int unsigned partial_switches;
  int unsigned stale_issues;
  int unsigned stale_shift_issues;
  int unsigned latch_new[N_KIND];
  int unsigned switch_misses;
  int unsigned switch_stale_hits;
  int unsigned change_misses;
  int unsigned change_stale_hits;
  int unsigned pulse_writes;
  int unsigned fill_ends;
  int unsigned bound_merges;
  int unsigned bound_splits;
  int unsigned frame_hist[FRAMES];
  int chosen[N_PROB][int];
  real tone_mag[N_PROB][$];
  int tone_frames[N_PROB][$];

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_PRINT) begin
      $display("[%s] ERROR cycle %0d: %s", NAME, t, message);
    end
  endfunction

  function automatic longint sample_key(input int round, input int frame, input int slot_index);
    return (longint'(round) * FRAMES + frame) * N_SLOT + slot_index;
  endfunction

  function automatic longint slot_key(input int round, input int slot_index);
    return longint'(round) * N_SLOT + slot_index;
  endfunction

  function automatic int unsigned bitrev4(input int unsigned value);
    return {value[0], value[1], value[2], value[3]};
  endfunction

  // Right shift with round half up, as the solver input is specified
  function automatic int scale_ref(input int value, input int shift);
    if (shift == 0) begin
      return value;
    end
    return (value + (1 << (shift - 1))) >>> shift;
  endfunction

  function automatic dln_cpx_t scale_cpx(input dln_cpx_t value, input int shift);
    dln_cpx_t result;
    int re;
    int im;
    re = scale_ref(int'(value.re), shift);
    im = scale_ref(int'(value.im), shift);
    result.re = 16'(re);
    result.im = 16'(im);
    return result;
  endfunction

  function automatic logic signed [15:0] random_part();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    case (pick)
      0: return 16'sh7fff;
      1: return -16'sh8000;
      2: return 16'(int'($urandom_range(0, 7)) - 4);
      default: return 16'($urandom);
    endcase
  endfunction

  function automatic dln_cpx_t random_cpx();
    dln_cpx_t value;
    value.re = random_part();
    value.im = random_part();
    return value;
  endfunction

  // Two tones whose phase difference advances three turns per round of 64 frames
  function automatic dln_cpx_t tone_cpx(input int round, input int frame, input int lane,
                                        input int slot_index);
    real pi;
    real m;
    real first;
    real second;
    dln_cpx_t value;
    pi = 3.14159265358979;
    m = real'(round * FRAMES + frame);
    first = 2.0 * pi * (0.1234 * m + 0.05 * slot_index + 0.3 * lane);
    second = first + 2.0 * pi * (3.0 * m / FRAMES + 0.17 * slot_index);
    value.re = 16'($rtoi(9000.0 * ($cos(first) + $cos(second))));
    value.im = 16'($rtoi(9000.0 * ($sin(first) + $sin(second))));
    return value;
  endfunction

  function automatic logic [N_AUX-1:0] random_select();
    logic [N_AUX-1:0] value;
    if (full_select) begin
      return '1;
    end
    value = N_AUX'($urandom);
    if (allow_empty_select && $urandom_range(0, 3) == 0) begin
      value = '0;
    end
    if (value == '0 && !allow_empty_select) begin
      value[$urandom_range(0, N_AUX-1)] = 1'b1;
    end
    return value;
  endfunction

  // Clear the model at a unit reset
  function automatic void model_clear();
    samples.delete();
    slot_frames.delete();
    round_start.delete();
    tone_round.delete();
    for (int u = 0; u < N_USER; u++) begin
      pending[u].delete();
    end
    ready_round = -1;
    started = 1'b0;
    cur_round = -1;
    cur_frame = FRAMES - 1;
    trunc_left = 0;
    reset_prev = '0;
    keep_prev = '0;
    run = '{default: '0};
    last_run = '{default: '0};
    sel_taken = '0;
    shift_taken = '0;
    switch_pending = 1'b0;
    change_pending = 1'b0;
    release_pending = 1'b0;
    frame_settle = 1'b0;
  endfunction

  // Compare the outputs of cycle t with the rules
  function automatic void check_outputs();
    logic [ROUND_W-1:0] expect_slot;
    bit first_of_beam;
    int problem;
    int beam;
    int subband;
    int lane;
    int slot_index;
    int round;
    bit hold;
    bit restart;
    bit counted_skip;
    bit [N_USER-1:0] restart_expect;
    bit [N_USER-1:0] keep_expect;
    bit settle_all;
    bit settle_any;
    int last;
    int match_count;
    int match_frame;
    bit match_clean;
    bit match_bad;
    int shift;
    logic [N_AUX-1:0] sel;
    bit [N_KIND-1:0] served;

    restart_expect = '0;
    keep_expect    = '0;
    counted_skip   = 1'b0;
    settle_all     = 1'b1;
    settle_any     = 1'b0;

    // Schedule
    if (t < FIRST_ISSUE) begin
      if (snap_qrd_issue.valid) begin
        fail("issue valid before the pipeline filled");
      end
    end else begin
      expect_slot = ROUND_W'(t);
      if ({snap_qrd_issue.pass, snap_qrd_issue.problem} != expect_slot) begin
        fail($sformatf(
             "issue slot %0d, expected %0d",
             {
               snap_qrd_issue.pass, snap_qrd_issue.problem
             },
             expect_slot
             ));
      end
      if (snap_qrd_issue.valid != (int'(snap_qrd_issue.problem) < N_PROB)) begin
        fail($sformatf("valid %0d for problem %0d", snap_qrd_issue.valid, snap_qrd_issue.problem));
      end
    end

    if (snap_qrd_issue.skip && !(snap_qrd_issue.valid && snap_qrd_issue.pass == '0)) begin
      fail("skip outside a pass-0 issue");
    end

    // Round whose snapshots this cycle's reads see
    while (round_start.exists(
        ready_round + 2
    ) && round_start[ready_round+2] + longint'(ISSUE_LAG) <= t) begin
      ready_round++;
    end

    if (snap_qrd_issue.valid && snap_qrd_issue.pass == '0) begin
      problem = int'(snap_qrd_issue.problem);
      beam = problem / N_SUB;
      subband = problem % N_SUB;
      lane = subband / N_SLOT;
      slot_index = int'(bitrev4(subband % N_SLOT));
      round = ready_round;
      first_of_beam = (subband == 0);
      checked++;

      // Requests old enough to reach this issue
      last = -1;
      foreach (pending[beam][i]) begin
        if (pending[beam][i].at + longint'(HOLD_LAG) <= t) begin
          last = i;
        end
      end
      hold = (last >= 0);
      restart = 1'b0;
      if (hold && first_of_beam && pending[beam][last].clean_round >= 0 &&
          round >= pending[beam][last].clean_round) begin
        restart = 1'b1;
        hold = 1'b0;
        restart_expect[beam] = 1'b1;
        keep_expect[beam] = 1'b1;
        served = '0;
        for (int i = 0; i <= last; i++) begin
          event_t done_event;
          done_event = pending[beam].pop_front();
          if (done_event.zero) begin
            keep_expect[beam] = 1'b0;
          end
          served[done_event.kind] = 1'b1;
        end
        if (keep_expect[beam]) begin
          keep_restarts[beam]++;
        end else begin
          zero_restarts[beam]++;
        end

        // The restart takes AUX_SEL and INPUT_SHIFT as they are in the cycle of its pulse
        if (sel_prev[beam] != sel_taken[beam] && shift_prev[beam] != shift_taken[beam]) begin
          for (int k = 0; k < N_KIND; k++) begin
            latch_new[k] += served[k];
          end
        end
        sel_taken[beam]   = sel_prev[beam];
        shift_taken[beam] = shift_prev[beam];
      end
      sel   = sel_taken[beam];
      shift = int'(shift_taken[beam]);
      if (!hold && sel != sel_prev[beam]) begin
        stale_issues++;
      end
      if (!hold && shift_taken[beam] != shift_prev[beam]) begin
        stale_shift_issues++;
      end

      for (int a = N_AUX; a < MAX_AUX; a++) begin
        if (snap_qrd_issue.aux[a] != '0) begin
          fail($sformatf("absent auxiliary %0d not zero", a));
        end
      end

      if (hold) begin
        held++;
        if (!snap_qrd_issue.skip) begin
          fail($sformatf("problem %0d issued while its beam waits for a restart", problem));
        end
      end else if (round < 0) begin
        missing++;
        if (!snap_qrd_issue.skip) begin
          fail($sformatf("problem %0d issued before any round was captured", problem));
        end
      end else begin
        // Find the frames of the round whose samples give this snapshot
        match_count = 0;
        match_frame = -1;
        match_clean = 1'b0;
        match_bad   = 1'b0;
        for (int f = 0; f < FRAMES; f++) begin
          longint key;
          sample_t s;
          bit same;
          bit bad;
          key = sample_key(round, f, slot_index);
          if (!samples.exists(key)) begin
            continue;
          end
          s = samples[key];
          same = (scale_cpx(s.main[beam][lane], shift) == snap_qrd_issue.main);
          for (int a = 0; a < N_AUX; a++) begin
            dln_cpx_t want;
            want = sel[a] ? scale_cpx(s.aux[a][lane], shift) : '0;
            same &= (want == snap_qrd_issue.aux[a]);
          end
          if (!same) begin
            continue;
          end
          bad = !s.valid || s.settle || s.sat[beam][lane];
          for (int a = 0; a < N_AUX; a++) begin
            bad |= sel[a] && s.sat[N_USER+a][lane];
          end
          match_count++;
          settle_all &= s.settle;
          settle_any |= s.settle;
          match_frame = f;
          match_clean |= !bad;
          match_bad |= bad;
        end

        if (match_count > 1) begin
          ambiguous++;
        end else if (match_count == 1) begin
          sample_t s;
          s = samples[sample_key(round, match_frame, slot_index)];
          for (int a = 0; a < N_AUX; a++) begin
            if (!sel[a] && s.sat[N_USER+a][lane] && match_clean) begin
              unselected_sat++;
              break;
            end
          end
          matched++;
          chosen[problem][round] = match_frame;
          frame_hist[match_frame]++;
        end

        if (!snap_qrd_issue.skip) begin
          if (!match_clean) begin
            fail($sformatf(
                 "problem %0d: snapshot matches no clean frame of round %0d (%0d bad)",
                 problem,
                 round,
                 match_count
                 ));
          end else if (match_count == 1 && tone_round.exists(round) && beam == 0) begin
            tone_mag[problem].push_back(
                $sqrt(real'(snap_qrd_issue.main.re) ** 2 + real'(snap_qrd_issue.main.im) ** 2));
            tone_frames[problem].push_back(match_frame);
          end
        end else if (match_count == 0) begin
          missing++;
          if (slot_frames.exists(
                  slot_key(round, slot_index)
              ) && slot_frames[slot_key(
                  round, slot_index
              )] == FRAMES) begin
            fail($sformatf("problem %0d: skip without a cause in round %0d", problem, round));
          end
        end else begin
          if (!match_bad) begin
            fail($sformatf("problem %0d: skip of a clean frame in round %0d", problem, round));
          end
          if (match_count == 1) begin
            sample_t s;
            s = samples[sample_key(round, match_frame, slot_index)];
            if (s.settle) begin
              settle_skips++;
            end else if (!s.valid) begin
              invalid_skips++;
            end else begin
              sat_skips++;
            end
          end
        end
      end

      if (snap_qrd_issue.skip) begin
        skipped++;
      end
      counted_skip = snap_qrd_issue.skip && !hold && !(match_count > 0 && settle_all);
      if (restart) begin
        restarts++;
      end
    end

    // Restart pulse one cycle before the beam's first issue, with the keep flag when no request
    // it serves zeroes the canceller. Skip count with every skip that is not a hold or a
    // settling snapshot; a snapshot that matches settling and other frames is not judged.
    for (int u = 0; u < N_USER; u++) begin
      if (reset_prev[u] != restart_expect[u]) begin
        fail($sformatf(
             "beam %0d restart pulse %0d, expected %0d", u, reset_prev[u], restart_expect[u]));
      end
      if (keep_prev[u] != keep_expect[u]) begin
        fail($sformatf("beam %0d keep flag %0d, expected %0d", u, keep_prev[u], keep_expect[u]));
      end
      if (!(settle_any && !settle_all) &&
          snap_wbank_skip[u] != (counted_skip && int'(snap_qrd_issue.problem) / N_SUB == u)) begin
        fail($sformatf("beam %0d skip count pulse wrong", u));
      end
    end
    reset_prev = snap_qrd_reset;
    keep_prev  = snap_top_keep;
  endfunction

  // Log a restart request of a beam in this cycle
  function automatic void add_event(input int beam, input bit zero, input kind_e kind);
    event_t request;
    request.at = t;
    request.clean_round = -1;
    request.zero = zero;
    request.kind = kind;
    pending[beam].push_back(request);
    events++;
  endfunction

  // Drive the inputs of cycle t and record them
  function automatic void drive_inputs();
    sample_t s;
    bit frame_start;

    // Slot stream, with frames cut short while a phase change is pending
    if (t == 0) begin
      slot = $urandom_range(0, N_SLOT - 1);
      frame_len = N_SLOT;
      frame_valid = ($urandom_range(0, 3) != 0);
      frame_tag = {$urandom, $urandom} & 64'h3FFF_FFFF_FFFF_FFF0;
      frame_gen = GEN_W'($urandom);
    end else if (slot >= frame_len - 1) begin
      slot = 0;
    end else begin
      slot++;
    end
    frame_start = (slot == 0);

    // Frame tags count up by one frame, and a release starts a new generation
    if (frame_start && t != 0) begin
      if (release_pending) begin
        frame_tag = release_tag;
        frame_gen = frame_gen + 1'b1;
        release_pending = 1'b0;
        fill_on = 1'b0;
      end else begin
        frame_tag = frame_tag + TIME_W'(HOP);
      end
    end

    if (frame_start) begin
      if (trunc_left > 0) begin
        int cut;
        cut = (trunc_left > N_SLOT - 1) ? N_SLOT - 1 : trunc_left;
        frame_len = N_SLOT - cut;
        trunc_left -= cut;
        frame_valid = 1'b0;
      end else begin
        frame_len   = N_SLOT;
        frame_valid = !fill_on && ($urandom_range(0, 63) >= invalid_rate);
      end
      if (!started) begin
        started = 1'b1;
        cur_round = 0;
        cur_frame = 0;
        round_start[0] = t;
      end else if (cur_frame == FRAMES - 1) begin
        cur_round++;
        cur_frame = 0;
        round_start[cur_round] = t;
      end else begin
        cur_frame++;
      end
      if (cur_frame == 0) begin
        if (tone_pending_on) begin
          tone_on = 1'b1;
          tone_pending_on = 1'b0;
        end
        if (tone_pending_off) begin
          tone_on = 1'b0;
          tone_pending_off = 1'b0;
        end
        if (tone_on) begin
          tone_round[cur_round] = 1'b1;
        end
        for (int f = 0; f < FRAMES; f++) begin
          for (int s_index = 0; s_index < N_SLOT; s_index++) begin
            samples.delete(sample_key(cur_round - 4, f, s_index));
          end
        end
      end
    end

    // Judge the frame against the run. An invalid restart frame ends the run without a restart.
    change_restart_now = 1'b0;
    if (frame_start) begin
      frame_settle = 1'b0;
      if (run.active && frame_gen == run.gen && frame_tag == run.restart) begin
        run.active = 1'b0;
        if (frame_valid) begin
          change_restarts++;
          change_restart_now = 1'b1;
        end else begin
          fill_ends++;
        end
      end else if (run.active && frame_gen == run.gen && (run.started || frame_tag == run.first))
      begin
        run.started  = 1'b1;
        frame_settle = 1'b1;
        settle_frames++;
      end else if (run.active && run.started && frame_gen != run.gen) begin
        run.active = 1'b0;
        change_drops++;
      end
      if (last_run.active && frame_gen != last_run.gen &&
          (frame_tag == last_run.restart || frame_tag == last_run.first)) begin
        foreign_hits++;
      end
    end

    // Take a calibration or mask switch, two frames or more before its frame, after the frame
    // that starts in its cycle. A switch of the run's generation moves the restart, any other
    // opens a new run.
    wbank_snap_change = '0;
    if (change_pending) begin
      wbank_snap_change = '{valid: 1'b1, gen: change_gen, time_at: change_time};
      change_pending = 1'b0;
      changes++;
      if (run.active && run.gen == change_gen) begin
        run.restart = change_time + TIME_W'(HOP * 15);
        change_extends++;
      end else begin
        run = '{
            active: 1'b1,
            started: 1'b0,
            gen: change_gen,
            first: change_time,
            restart: change_time + TIME_W'(HOP * 15)
        };
      end
      last_run = run;
    end

    // Configuration, from the scenario or at random
    if (config_pending) begin
      wbank_snap_input_shift = next_shift;
      wbank_snap_aux_sel = next_sel;
      config_pending = 1'b0;
    end
    for (int u = 0; u < N_USER; u++) begin
      if ($urandom_range(0, config_period - 1) == 0) begin
        wbank_snap_input_shift[u] = SHIFT_W'($urandom_range(0, shift_max));
        wbank_snap_aux_sel[u] = random_select();
      end
      if (sel_write_at[u] == t) begin
        wbank_snap_aux_sel[u] = wbank_snap_aux_sel[u] ^ N_AUX'($urandom_range(1, (1 << N_AUX) - 1));
        sel_write_at[u] = -1;
        pulse_writes++;
      end
    end

    // Samples
    s.valid  = frame_valid;
    s.settle = frame_settle;
    for (int u = 0; u < N_USER; u++) begin
      for (int l = 0; l < N_LANE; l++) begin
        s.main[u][l] = (tone_on && u == 0 && started) ? tone_cpx(cur_round, cur_frame, l, slot) :
            random_cpx();
      end
    end
    for (int a = 0; a < N_AUX; a++) begin
      for (int l = 0; l < N_LANE; l++) begin
        s.aux[a][l] = random_cpx();
      end
    end
    for (int b = 0; b < N_BEAM; b++) begin
      for (int l = 0; l < N_LANE; l++) begin
        s.sat[b][l] = ($urandom_range(0, 1023) < sat_rate);
      end
    end
    comb_canc_main = s.main;
    comb_canc_aux = s.aux;
    comb_canc_sat = s.sat;
    comb_canc_side.valid = frame_valid;
    comb_canc_side.gen = frame_gen;
    comb_canc_side.tag = frame_tag;
    comb_canc_side.slot = SLOT_W'(slot);
    if (started) begin
      samples[sample_key(cur_round, cur_frame, slot)] = s;
      if (!slot_frames.exists(slot_key(cur_round, slot))) begin
        slot_frames[slot_key(cur_round, slot)] = 0;
      end
      slot_frames[slot_key(cur_round, slot)]++;
    end

    // Aim a second request near the restart the model predicts for a beam
    if (frame_start && cur_frame == 0) begin
      for (int u = 0; u < N_USER; u++) begin
        if (collide_offset[u] != 0 && pending[u].size() == 1 &&
            pending[u][0].clean_round == cur_round - 1) begin
          longint first;
          first = t + ISSUE_LAG;
          first += (longint'(u * N_SUB) - first % ROUND + ROUND) % ROUND;
          collide_at[u] = first + collide_offset[u];
          collide_offset[u] = 0;
        end
      end
    end

    // Aim a selection write at a beam's restart pulse, which comes one cycle before its issue
    if (frame_start && cur_frame == 0) begin
      for (int u = 0; u < N_USER; u++) begin
        if (sel_offset[u] != 0 && pending[u].size() == 1 &&
            pending[u][0].clean_round == cur_round - 1) begin
          longint first;
          first = t + ISSUE_LAG;
          first += (longint'(u * N_SUB) - first % ROUND + ROUND) % ROUND;
          sel_write_at[u] = first - 1 + sel_offset[u] - 2;
          sel_offset[u]   = 0;
        end
      end
    end

    // Reset requests: random, aimed around a round start, and aimed at a restart
    wbank_snap_reset = '0;
    for (int u = 0; u < N_USER; u++) begin
      if (collide_at[u] == t) begin
        wbank_snap_reset[u] = 1'b1;
        collide_at[u] = -1;
      end
    end
    for (int u = 0; u < N_USER; u++) begin
      if (reset_period != 0 && $urandom_range(0, reset_period - 1) == 0) begin
        wbank_snap_reset[u] = 1'b1;
      end
    end
    if (started && cur_frame == FRAMES - 1 && slot == N_SLOT - 1 && frame_len == N_SLOT) begin
      wbank_snap_reset |= fire_before;
      fire_before = '0;
    end
    if (frame_start && cur_frame == 0) begin
      wbank_snap_reset |= fire_at;
      fire_at = '0;
      fire_after_pending = fire_after;
      fire_after = '0;
    end else if (fire_after_pending != '0) begin
      wbank_snap_reset |= fire_after_pending;
      fire_after_pending = '0;
    end
    if (t == 0) begin
      wbank_snap_reset[0] = 1'b1;
    end

    // Auxiliary switches arrive with slot 0 of the frame that uses the new set, with a change
    // mask that is all ones, empty or random
    comb_snap_aux_changed = '0;
    if (frame_start) begin
      if (switch_pending) begin
        comb_snap_aux_changed = switch_mask;
        switch_pending = 1'b0;
        switches++;
        if (comb_snap_aux_changed != '1) begin
          partial_switches++;
        end
      end else if (switch_next_round && cur_frame == 0) begin
        comb_snap_aux_changed = '1;
        switch_next_round = 1'b0;
        switches++;
      end else if (switch_period != 0 && $urandom_range(0, switch_period - 1) == 0) begin
        case ($urandom_range(
            0, 3
        ))
          0: comb_snap_aux_changed = '1;
          1: comb_snap_aux_changed = N_AUX'(1) << $urandom_range(0, N_AUX - 1);
          default: comb_snap_aux_changed = N_AUX'($urandom);
        endcase
        if (comb_snap_aux_changed == '0) begin
          comb_snap_aux_changed[0] = 1'b1;
        end
        switches++;
        if (comb_snap_aux_changed != '1) begin
          partial_switches++;
        end
      end
    end

    // Every reset request and every switch that changes an auxiliary beam of the selection taken
    // at the beam's last restart restarts and zeroes. The restart frame of a calibration or mask
    // run restarts every beam whose taken selection is not empty, without zeroing. AUX_SEL as
    // written since that restart decides nothing.
    for (int u = 0; u < N_USER; u++) begin
      bit meets_taken;
      bit meets_written;
      meets_taken   = (comb_snap_aux_changed & sel_taken[u]) != '0;
      meets_written = (comb_snap_aux_changed & wbank_snap_aux_sel[u]) != '0;
      switch_misses += (meets_written && !meets_taken);
      switch_stale_hits += (meets_taken && !meets_written);
      if (change_restart_now) begin
        change_misses += (sel_taken[u] == '0 && wbank_snap_aux_sel[u] != '0);
        change_stale_hits += (sel_taken[u] != '0 && wbank_snap_aux_sel[u] == '0);
      end
      if (wbank_snap_reset[u]) begin
        add_event(u, 1'b1, KIND_RESET);
      end else if (meets_taken) begin
        add_event(u, 1'b1, KIND_SWITCH);
      end else if (change_restart_now && sel_taken[u] != '0) begin
        add_event(u, 1'b0, KIND_CHANGE);
      end
    end

    // The first frame starting at or after a request fixes its clean round
    if (frame_start) begin
      for (int u = 0; u < N_USER; u++) begin
        foreach (pending[u][i]) begin
          if (pending[u][i].clean_round < 0 && pending[u][i].at <= t) begin
            pending[u][i].clean_round = (cur_frame == 0) ? cur_round : cur_round + 1;
          end
        end
      end
    end

    shift_prev = wbank_snap_input_shift;
    sel_prev   = wbank_snap_aux_sel;
  endfunction

  // Check the outputs, then drive the next inputs. The model runs in this one process and the
  // scenario only waits for it, because Verilator would copy the model into every wait.
  always @(negedge clk_i) begin
    if (reset_left > 1) begin
      rst_n = 1'b0;
      in_reset = 1'b1;
      reset_left--;
    end else begin
      // Release the unit in cycle 0
      if (reset_left == 1) begin
        model_clear();
        rst_n = 1'b1;
        in_reset = 1'b0;
        reset_left = 0;
        t = 0;
        shift_prev = wbank_snap_input_shift;
        sel_prev = wbank_snap_aux_sel;
      end

      if (!in_reset) begin
        check_outputs();
        drive_inputs();
        t++;
      end
    end
    ->cycle_done;
  end

  task automatic step();
    @(cycle_done);
  endtask

  task automatic run_cycles(input int unsigned count);
    repeat (count) step();
  endtask

  task automatic run_rounds(input int unsigned count);
    run_cycles(count * ROUND);
  endtask

  // Reset the unit from the next cycle on, and release it after the given number of cycles
  task automatic unit_reset(input int unsigned cycles);
    reset_left = cycles + 1;
    while (reset_left != 0) begin
      step();
    end
  endtask

  // Move the capture rounds so that they start at the given cycle of the issue round
  task automatic set_phase(input int unsigned phase);
    longint next_start;
    int shorten;
    while (!started || cur_frame == FRAMES - 1) begin
      step();
    end
    next_start = round_start[cur_round] + ROUND;
    shorten = int'((next_start - longint'(phase) + 4 * ROUND) % ROUND);
    trunc_left = shorten;
    while (trunc_left > 0) begin
      step();
    end
    step();
    while (cur_frame != 0 || slot != 0) begin
      step();
    end
    if (round_start[cur_round] % ROUND != phase) begin
      fail($sformatf("phase %0d not reached (%0d)", phase, round_start[cur_round] % ROUND));
    end
  endtask

  // Step to the third slot of a full frame, so that a switch lands well inside a frame
  task automatic to_mid_frame();
    step();
    while (slot != 2 || frame_len != N_SLOT) begin
      step();
    end
  endtask

  // Report a calibration or mask switch at the frame the given number of frames ahead
  task automatic change_ahead(input int unsigned frames, output logic [TIME_W-1:0] time_at);
    to_mid_frame();
    time_at = frame_tag + TIME_W'(HOP * frames);
    change_time = time_at;
    change_gen = frame_gen;
    change_pending = 1'b1;
    step();
  endtask

  // Step until a frame of the current generation with at least the given tag starts
  task automatic to_frame(input logic [TIME_W-1:0] tag);
    step();
    while (slot != 0 || frame_tag < tag) begin
      step();
    end
  endtask

  // Start a new generation at the next frame start, with the given first tag
  task automatic release_with(input logic [TIME_W-1:0] tag);
    release_tag = tag;
    release_pending = 1'b1;
    step();
    while (release_pending) begin
      step();
    end
  endtask

  function automatic void set_knobs(input int unsigned sat, input int unsigned invalid,
                                    input int unsigned resets, input int unsigned switch_every,
                                    input int unsigned shifts);
    sat_rate = sat;
    invalid_rate = invalid;
    reset_period = resets;
    switch_period = switch_every;
    shift_max = shifts;
  endfunction

  function automatic void report(input string phase);
    $display("[%s] %s: %0d issues, %0d matched, %0d skips, %0d held, %0d restarts, %0d errors",
             NAME, phase, checked, matched, skipped, held, restarts, errors);
  endfunction

  // Spread of the chosen frames, and the two-tone case
  function automatic void check_statistics();
    int unsigned total;
    int unsigned low;
    int unsigned high;
    int unsigned pairs;
    int unsigned repeats;
    int unsigned tone_problems;

    total = 0;
    foreach (frame_hist[f]) begin
      total += frame_hist[f];
    end
    low  = total;
    high = 0;
    foreach (frame_hist[f]) begin
      low  = (frame_hist[f] < low) ? frame_hist[f] : low;
      high = (frame_hist[f] > high) ? frame_hist[f] : high;
    end
    $display("[%s] chosen frames: %0d identified, %0d to %0d per frame, mean %0d", NAME, total,
             low, high, total / FRAMES);
    if (total < 50 * FRAMES || low * 2 < total / FRAMES || high > 2 * total / FRAMES) begin
      fail("chosen frames are not spread over the round");
    end

    // Rounds must not repeat a problem's frame
    pairs   = 0;
    repeats = 0;
    for (int p = 0; p < N_PROB; p++) begin
      foreach (chosen[p][r]) begin
        if (chosen[p].exists(r + 1)) begin
          pairs++;
          repeats += (chosen[p][r] == chosen[p][r+1]) ? 1 : 0;
        end
      end
    end
    $display("[%s] consecutive rounds of one problem: %0d pairs, %0d with the same frame", NAME,
             pairs, repeats);
    if (pairs < 1000 || repeats * 16 > pairs) begin
      fail("chosen frames repeat between rounds");
    end

    // Problems of one beam spread their frames within a round
    for (int u = 0; u < N_USER; u++) begin
      foreach (chosen[u*N_SUB][r]) begin
        int seen  [int];
        int count;
        count = 0;
        for (int k = 0; k < N_SUB; k++) begin
          if (chosen[u*N_SUB+k].exists(r)) begin
            seen[chosen[u*N_SUB+k][r]] = 1;
            count++;
          end
        end
        if (count >= N_SUB / 2 && seen.num() * 2 < count) begin
          fail($sformatf(
               "beam %0d round %0d: %0d problems share %0d frames", u, r, count, seen.num()));
        end
      end
    end

    // Two tones 3 turns apart per round must not look like one
    tone_problems = 0;
    for (int p = 0; p < N_SUB; p++) begin
      real lowest;
      real highest;
      int  phases  [int];
      if (tone_mag[p].size() < 8) begin
        continue;
      end
      tone_problems++;
      lowest  = 1.0e9;
      highest = 0.0;
      foreach (tone_mag[p][i]) begin
        lowest = (tone_mag[p][i] < lowest) ? tone_mag[p][i] : lowest;
        highest = (tone_mag[p][i] > highest) ? tone_mag[p][i] : highest;
        phases[(3*tone_frames[p][i])%FRAMES] = 1;
      end
      if (highest - lowest < 4500.0 || phases.num() < 4) begin
        fail($sformatf(
             "problem %0d: two-tone snapshots %0.0f to %0.0f over %0d phases",
             p,
             lowest,
             highest,
             phases.num()
             ));
      end
    end
    $display("[%s] two-tone case: %0d problems with at least 8 snapshots", NAME, tone_problems);
    if (tone_problems < N_SUB / 2) begin
      fail("two-tone case produced too few snapshots");
    end
  endfunction

  // Scenario
  initial begin
    int unsigned phases[$];
    int unsigned seed_offset;
    logic [N_AUX-1:0] low_half;
    logic [N_AUX-1:0] high_half;
    logic [TIME_W-1:0] restart_at;
    done_o = 1'b0;
    errors = 0;
    rst_n = 1'b0;
    t = 0;
    comb_canc_main = '0;
    comb_canc_aux = '0;
    comb_canc_sat = '0;
    comb_canc_side = '0;
    comb_snap_aux_changed = '0;
    wbank_snap_change = '0;
    frame_tag = '0;
    frame_gen = '0;
    wbank_snap_reset = '0;

    // Wait for the other build, and seed the random generator only then
    wait (start_i === 1'b1);
    if (!$value$plusargs("SEED=%d", seed_offset)) begin
      seed_offset = 0;
    end
    void'($urandom(SEED + seed_offset));
    config_period = 2000;
    full_select = 1'b0;
    allow_empty_select = 1'b0;
    tone_on = 1'b0;
    tone_pending_on = 1'b0;
    tone_pending_off = 1'b0;
    fire_before = '0;
    fire_at = '0;
    fire_after = '0;
    fire_after_pending = '0;
    switch_next_round = 1'b0;
    config_pending = 1'b0;
    for (int u = 0; u < N_USER; u++) begin
      collide_offset[u] = 0;
      collide_at[u] = -1;
      sel_offset[u] = 0;
      sel_write_at[u] = -1;
    end
    fill_on = 1'b0;
    set_knobs(0, 0, 0, 0, 4);
    for (int u = 0; u < N_USER; u++) begin
      wbank_snap_input_shift[u] = SHIFT_W'($urandom_range(0, 4));
      wbank_snap_aux_sel[u] = random_select();
    end
    model_clear();

    $display("[%s] reset, beam 0 reset request in the first cycle", NAME);
    unit_reset(5);

    $display("[%s] clean traffic, every beam restarted onto its settings", NAME);
    fire_at = '1;
    run_rounds(6);
    report("clean traffic");

    $display("[%s] saturated samples and invalid frames", NAME);
    set_knobs(24, 8, 0, 0, 4);
    run_rounds(8);
    report("skip rules");

    $display("[%s] input shift up to 15, every auxiliary selected, taken at resets", NAME);
    full_select   = 1'b1;
    config_period = 300;
    set_knobs(0, 0, 0, 0, 15);
    for (int i = 0; i < 5; i++) begin
      for (int u = 0; u < N_USER; u++) begin
        next_shift[u] = SHIFT_W'($urandom_range(0, 15));
      end
      next_sel = '1;
      config_pending = 1'b1;
      fire_at = '1;
      run_rounds(3);
    end
    full_select   = 1'b0;
    config_period = 2000;
    report("input shift");

    $display("[%s] beam resets and auxiliary switches, some selections empty", NAME);
    allow_empty_select = 1'b1;
    config_period = 700;
    set_knobs(4, 2, 3000, 60, 4);
    run_rounds(12);
    report("random resets");

    $display("[%s] requests one cycle before, at and after a round start", NAME);
    set_knobs(0, 0, 0, 0, 4);
    for (int u = 0; u < N_USER; u++) begin
      fire_before = '0;
      fire_at = '0;
      fire_after = '0;
      fire_before[u] = 1'b1;
      fire_at[(u+1)%N_USER] = 1'b1;
      if (N_USER > 2) begin
        fire_after[(u+2)%N_USER] = 1'b1;
      end
      run_rounds(3);
      fire_after[u] = 1'b1;
      run_rounds(3);
    end
    next_shift = wbank_snap_input_shift;
    for (int u = 0; u < N_USER; u++) begin
      next_sel[u] = (u % 2 == 0) ? '0 : N_AUX'(u + 1);
    end
    config_pending = 1'b1;
    config_period = 1 << 30;
    fire_at = '1;
    run_rounds(3);
    switch_next_round = 1'b1;
    run_rounds(3);
    allow_empty_select = 1'b0;
    report("aimed resets");

    $display("[%s] second request just before, at and after a restart decision", NAME);
    for (int offset = -6; offset <= -2; offset++) begin
      for (int u = 0; u < N_USER; u++) begin
        fire_at[u] = 1'b1;
        collide_offset[u] = offset;
      end
      run_rounds(5);
    end
    config_period = 2000;
    report("restart collisions");

    $display("[%s] selections and shifts written without a reset, and around the restart pulse",
             NAME);
    set_knobs(0, 0, 0, 0, 4);
    config_period = 1 << 30;
    for (int u = 0; u < N_USER; u++) begin
      next_shift[u] = SHIFT_W'($urandom_range(0, 4));
      next_sel[u]   = random_select();
    end
    config_pending = 1'b1;
    fire_at = '1;
    run_rounds(4);
    for (int u = 0; u < N_USER; u++) begin
      next_shift[u] = wbank_snap_input_shift[u] ^ SHIFT_W'($urandom_range(1, 3));
      next_sel[u]   = wbank_snap_aux_sel[u] ^ N_AUX'($urandom_range(1, (1 << N_AUX) - 1));
    end
    config_pending = 1'b1;
    run_rounds(4);
    for (int offset = 1; offset <= 3; offset++) begin
      for (int u = 0; u < N_USER; u++) begin
        fire_at[u] = 1'b1;
        sel_offset[u] = offset;
      end
      run_rounds(5);
    end
    fire_at = '1;
    run_rounds(4);
    config_period = 2000;
    report("selection writes");

    $display("[%s] settings taken at each kind of restart", NAME);
    set_knobs(0, 0, 0, 0, 4);
    config_period = 1 << 30;
    low_half = N_AUX'((1 << (N_AUX / 2)) - 1);
    high_half = ~low_half;
    for (int u = 0; u < N_USER; u++) begin
      next_shift[u] = SHIFT_W'(1 + u % 3);
    end
    next_sel = {N_USER{low_half}};
    config_pending = 1'b1;
    fire_at = '1;
    run_rounds(4);

    // A switch that meets only the written selection restarts nothing
    next_shift = next_shift + {N_USER{SHIFT_W'(1)}};
    next_sel = {N_USER{high_half}};
    config_pending = 1'b1;
    run_rounds(2);
    switch_mask = high_half;
    switch_pending = 1'b1;
    run_rounds(3);

    // A switch that meets the selection in use restarts and takes the written one
    switch_mask = low_half;
    switch_pending = 1'b1;
    run_rounds(4);

    // A calibration or mask restart takes the written settings, the empty selection among them
    next_shift = next_shift + {N_USER{SHIFT_W'(1)}};
    next_sel = {N_USER{low_half}};
    config_pending = 1'b1;
    run_rounds(1);
    change_ahead(3, restart_at);
    run_rounds(4);
    next_shift = next_shift + {N_USER{SHIFT_W'(1)}};
    next_sel = '0;
    config_pending = 1'b1;
    run_rounds(1);
    change_ahead(3, restart_at);
    run_rounds(4);

    // With the empty selection in use a calibration or mask commit restarts nothing, and an
    // adapt reset takes the written settings
    next_shift = next_shift + {N_USER{SHIFT_W'(1)}};
    next_sel = {N_USER{high_half}};
    config_pending = 1'b1;
    run_rounds(1);
    change_ahead(3, restart_at);
    run_rounds(4);
    fire_at = '1;
    run_rounds(4);

    // Restart every beam from three more calibration or mask commits onto the selection in use,
    // so that every beam has keeping restarts to spare whatever the random phases draw
    for (int i = 0; i < 3; i++) begin
      change_ahead(3, restart_at);
      run_rounds(4);
    end
    config_period = 2000;
    report("settings at restarts");

    $display("[%s] calibration and mask restarts", NAME);
    allow_empty_select = 1'b1;
    config_period = 900;
    set_knobs(2, 1, 0, 0, 4);
    for (int i = 0; i < 8; i++) begin
      logic [TIME_W-1:0] time_at;
      change_ahead(2 + $urandom_range(0, 12), time_at);
      run_cycles($urandom_range(ROUND, 4 * ROUND));
    end
    report("calibration and mask restarts");

    $display("[%s] second switch before the restart frame of the first", NAME);
    for (int i = 0; i < 6; i++) begin
      logic [TIME_W-1:0] first_at;
      logic [TIME_W-1:0] second_at;
      change_ahead(3 + $urandom_range(0, 4), first_at);
      if (i % 2 == 1) begin
        to_frame(first_at + TIME_W'(HOP * $urandom_range(0, 10)));
      end
      change_ahead(2 + $urandom_range(0, 6), second_at);
      run_cycles(4 * ROUND);
    end
    report("extended runs");

    $display("[%s] switches among resets and auxiliary switches", NAME);
    set_knobs(2, 1, 6000, 120, 4);
    for (int i = 0; i < 10; i++) begin
      logic [TIME_W-1:0] time_at;
      change_ahead(2 + $urandom_range(0, 20), time_at);
      run_cycles($urandom_range(ROUND / 2, 3 * ROUND));
    end
    set_knobs(2, 1, 0, 0, 4);
    run_rounds(4);
    report("mixed restarts");

    $display("[%s] re-sync while frames settle, new tags through the restart frame", NAME);
    for (int i = 0; i < 4; i++) begin
      logic [TIME_W-1:0] time_at;
      change_ahead(3, time_at);
      to_frame(time_at + TIME_W'(HOP * (2 + 3 * i)));
      release_with(time_at + TIME_W'(HOP * (13 - 3 * i)));
      run_rounds(4);
    end
    report("re-sync in a run");

    $display("[%s] re-sync before the switch frame, new tags through both frames", NAME);
    for (int i = 0; i < 2; i++) begin
      logic [TIME_W-1:0] time_at;
      change_ahead(6, time_at);
      release_with(time_at - TIME_W'(HOP * 4));
      run_rounds(4);
    end
    report("re-sync before a run");

    $display("[%s] re-sync fill frames through the restart frame, or ending before it", NAME);
    for (int i = 0; i < 6; i++) begin
      logic [TIME_W-1:0] time_at;
      change_ahead(3, time_at);
      to_frame(time_at + TIME_W'(HOP * (1 + 2 * i)));
      fill_on = 1'b1;
      if (i % 2 == 0) begin
        to_frame(time_at + TIME_W'(HOP * (17 + i)));
        release_with(time_at + TIME_W'(HOP * 40));
      end else begin
        to_frame(time_at + TIME_W'(HOP * 12));
        release_with(time_at + TIME_W'(HOP * 13));
      end
      run_rounds(3);
    end
    config_period = 2000;
    allow_empty_select = 1'b0;
    report("fill frames");

    $display("[%s] second switch in the last cycle before the restart frame, and in its first",
             NAME);
    for (int i = 0; i < 4; i++) begin
      logic [TIME_W-1:0] first_at;
      int unsigned extends_before;
      change_ahead(3, first_at);
      to_frame(first_at + TIME_W'(HOP * 14));
      while (slot != ((i % 2 == 0) ? N_SLOT - 2 : N_SLOT - 1)) begin
        step();
      end
      change_time = first_at + TIME_W'(HOP * 17);
      change_gen = frame_gen;
      change_pending = 1'b1;
      extends_before = change_extends;
      step();
      if (i % 2 == 0) begin
        bound_merges++;
        if (change_extends != extends_before + 1) begin
          fail("switch before the restart frame did not extend the run");
        end
      end else begin
        bound_splits++;
        if (change_extends != extends_before) begin
          fail("switch with the restart frame extended the run");
        end
      end
      run_cycles(4 * ROUND);
    end
    report("merge bound");

    $display("[%s] phase sweep between capture and issue rounds", NAME);
    phases = {0, 1, 2, 120, 122, 123, 124, 127, 128, 500, 896, 900, 1000, 1023};
    for (int u = 0; u < N_USER; u++) begin
      phases.push_back((u * N_SUB + ROUND - ISSUE_LAG - 1) % ROUND);
      phases.push_back((u * N_SUB + ROUND - ISSUE_LAG) % ROUND);
      phases.push_back((u * N_SUB + ROUND - ISSUE_LAG + 1) % ROUND);
    end
    foreach (phases[i]) begin
      set_knobs(0, 0, 0, 0, 4);
      set_phase(phases[i]);
      set_knobs(2, 1, 0, 0, 4);
      for (int u = 0; u < N_USER; u++) begin
        fire_at[u] = (i % 2 == 0);
        fire_after[u] = (i % 2 == 1);
      end
      run_rounds(4);
      $display("[%s] phase %0d: %0d issues, %0d restarts, %0d errors", NAME, phases[i], checked,
               restarts, errors);
    end
    report("phase sweep");

    $display("[%s] two tones three turns apart per round on beam 0", NAME);
    set_knobs(0, 0, 0, 0, 0);
    config_period = 1 << 30;
    next_shift = '0;
    next_sel = wbank_snap_aux_sel;
    next_sel[0] = '1;
    config_pending = 1'b1;
    fire_at[0] = 1'b1;
    tone_pending_on = 1'b1;
    run_rounds(16);
    tone_pending_off = 1'b1;
    config_period = 2000;
    report("two tones");

    $display("[%s] unit reset in mid-traffic", NAME);
    set_knobs(8, 4, 5000, 0, 6);
    run_cycles(333);
    unit_reset(3);
    run_rounds(5);
    report("after reset");

    check_statistics();
    $display(
        "[%s] %0d requests, %0d auxiliary switches, %0d skips from saturation, %0d from invalid frames, %0d missing",
        NAME, events, switches, sat_skips, invalid_skips, missing);
    if (ambiguous * 100 > checked) begin
      fail($sformatf("%0d of %0d snapshots could not be told apart", ambiguous, checked));
    end
    if (sat_skips == 0 || invalid_skips == 0 || unselected_sat == 0 || restarts < 4 * N_USER ||
        held == 0) begin
      fail("a skip or restart case was never exercised");
    end
    $display(
        "[%s] %0d switch reports, %0d extended, %0d restart frames, %0d runs ended by a re-sync",
        NAME, changes, change_extends, change_restarts, change_drops);
    $display(
        "[%s] %0d settling frames, %0d settling skips, %0d foreign-generation tag hits, %0d keeping and %0d zeroing restarts, %0d partial switches",
        NAME, settle_frames, settle_skips, foreign_hits, keep_restarts.sum(), zero_restarts.sum(),
        partial_switches);
    if (change_restarts < 20 || change_extends < 6 || change_drops < 4 || foreign_hits < 6 ||
        settle_skips == 0 || partial_switches == 0) begin
      fail("a calibration, mask or change mask case was never exercised");
    end
    for (int u = 0; u < N_USER; u++) begin
      $display("[%s] beam %0d: %0d keeping and %0d zeroing restarts", NAME, u, keep_restarts[u],
               zero_restarts[u]);
      if (keep_restarts[u] < 4 || zero_restarts[u] < 4) begin
        fail($sformatf("beam %0d had too few keeping or zeroing restarts", u));
      end
    end
    $display(
        "[%s] %0d issues under a selection and %0d under a shift written since the restart, %0d writes at a restart pulse, %0d runs ended by a fill frame, %0d merged and %0d split switches at the restart frame",
        NAME, stale_issues, stale_shift_issues, pulse_writes, fill_ends, bound_merges,
        bound_splits);
    if (stale_issues < 2 * N_PROB || stale_shift_issues < 2 * N_PROB || pulse_writes < 3 * N_USER ||
        fill_ends < 3 || bound_merges < 2 || bound_splits < 2) begin
      fail("a selection, shift, fill frame or merge bound case was never exercised");
    end
    $display(
        "[%s] new settings taken at %0d reset, %0d switch and %0d calibration or mask restarts",
        NAME, latch_new[KIND_RESET], latch_new[KIND_SWITCH], latch_new[KIND_CHANGE]);
    $display(
        "[%s] switches meeting only the written selection %0d, only the one in use %0d; restart frames with only the written selection empty %0d, only the one in use %0d",
        NAME, switch_misses, switch_stale_hits, change_stale_hits, change_misses);
    if (latch_new[KIND_RESET] < N_USER || latch_new[KIND_SWITCH] < N_USER ||
        latch_new[KIND_CHANGE] < N_USER || switch_misses < N_USER || switch_stale_hits < N_USER ||
        change_misses < N_USER || change_stale_hits < N_USER) begin
      fail("a restart kind never took new settings, or a decision never met a written selection");
    end
    $display("[%s] done, %0d errors", NAME, errors);
    done_o = 1'b1;

    // Hold the unit in reset and draw no more numbers
    rst_n = 1'b0;
    in_reset = 1'b1;
  end

  assign errors_o = errors;

endmodule
