// Power meter: reported beam powers against the tapped canceller words and the float chain,
// report timing, length changes, a re-sync, and the canceller output while beam 0 adapts

class ctl_power extends ctl_map;
  // Tapped powers of one frame at the canceller input and output
  typedef struct {
    bit [15:0] main_slots;
    bit [15:0] canc_slots;
    int repeats;
    longint unsigned main_sum[MAX_USER];
    longint unsigned canc_sum[MAX_USER];
  } frame_power_t;

  int signal_lane;
  int interferer_lane;
  int half_lane;
  int reports_fd;
  int windows_fd;
  int reports = 0;
  bit [31:0] last_tag = 0;
  bit [MAX_USER-1:0] enabled = '0;
  longint converged_from = 64'sh7FFF_FFFF_FFFF_FFFF;
  frame_power_t frame_power[longint];
  int exact_compared = 0;
  int exact_mismatches = 0;

  virtual function string name();
    return "ctl_power";
  endfunction

  // Read POWER_TAG until it shows the expected tag; check the report time and the set read
  task wait_report(string label, int frames_log2, longint expected_tag, bit log_values = 1);
    longint last_time = expected_tag + 16 * (longint'(1) << frames_log2) - 1;
    longint first_seen = -1;
    bit [31:0] tag;
    bit [31:0] again;
    bit [31:0] main_power[MAX_USER];
    bit [31:0] canc_power[MAX_USER];
    while (env.time_now() < last_time - 40) @(posedge env.sys.clk);
    forever begin
      env.read_reg(REG_POWER_TAG, tag);
      if (tag == expected_tag[31:0]) begin
        first_seen = env.model.time_at(env.apb.done_cycle);
        break;
      end
      if (tag != last_tag) begin
        dln_report::error($sformatf(
                          "%s: POWER_TAG 0x%08h while waiting for 0x%08h after 0x%08h",
                          label,
                          tag,
                          expected_tag[31:0],
                          last_tag
                          ));
        last_tag = tag;
      end
      if (env.time_now() > last_time + 400) break;
    end
    void'(dln_report::check(
        first_seen > last_time && first_seen <= last_time + 256 + 4,
        $sformatf(
            "%s: report of tag %0d seen at TIME %0d, measurement ends at %0d",
            label,
            expected_tag,
            first_seen,
            last_time)
    ));
    if (first_seen < 0) return;
    dln_report::measure($sformatf("power_report_delay_%0d", reports), real'(first_seen - last_time));

    // The set is consistent while the tag holds, and reading clears nothing
    for (int u = 0; u < env.n_user; u++) begin
      env.read_reg(REG_POWER_MAIN + 12'(8 * u), main_power[u]);
      env.read_reg(REG_POWER_CANC + 12'(8 * u), canc_power[u]);
    end
    env.read_reg(REG_POWER_TAG, again);
    dln_report::check_eq(again, tag, $sformatf("%s: POWER_TAG after reading the set", label));
    for (int u = 0; u < env.n_user; u++) begin
      bit [31:0] value;
      env.read_reg(REG_POWER_MAIN + 12'(8 * u), value);
      dln_report::check_eq(value, main_power[u], $sformatf("%s: POWER_MAIN[%0d] read again", label, u
                           ));
      if (!enabled[u])
        dln_report::check_eq(canc_power[u], main_power[u], $sformatf(
                             "%s: POWER_CANC[%0d] of a beam that does not adapt", label, u));
    end
    check_exact(label, frames_log2, expected_tag, main_power, canc_power);
    dln_report::note($sformatf(
                     "%s: tag %0d, 2^%0d frames, POWER_MAIN %0d %0d, POWER_CANC %0d %0d",
                     label,
                     expected_tag,
                     frames_log2,
                     main_power[0],
                     main_power[1],
                     canc_power[0],
                     canc_power[1]
                     ));
    last_tag = tag;
    reports++;
    if (log_values) log_report(expected_tag, frames_log2, main_power, canc_power);
  endtask

  // Frame key: generation and tag, as the taps give them
  static function longint frame_key(bit [3:0] gen, longint tag);
    return {gen, 60'(tag)};
  endfunction

  static function longint unsigned word_power(bit [31:0] word);
    longint re = longint'($signed(word[15:0]));
    longint im = longint'($signed(word[31:16]));
    return longint'(re * re + im * im);
  endfunction

  // Move the tapped beam words into per-frame sums and drop the other stages' words
  function void take_taps();
    frame_power_t empty;
    foreach (dln_tap_pkg::comb_log[i]) begin
      dln_tap_pkg::dln_tap_slot_t at = dln_tap_pkg::comb_log[i].at;
      longint key = frame_key(at.gen, longint'(at.tag));
      if (!frame_power.exists(key)) frame_power[key] = empty;
      if (frame_power[key].main_slots[at.slot]) begin
        frame_power[key].repeats++;
        continue;
      end
      frame_power[key].main_slots[at.slot] = 1'b1;
      for (int u = 0; u < env.n_user; u++)
      for (int l = 0; l < N_LANE; l++)
      frame_power[key].main_sum[u] += word_power(dln_tap_pkg::comb_log[i].data[u][l]);
    end
    foreach (dln_tap_pkg::canc_log[i]) begin
      dln_tap_pkg::dln_tap_slot_t at = dln_tap_pkg::canc_log[i].at;
      longint key = frame_key(at.gen, longint'(at.tag));
      if (!frame_power.exists(key)) frame_power[key] = empty;
      if (frame_power[key].canc_slots[at.slot]) begin
        frame_power[key].repeats++;
        continue;
      end
      frame_power[key].canc_slots[at.slot] = 1'b1;
      for (int u = 0; u < env.n_user; u++)
      for (int l = 0; l < N_LANE; l++)
      frame_power[key].canc_sum[u] += word_power(dln_tap_pkg::canc_log[i].data[u][l]);
    end
    dln_tap_pkg::clear();
  endfunction

  // Keep the tap logs short while the test runs
  task drain_taps();
    forever begin
      env.wait_cycles(512);
      take_taps();
    end
  endtask

  // Reported powers against the mean of re^2 + im^2 over the tapped words of the measurement
  function void check_exact(string label, int frames_log2, longint tag,
                            bit [31:0] main_power[MAX_USER], bit [31:0] canc_power[MAX_USER]);
    longint unsigned main_total[MAX_USER];
    longint unsigned canc_total[MAX_USER];
    int generation = -1;
    int whole = 0;
    take_taps();

    // Find the one generation that holds the first frame
    for (int g = 0; g < 16; g++) begin
      if (!frame_power.exists(frame_key(4'(g), tag))) continue;
      void'(dln_report::check(generation < 0, $sformatf(
                              "%s: frame %0d tapped in generations %0d and %0d",
                              label,
                              tag,
                              generation,
                              g
                              )));
      generation = g;
    end
    if (!dln_report::check(generation >= 0, $sformatf(
                           "%s: first frame %0d of the reported measurement never tapped valid",
                           label,
                           tag
                           )))
      return;

    // Add up every frame of the measurement, which must be whole and of one generation
    foreach (main_total[u]) begin
      main_total[u] = 0;
      canc_total[u] = 0;
    end
    for (longint frame = 0; frame < (longint'(1) << frames_log2); frame++) begin
      longint key = frame_key(4'(generation), tag + 16 * frame);
      if (!frame_power.exists(key)) continue;
      if (frame_power[key].main_slots == 16'hFFFF && frame_power[key].canc_slots == 16'hFFFF &&
          frame_power[key].repeats == 0)
        whole++;
      for (int u = 0; u < env.n_user; u++) begin
        main_total[u] += frame_power[key].main_sum[u];
        canc_total[u] += frame_power[key].canc_sum[u];
      end
    end
    if (!dln_report::check(whole == (1 << frames_log2), $sformatf(
                           "%s: %0d of the %0d frames from tag %0d tapped whole in generation %0d",
                           label,
                           whole,
                           1 << frames_log2,
                           tag,
                           generation
                           )))
      return;

    // Compare the truncated means
    for (int u = 0; u < env.n_user; u++) begin
      longint unsigned main_expected = main_total[u] >> (frames_log2 + 5);
      longint unsigned canc_expected = canc_total[u] >> (frames_log2 + 5);
      exact_compared += 2;
      if (main_power[u] != main_expected || canc_power[u] != canc_expected) begin
        exact_mismatches++;
        dln_report::error($sformatf(
                          "%s: tag %0d, 2^%0d frames, beam %0d: POWER_MAIN %0d, expected %0d (sum %0d), POWER_CANC %0d, expected %0d (sum %0d)",
                          label,
                          tag,
                          frames_log2,
                          u,
                          main_power[u],
                          main_expected,
                          main_total[u],
                          canc_power[u],
                          canc_expected,
                          canc_total[u]
                          ));
      end
      dln_report::checks++;
    end
  endfunction

  // One line per report for the float check, and the element samples the report covers
  task log_report(longint tag, int frames_log2, bit [31:0] main_power[MAX_USER],
                  bit [31:0] canc_power[MAX_USER]);
    longint first = tag - 256;
    longint count = 16 * (longint'(1) << frames_log2) + 256;
    $fwrite(reports_fd, "report %0d %0d %0d %0d %0d", tag, frames_log2, enabled,
            tag >= converged_from, count);
    for (int u = 0; u < env.n_user; u++) $fwrite(reports_fd, " %0d %0d", main_power[u],
                                                 canc_power[u]);
    $fwrite(reports_fd, "\n");
    for (longint t = first; t < first + count; t++)
    for (int e = 0; e < env.n_elem; e++)
    $fwrite(windows_fd, "%u", env.model.element_sample(e, env.model.gen, t));
  endtask

  // First measurement tag at or after a time
  function longint boundary(longint sample_time, int frames_log2);
    longint length = 16 * (longint'(1) << frames_log2);
    return ((sample_time + length - 1) / length) * length;
  endfunction

  // Beam weights: a sum of two lanes, a steered beam, half of a third lane, nothing
  task load_beams(int fd);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    logic [31:0] region[dln_scene_pkg::REGION_WORDS];
    host = new(env.n_elem);
    for (int b = 0; b < env.n_user; b++) begin
      foreach (vector[e]) vector[e] = 0;
      if (b == 0) begin
        vector[signal_lane] = UNITY_Q14;
        vector[interferer_lane] = UNITY_Q14;
      end else if (b == 2) begin
        vector[half_lane] = UNITY_Q14 >> 1;
      end
      dln_env::flat_table(vector, words);
      if (b == 1) begin
        host.quiescent(0.3, (env.n_elem == 32) ? -0.2 : 0.0, region);
        for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) words[k][e] = region[32*k+e];
      end
      if (b != 3) env.load_user(b, words);
      for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) $fwrite(fd, "%h\n", (
          b == 3) ? 32'h0 : words[k][e]);
    end
  endtask

  // Auxiliary beam 0 passes the interferer's lane
  task load_aux_interferer();
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e == interferer_lane) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    env.load_aux(0, words);
  endtask

  virtual task run();
    int fd;
    longint tag;
    longint switch_time;
    longint write_time;
    longint reset_time[MAX_USER];
    longint post_time = -1;
    bit [31:0] value;
    bit [31:0] held;
    int samples = 265000;
    longint started = longint'(env.cycle());

    signal_lane = 1;
    interferer_lane = 2;
    half_lane = 3 % env.n_elem;
    reports_fd = $fopen("power_reports.txt", "w");
    windows_fd = $fopen("power_windows.bin", "wb");
    $fwrite(reports_fd, "meta %0d %0d %0d %0d\n", env.n_elem, env.n_user, signal_lane,
            interferer_lane);

    // Lanes of different levels, a sync time 1024 samples before a 16384 boundary whose low
    // word is not zero, so that the first report differs from the reset value of POWER_TAG
    sync_time = 64'h0000_0001_0000_4000 - 1024;
    dln_report::note($sformatf("ctl_power: generating %0d samples per lane", samples));
    env.lanes.resize(samples);
    for (int e = 0; e < env.n_elem; e++) begin
      real rms = (e == signal_lane) ? 1000.0 : (e == interferer_lane) ? 2000.0 :
          (e == half_lane) ? 3000.0 : 500.0;
      env.lanes.fill_noise(e, rms, env.rng);
    end
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    env.tap_clear();
    void'(dln_report::check(dln_tap_pkg::comb_taps == 1 && dln_tap_pkg::canc_taps == 1, $sformatf(
                            "stage taps bound %0d and %0d times, expected once each",
                            dln_tap_pkg::comb_taps,
                            dln_tap_pkg::canc_taps
                            )));
    dln_tap_pkg::capture = 1'b1;
    fork
      drain_taps();
    join_none
    build_map();
    expect_reg(REG_POWER_FRAMES, 10, "POWER_FRAMES after reset");
    for (int u = 0; u < env.n_user; u++) begin
      expect_reg(REG_POWER_MAIN + 12'(8 * u), 0, $sformatf("POWER_MAIN[%0d] after reset", u));
      expect_reg(REG_POWER_CANC + 12'(8 * u), 0, $sformatf("POWER_CANC[%0d] after reset", u));
    end
    env.set_sync_time(sync_time);
    fd = $fopen("power_weights.txt", "w");
    load_beams(fd);
    $fclose(fd);
    load_aux_interferer();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets() & ~32'(8) | (32'(1) << TGT_AUX), switch_time, 8'd1);

    // Nothing is reported before the first whole measurement
    tag = boundary(env.model.timelines[$].sync_time, 10);
    void'(dln_report::check(tag > switch_time, "the first measurement starts before the commit"));
    env.wait_time(tag + 8000);
    expect_reg(REG_POWER_TAG, 0, "POWER_TAG inside the first measurement");
    expect_reg(REG_POWER_MAIN, 0, "POWER_MAIN inside the first measurement");

    // Two measurements of 1024 frames
    dln_report::note("ctl_power: 1024-frame measurements");
    wait_report("n10 first", 10, tag);
    wait_report("n10 second", 10, tag + 16384);

    // Change the length mid-measurement: that measurement is dropped
    env.wait_time(tag + 2 * 16384 + 5000 + 500);
    env.write_reg(REG_POWER_FRAMES, 6);
    write_time = env.model.time_at(env.apb.done_cycle);
    dln_report::note($sformatf("ctl_power: POWER_FRAMES 6 written at TIME %0d", write_time));
    tag = boundary(write_time, 6);
    for (int i = 0; i < 4; i++) wait_report($sformatf("n6 %0d", i), 6, tag + 1024 * i);
    tag += 4096;

    // Re-sync mid-measurement: the first report is the first whole one of the new timeline
    dln_report::note("ctl_power: re-sync");
    env.wait_time(tag + 500);
    env.set_sync_time(64'h0000_0002_0000_2000 - 512);
    env.lanes.mark_all(int'(env.lanes.link_time) + 200);
    env.pulse_sync();
    env.wait_running();
    tag = boundary(env.model.timelines[$].sync_time + 256, 6);
    for (int i = 0; i < 3; i++) wait_report($sformatf("resync %0d", i), 6, tag + 1024 * i);
    tag += 3072;

    // Beam 0 adapts on the interferer's lane; its canceller output drops to the signal lane
    dln_report::note("ctl_power: beam 0 adapts");
    enabled[0] = 1'b1;
    adapt(0, 1, 1, 8, 0, 32'h1, reset_time[0]);
    // Wait for a post at least 80 rounds after the reset, when every subband has a solution
    while (post_time < 0 && env.time_now() < reset_time[0] + 200 * ROUND) begin
      env.wait_cycles(ROUND);
      env.read_reg(REG_POSTS, value);
      if (value == 0) continue;
      env.read_reg(REG_HELD, held);
      dln_report::note($sformatf("beam 0 posted %0d rounds after its reset, %0d subbands held",
                                 (env.time_now() - reset_time[0]) / ROUND, held));
      if (env.time_now() >= reset_time[0] + 80 * ROUND) begin
        post_time = env.time_now();
        dln_report::check_eq(held, 0, "HELD[0] at the post used for the measurement");
      end
    end
    void'(dln_report::check(post_time >= 0, "beam 0 never posted 80 to 200 rounds after its reset"));
    dln_report::measure("power_first_post_rounds", real'(post_time - reset_time[0]) / ROUND);
    converged_from = boundary(post_time + 256, 6);
    last_tag = 32'(converged_from - 1024);
    tag = converged_from;
    for (int i = 0; i < 3; i++) wait_report($sformatf("adapted %0d", i), 6, tag + 1024 * i);
    $fclose(reports_fd);
    $fclose(windows_fd);
    dln_tap_pkg::capture = 1'b0;

    // Check that every report was compared exactly
    dln_report::measure("power_exact_compared", real'(exact_compared));
    dln_report::measure("power_exact_mismatches", real'(exact_mismatches));
    dln_report::check_eq(exact_compared, 2 * env.n_user * reports,
                         "power registers compared with the tapped sums");
    dln_report::measure("power_cycles", real'(longint'(env.cycle()) - started));
  endtask
endclass

`DLN_TEST(ctl_power)
