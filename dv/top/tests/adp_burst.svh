// Saturating burst test

class adp_burst extends adp_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint BURST_ROUNDS = 40;
  localparam longint QUIET_ROUNDS = 20;
  localparam longint RECOVER_ROUNDS = 112;
  localparam longint SETTLED_ROUNDS = 52;
  localparam longint WINDOW = 8192;
  localparam real BURST_AMPLITUDE = 100000.0;
  localparam real BURST_FREQ = 100.0e6;

  // Auxiliary beam whose direction carries the burst. The analysis bank saturates each part of
  // a clipped element at full scale, so only a beam whose weights turn the element phases can
  // pass full scale. In the small build auxiliary beam 1 looks broadside and cannot.
  int burst_aux;

  virtual function string name();
    return "adp_burst";
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint latest_burst = enable_time + (3 + SETTLED_ROUNDS + 64 + 12) * ROUND;
    longint end_time = latest_burst + (BURST_ROUNDS + QUIET_ROUNDS + RECOVER_ROUNDS + 64 + 20) * ROUND;
    longint keep_from = enable_time + (27 + BURST_ROUNDS + QUIET_ROUNDS + RECOVER_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint again_time[MAX_USER];
    longint good[MAX_USER];
    longint burst_start;
    longint burst_end;
    longint recover_time;
    longint last_good = 0;
    int burst;
    bit [31:0] value;

    // Place users and interferers, and a clipping CW on an auxiliary beam's direction for later
    default_layout();
    burst_aux = (env.n_elem == 32) ? 1 : 0;
    new_scene(7);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    add_interferers();
    burst = add_cw(aux_u[burst_aux], aux_v[burst_aux], BURST_AMPLITUDE, BURST_FREQ);
    scene.prepare();
    scene.gate(burst, 1, 0);
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples before the burst");

    // Converge with the fault interrupt enabled
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);
    env.write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_SOLVER_FAULT);
    env.wait_time(enable_time);
    begin_adaptation(reset_time);

    // Wait for posts from windows that start 32 updates after the restart, because earlier
    // windows hold their subbands and leave the weights at zero
    wait_good_posts(enable_time, SETTLED_ROUNDS, latest_burst - 12 * ROUND, good);

    // Start the burst ten rounds after the latest post. Every beam then has a stretch of fixed
    // weights before it, and every beam's next window overlaps it.
    for (int b = 0; b < env.n_user; b++) if (good[b] > last_good) last_good = good[b];
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      post_times(b, 0, times);
      if (times.size() > 0 && times[$] > last_good) last_good = times[$];
    end
    burst_start = (last_good + 10 * ROUND + 15) & ~64'hF;
    burst_end = burst_start + BURST_ROUNDS * ROUND;
    recover_time = burst_end + QUIET_ROUNDS * ROUND;
    add_burst(burst, burst_start, burst_end);
    watch_until(burst_start - 512);
    check_clean_solver("before the burst");
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high before the burst"));

    // Watch the burst and the quiet rounds after it
    clear_totals();
    watch_until(recover_time - 512);
    void'(dln_report::check(
        comb_sat_total[env.n_user+burst_aux] > 0,
        "the burst did not saturate the auxiliary beam on its direction"
    ));
    for (int b = 0; b < env.n_user; b++) check_frozen(b, burst_start);

    // Reset every beam, clear the fault interrupt and adapt again
    sample_counters(0);
    clear_totals();
    for (int b = 0; b < env.n_user; b++)
      adapt(b, 1, 1, lambda_shift, input_shift, all_aux(), again_time[b]);
    watch_until(again_time[env.n_user-1] + 3 * ROUND);
    for (int b = 0; b < env.n_user; b++) begin
      env.read_reg(REG_SOLVER_STATUS + 12'(4 * b), value);
      dln_report::check_eq(value, 32'd1 << STATUS_WAITING, $sformatf(
                           "SOLVER_STATUS[%0d] after the reset", b));
      meta($sformatf("again_time_b%0d", b), again_time[b]);
    end
    env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_SOLVER_FAULT);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_SOLVER_FAULT], 0, "IRQ_STATUS.SOLVER_FAULT after clearing it");
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high after the fault was cleared"));
    wait_good_posts(again_time[env.n_user-1], RECOVER_ROUNDS,
                    again_time[env.n_user-1] + (RECOVER_ROUNDS + 64) * ROUND, good);
    last_good = 0;
    for (int b = 0; b < env.n_user; b++) if (good[b] > last_good) last_good = good[b];
    watch_until(last_good + 2048 + 2 * WINDOW);
    env.wait_cycles(800);
    for (int b = 0; b < env.n_user; b++) begin
      env.read_reg(REG_SOLVER_STATUS + 12'(4 * b), value);
      dln_report::check_eq(value, 0, $sformatf("SOLVER_STATUS[%0d] after its first post", b));
    end
    check_clean_solver("after the recovery reset");
    for (int b = 0; b < env.n_user; b++) check_no_holds(b, again_time[b]);
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high after the recovery"));
    check_delivery(env.horizon());

    // Hand the run to the float check
    meta("burst_start", burst_start);
    meta("burst_end", burst_end);
    meta("recover_time", recover_time);
    for (int b = 0; b < env.n_user; b++) meta($sformatf("post_start_b%0d", b), good[b] + 1024);
    dump_all(env.time_now() - 16);
  endtask

  // Add the CW source to the lanes from sample time first to last, clipping as the scene does
  task add_burst(int source, longint first, longint last);
    dln_scene_pkg::dln_scene_source tone = scene.sources[source];
    longint clips = 0;
    dln_report::note($sformatf("adp_burst: burst from %0d to %0d", first, last));
    for (longint t = first; t < last; t++) begin
      longint n = link_index(t);
      for (int e = 0; e < env.n_elem; e++) begin
        real delay = dln_scene_pkg::BULK_DELAY + dln_scene_pkg::arrival_delay(
            scene.elem_site[e], tone.u, tone.v
        ) + scene.delay_error[e];
        dln_scene_pkg::cplx_t value = dln_scene_pkg::cmul(
            dln_scene_pkg::cexpj(
                2.0 * dln_scene_pkg::PI * tone.offset_hz * (real'(n) - delay) /
                                 dln_scene_pkg::SAMPLE_RATE
            ),
            scene.carrier[source][e]
        );
        bit [31:0] word = env.lanes.samples[e][n];
        value.re = value.re * tone.amplitude + real'(cpx_re(word));
        value.im = value.im * tone.amplitude + real'(cpx_im(word));
        if (value.re > 32767.0 || value.re < -32768.0 || value.im > 32767.0 || value.im < -32768.0)
          clips++;
        env.lanes.samples[e][n] = dln_scene_pkg::pack_cplx(value);
      end
    end
    dln_report::measure("adp_burst_clipped_samples", real'(clips));
    void'(dln_report::check(clips > 0, "the burst never clipped an element sample"));
  endtask

  // Check that the burst skipped or faulted the beam and that no window that saw a skip or a
  // fault posted. A window ends at most two rounds before its post is read, and a skip read
  // at time t happened in the 256 cycles before t.
  function void check_frozen(int beam, longint burst_start);
    longint times[$];
    longint first_fault = -1;
    dln_report::measure($sformatf("adp_burst_skips_b%0d", beam), real'(skips_total[beam]));
    dln_report::measure($sformatf("adp_burst_faults_b%0d", beam), real'(faults_total[beam]));
    void'(dln_report::check(
        skips_total[beam] + faults_total[beam] > 0,
        $sformatf(
            "beam %0d neither skipped nor faulted during the burst", beam)
    ));
    foreach (events[i])
    if (events[i].name == "fault" && events[i].beam == beam && first_fault < 0)
      first_fault = events[i].time_at;
    if (faults_total[beam] > 0) begin
      dln_report::check_eq(solver_status_seen[beam][0], 1, $sformatf(
                           "SOLVER_STATUS[%0d].FAULT after faults", beam));
      dln_report::check_eq(irq_seen[IRQ_SOLVER_FAULT], 1, "IRQ_STATUS.SOLVER_FAULT after a fault");
      void'(dln_report::check(env.sys.irq === 1'b1, "irq_o low with SOLVER_FAULT enabled and set"));
    end else begin
      dln_report::check_eq(solver_status_seen[beam], 0, $sformatf(
                           "SOLVER_STATUS[%0d] without a fault", beam));
    end
    post_times(beam, burst_start, times);
    foreach (times[i]) begin
      longint skips = event_count(
          "skip", beam, times[i] - (WINDOW_ROUNDS - 2) * ROUND, times[i] - 2 * ROUND
      );
      void'(dln_report::check(
          skips == 0,
          $sformatf(
              "beam %0d posted at %0d from a window with %0d skips", beam, times[i], skips)
      ));
      void'(dln_report::check(
          first_fault < 0 || times[i] < first_fault,
          $sformatf(
              "beam %0d posted at %0d after a fault, before any reset", beam, times[i])
      ));
    end
    meta($sformatf("burst_faulted_b%0d", beam), faults_total[beam] > 0);
  endfunction
endclass

`DLN_TEST(adp_burst)
