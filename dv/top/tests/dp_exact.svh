// Calibration, beamformer and bypassed canceller against their exact formulas

class dp_exact extends dp_base;
  typedef enum int {
    WEIGHT_ZERO,
    WEIGHT_PASS,
    WEIGHT_RANDOM,
    WEIGHT_HALF,
    WEIGHT_LOUD,
    WEIGHT_EXTREME
  } weight_kind_e;

  real tone_amplitude = 12000.0;
  real element_noise = 4000.0;
  int tone_subband = 5;
  int masked_elem = 3;
  int samples = 30000;
  int near_cycles = 64;

  weight_kind_e user_first[MAX_USER] = '{WEIGHT_RANDOM, WEIGHT_LOUD, WEIGHT_PASS, WEIGHT_EXTREME};
  weight_kind_e user_second[MAX_USER] = '{WEIGHT_HALF, WEIGHT_EXTREME, WEIGHT_RANDOM, WEIGHT_LOUD};
  weight_kind_e aux_first[MAX_AUX] = '{
      WEIGHT_PASS,
      WEIGHT_HALF,
      WEIGHT_EXTREME,
      WEIGHT_LOUD,
      WEIGHT_RANDOM,
      WEIGHT_RANDOM,
      WEIGHT_PASS,
      WEIGHT_HALF
  };
  weight_kind_e aux_second[MAX_AUX] = '{
      WEIGHT_RANDOM,
      WEIGHT_LOUD,
      WEIGHT_HALF,
      WEIGHT_EXTREME,
      WEIGHT_PASS,
      WEIGHT_LOUD,
      WEIGHT_RANDOM,
      WEIGHT_EXTREME
  };

  // Read cycles of the saturation counters, per beam
  longint unsigned sat_read_cycle[2][MAX_USER+MAX_AUX];
  bit [31:0] sat_count[MAX_USER+MAX_AUX];

  // A tone in one subband, in phase on every element, with element noise and full-scale words
  function void fill_lanes();
    env.lanes.resize(samples);
    for (int e = 0; e < env.n_elem; e++) begin
      for (int n = 0; n < samples; n++) begin
        real phase = 2.0 * 3.141592653589793 * real'(tone_subband * n) / 32.0;
        int re = int'(sat16(
            round_to_int(tone_amplitude * $cos(phase) + element_noise * env.rng.gauss())
        ));
        int im = int'(sat16(
            round_to_int(tone_amplitude * $sin(phase) + element_noise * env.rng.gauss())
        ));
        case ((n + 7 * e) % 61)
          7: env.lanes.samples[e][n] = cpx_pack(-32768, -32768);
          30: env.lanes.samples[e][n] = cpx_pack(32767, -32768);
          45: env.lanes.samples[e][n] = cpx_pack(-32768, 32767);
          default: env.lanes.samples[e][n] = cpx_pack(re, im);
        endcase
      end
    end
  endfunction

  // Coefficients with ties (0.5), the most negative parts (-2 and -2j), a gain that clips, a
  // tiny one and random ones
  function void calibration(output bit [31:0] words[MAX_ELEM]);
    foreach (words[e]) begin
      real gain = 0.25 + 1.74 * env.rng.uniform();
      real phase = 2.0 * 3.141592653589793 * env.rng.uniform();
      case (e)
        0: words[e] = UNITY_Q14;
        1: words[e] = cpx_pack(8192, 0);
        2: words[e] = cpx_pack(-32768, 0);
        3: words[e] = cpx_pack(0, -32768);
        4: words[e] = weight_q14(1.99 * $cos(0.65), 1.99 * $sin(0.65));
        5: words[e] = cpx_pack(1, -1);
        default: words[e] = weight_q14(gain * $cos(phase), gain * $sin(phase));
      endcase
    end
  endfunction

  function int extreme_part();
    int values[6] = '{-32768, 32767, -32767, 1, -1, 0};
    return values[env.rng.below(6)];
  endfunction

  // One beam table of a kind; words of elements the build lacks stay zero
  function void weights(weight_kind_e kind, int index, output bit [31:0] words[N_SUB][MAX_ELEM]);
    for (int k = 0; k < N_SUB; k++) begin
      real phase = 2.0 * 3.141592653589793 * env.rng.uniform();
      for (int e = 0; e < MAX_ELEM; e++) begin
        words[k][e] = 0;
        if (e >= env.n_elem) continue;
        case (kind)
          WEIGHT_PASS: if (e == index % env.n_elem) words[k][e] = UNITY_Q14;
          WEIGHT_RANDOM:
          words[k][e] =
              cpx_pack(int'(env.rng.below(24001)) - 12000, int'(env.rng.below(24001)) - 12000);
          WEIGHT_HALF: begin
            if (e == index % env.n_elem) words[k][e] = cpx_pack(8192, 0);
            if (e == (index + 1) % env.n_elem) words[k][e] = cpx_pack(-8192, 0);
            if (e == (index + 2) % env.n_elem) words[k][e] = cpx_pack(0, 8192);
          end
          WEIGHT_LOUD: words[k][e] = weight_q14(1.9 * $cos(phase), 1.9 * $sin(phase));
          WEIGHT_EXTREME: words[k][e] = cpx_pack(extreme_part(), extreme_part());
          default: ;
        endcase
      end
    end
  endfunction

  task load_user_set(weight_kind_e kinds[MAX_USER]);
    bit [31:0] words[N_SUB][MAX_ELEM];
    for (int b = 0; b < env.n_user; b++) begin
      weights(kinds[b], b, words);
      env.load_user(b, words);
    end
  endtask

  task load_aux_set(weight_kind_e kinds[MAX_AUX]);
    bit [31:0] words[N_SUB][MAX_ELEM];
    for (int a = 0; a < env.n_aux; a++) begin
      weights(kinds[a], a + 1, words);
      env.load_aux(a, words);
    end
  endtask

  // Read every beam's COMB_SAT, keeping the cycle of each read
  task read_comb_sat(int pass);
    for (int b = 0; b < env.n_user + env.n_aux; b++) begin
      env.read_reg(REG_COMB_SAT + 12'(4 * b), sat_count[b]);
      sat_read_cycle[pass][b] = env.apb.done_cycle;
    end
  endtask

  task wait_applied(longint commit_time);
    env.wait_time(commit_time + 64);
  endtask

  virtual task run();
    bit [31:0] cal[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    bit [31:0] value;
    bit [MAX_USER-1:0] bypass;
    longint commit_time;
    longint last_time;
    dln_exact_result_t ingress;
    dln_exact_result_t comb;
    dln_exact_result_t canc;
    int total_clips = 0;

    // Stimulus, reset and the first tables
    dln_report::note($sformatf("dp_exact: %0d samples per lane", samples));
    fill_lanes();
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    check_identity();
    env.set_sync_time(sync_time);
    env.tap_clear();
    void'(dln_report::check(
        dln_tap_pkg::ingress_taps == 1 && dln_tap_pkg::comb_taps == 1 && dln_tap_pkg::canc_taps == 1,
        $sformatf(
            "stage taps bound %0d, %0d and %0d times, expected once each",
            dln_tap_pkg::ingress_taps,
            dln_tap_pkg::comb_taps,
            dln_tap_pkg::canc_taps)
    ));
    calibration(cal);
    env.load_cal(cal);
    load_user_set(user_first);
    load_aux_set(aux_first);
    align();

    // Clear the counters while every weight is zero, then tap from here on. The last user beam
    // adapts with an empty selection, which posts zero weights, so it stays in bypass as well.
    read_comb_sat(0);
    for (int u = 0; u < env.n_user; u++) env.read_reg(REG_CANC_SAT + 12'(4 * u), value);
    env.write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.write_reg(REG_ADAPT_CTRL + 12'(4 * (env.n_user - 1)), 32'h1);
    bypass = (MAX_USER'(1) << env.n_user) - 1;
    dln_tap_pkg::capture = 1'b1;

    // Epoch 1: the first user and auxiliary tables on one frame
    commit_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets() | (32'd1 << TGT_AUX), commit_time, 8'd1);
    env.wait_time(commit_time + 600);

    // Epoch 2: the calibration table
    dln_report::note("dp_exact: calibration commit");
    commit_time = env.commit_time(128);
    env.commit_ok(32'd1 << TGT_CAL, commit_time, 8'd2);
    wait_applied(commit_time);

    // Epochs 3 to 5: the auxiliary set, the user beams five frames later, then a mask
    dln_report::note("dp_exact: second tables and a mask");
    load_user_set(user_second);
    load_aux_set(aux_second);
    commit_time = env.commit_time(128);
    env.commit_ok(32'd1 << TGT_AUX, commit_time, 8'd3);
    env.commit_ok(env.all_user_targets(), commit_time + 80, 8'd4);
    env.write_reg(REG_MASK_SHADOW, 32'd1 << masked_elem);
    env.commit_ok(32'd1 << TGT_MASK, commit_time + 240, 8'd5);
    env.wait_time(commit_time + 240 + 800);

    // Epoch 6: zero weights, so that nothing clips around the last counter reads
    dln_report::note("dp_exact: zero weights");
    for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) words[k][e] = 0;
    for (int b = 0; b < env.n_user; b++) env.load_user(b, words);
    for (int a = 0; a < env.n_aux; a++) env.load_aux(a, words);
    commit_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets() | (32'd1 << TGT_AUX), commit_time, 8'd6);
    env.wait_time(commit_time + 600);
    read_comb_sat(1);
    dln_tap_pkg::capture = 1'b0;
    last_time = env.time_now();
    void'(dln_report::check(
        last_time < sync_time + samples - 2000,
        $sformatf(
            "the lanes ran out at TIME %0d", last_time)
    ));

    // Exact comparisons
    dln_report::note("dp_exact: comparing the tapped stages");
    env.check_ingress_exact(ingress);
    env.check_comb_exact(comb);
    env.check_canc_exact(bypass, canc);
    report_stage("ingress", ingress, 16 * 300 * env.n_elem);
    report_stage("beamformer", comb, 16 * 300 * 2 * (env.n_user + env.n_aux));
    report_stage("canceller", canc, 16 * 300 * 2 * env.n_user);
    void'(dln_report::check(
        ingress.clipped > 0 && ingress.ties > 0, "no calibration product clipped or fell on a half"
    ));
    void'(dln_report::check(
        comb.clipped > 0 && comb.ties > 0, "no beam sum clipped or fell on a half"
    ));

    // Saturation counters and interrupt bits against the expected clips between the reads
    for (int b = 0; b < env.n_user + env.n_aux; b++) begin
      int expected = env.comb_clips(b, sat_read_cycle[0][b], sat_read_cycle[1][b]);
      int near = env.comb_clips(
          b, sat_read_cycle[0][b] - near_cycles, sat_read_cycle[0][b] + near_cycles
      ) + env.comb_clips(
          b, sat_read_cycle[1][b] - near_cycles, sat_read_cycle[1][b] + near_cycles
      );
      void'(dln_report::check(
          near == 0,
          $sformatf(
              "beam %0d clips within %0d cycles of a COMB_SAT read", b, near_cycles)
      ));
      dln_report::check_eq(sat_count[b], expected, $sformatf("COMB_SAT[%0d]", b));
      dln_report::note($sformatf("beam %0d: COMB_SAT %0d, expected %0d", b, sat_count[b], expected
                       ));
      total_clips += expected;
    end
    for (int u = 0; u < env.n_user; u++) begin
      env.read_reg(REG_CANC_SAT + 12'(4 * u), value);
      dln_report::check_eq(value, 0, $sformatf("CANC_SAT[%0d] of a beam in bypass", u));
    end
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_COMB_SAT], total_clips > 0, "IRQ_STATUS.COMB_SAT");
    dln_report::check_eq(value[IRQ_CANC_SAT], 0, "IRQ_STATUS.CANC_SAT");
    dump_taps(bypass, ingress, comb, canc);
    env.tap_clear();
  endtask

  function void report_stage(string stage, dln_exact_result_t result, int least);
    dln_report::note($sformatf(
                     "%s: %0d parts pairs compared, %0d differ, %0d without a partner, %0d zero, %0d clipped, %0d on a half",
                     stage,
                     result.compared,
                     result.mismatches,
                     result.unmatched,
                     result.zeros,
                     result.clipped,
                     result.ties
                     ));
    dln_report::measure($sformatf("exact_%s_compared", stage), real'(result.compared));
    dln_report::measure($sformatf("exact_%s_mismatches", stage), real'(result.mismatches));
    void'(dln_report::check(
        result.compared >= least, $sformatf("%s: only %0d samples compared", stage, result.compared)
    ));
    void'(dln_report::check(
        result.mismatches == 0,
        $sformatf(
            "%s: %0d samples differ from the formula", stage, result.mismatches)
    ));
    void'(dln_report::check(
        result.unmatched <= 64,
        $sformatf(
            "%s: %0d output slots without a tapped input", stage, result.unmatched)
    ));
  endfunction

  // Tapped words, the lane samples and coefficients behind them, and the weight tables in
  // force, for the second model in check_dp_exact.py
  function void dump_taps(bit [MAX_USER-1:0] bypass, dln_exact_result_t ingress,
                          dln_exact_result_t comb, dln_exact_result_t canc);
    int canc_of[longint];
    int input_of[longint];
    int fd = $fopen("exact_meta.txt", "w");
    $fwrite(fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d\n", env.n_elem, env.n_user, env.n_aux,
            MAX_ELEM, MAX_AUX, bypass, ingress.mismatches, comb.mismatches, canc.mismatches);
    $fclose(fd);

    fd = $fopen("exact_ingress.bin", "wb");
    foreach (dln_tap_pkg::element_log[i]) begin
      int generation = env.model.generation_of(dln_tap_pkg::element_log[i].at.gen);
      longint sample_time = longint'(dln_tap_pkg::element_log[i].at.tag) +
          longint'(dln_tap_pkg::element_log[i].at.slot);
      for (int e = 0; e < env.n_elem; e++) begin
        bit [31:0] x;
        bit [31:0] c;
        bit live = env.model.element_input(e, generation, sample_time, x, c);
        $fwrite(fd, "%u%u%u%u", x, c, 32'(live), 32'(dln_tap_pkg::element_log[i].data[e]));
      end
    end
    $fclose(fd);

    fd = $fopen("exact_eras.bin", "wb");
    for (int b = 0; b < env.n_user; b++) begin
      $fwrite(fd, "%u", 32'(env.model.weight_eras[b].size()));
      foreach (env.model.weight_eras[b][i])
      for (int k = 0; k < N_SUB; k++)
      for (int e = 0; e < MAX_ELEM; e++)
      $fwrite(fd, "%u", env.model.weight_eras[b][i].table_words[k][e]);
    end
    $fwrite(fd, "%u", 32'(env.model.aux_eras.size()));
    foreach (env.model.aux_eras[i])
    for (int a = 0; a < MAX_AUX; a++)
    for (int k = 0; k < N_SUB; k++)
    for (int e = 0; e < MAX_ELEM; e++)
    $fwrite(fd, "%u", env.model.aux_eras[i].table_words[a][k][e]);
    $fclose(fd);

    foreach (dln_tap_pkg::canc_log[i]) canc_of[dln_env::slot_key(dln_tap_pkg::canc_log[i].at)] = i;
    foreach (dln_tap_pkg::subband_log[i])
    input_of[dln_env::slot_key(dln_tap_pkg::subband_log[i].at)] = i;
    fd = $fopen("exact_comb.bin", "wb");
    foreach (dln_tap_pkg::comb_log[i]) begin
      dln_tap_pkg::dln_tap_slot_t at = dln_tap_pkg::comb_log[i].at;
      longint key = dln_env::slot_key(at);
      int generation = env.model.generation_of(at.gen);
      int input_index;
      if (!input_of.exists(key)) continue;
      input_index = input_of[key];
      $fwrite(fd, "%u%u%u", 32'(at.tag), 32'(at.tag >> 32), 32'(at.slot));
      for (int b = 0; b < env.n_user; b++)
      $fwrite(fd, "%u", 32'(env.model.weight_era_at(b, generation, at.tag)));
      $fwrite(fd, "%u", 32'(env.model.aux_era_at(generation, at.tag)));
      for (int e = 0; e < env.n_elem; e++)
      for (int l = 0; l < N_LANE; l++)
      $fwrite(fd, "%u", 32'(dln_tap_pkg::subband_log[input_index].data[e][l]));
      for (int b = 0; b < env.n_user + env.n_aux; b++)
      for (int l = 0; l < N_LANE; l++) $fwrite(fd, "%u", 32'(dln_tap_pkg::comb_log[i].data[b][l]));
      $fwrite(fd, "%u", 32'(canc_of.exists(key)));
      for (int u = 0; u < env.n_user; u++)
      for (int l = 0; l < N_LANE; l++)
      $fwrite(
          fd,
          "%u",
          canc_of.exists(
              key
          ) ? 32'(dln_tap_pkg::canc_log[canc_of[key]].data[u][l]) : 32'h0
      );
    end
    $fclose(fd);
    dln_report::note("dp_exact: the second model follows in check_dp_exact.py");
  endfunction
endclass

`DLN_TEST(dp_exact)
