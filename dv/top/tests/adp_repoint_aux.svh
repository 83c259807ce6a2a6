// Re-point with a partial auxiliary change test

class adp_repoint_aux extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint GOOD_ROUNDS = 48;
  localparam longint SEARCH_ROUNDS = 116;
  localparam longint AFTER_ROUNDS = 48;
  localparam longint WINDOW = 8192;

  int beam;
  real look_u[$];
  real look_v[$];
  real new_u[$];
  real new_v[$];
  int new_source;
  bit [31:0] changed;

  virtual function string name();
    return "adp_repoint_aux";
  endfunction

  // Targets of the switching commit
  virtual function bit [31:0] switch_targets();
    return (32'd1 << beam) | (32'd1 << TGT_AUX);
  endfunction

  // Hook for a change committed together with the switch
  virtual task prepare_switch();
  endtask

  // Beams that the switch restarts, and whether each keeps its weights until its next post
  virtual function bit restarts(int b);
    return (aux_sel[b] & changed) != 0;
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint end_time = enable_time + (3 + SEARCH_ROUNDS + 12 + 112 + AFTER_ROUNDS + 20) * ROUND;
    longint keep_from = enable_time + (GOOD_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint good_after[MAX_USER];
    longint after_limit[MAX_USER];
    longint last_good;
    longint switch_time;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;

    wall_start = clock_seconds();
    raise_cycle_limit(600000);
    beam = (env.n_user > 2) ? 2 : 1;

    // The re-pointed beam has its own auxiliary beams; place every user, the user the beam
    // turns to, then the interferers
    default_layout();
    split_layout(beam);
    look_u = user_u;
    look_v = user_v;
    new_u = user_u;
    new_v = user_v;
    new_u[beam] = (env.n_user > 2) ? 0.127 : 0.003;
    new_v[beam] = (env.n_user > 2) ? -0.05 : 0.0;
    changed = changed_aux(look_u, look_v, new_u, new_v);
    new_scene(15);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    new_source = add_user(new_u[beam], new_v[beam], 20.0e6);
    add_interferers();
    scene.prepare();
    for (int s = 0; s <= new_source; s++) scene.track(s);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");
    dln_report::note($sformatf("%s: beam %0d re-points, AUX_CHANGED 0x%02h", name(), beam, changed
                     ));

    // Activate the first set, then load the second as shadows
    start_block();
    load_split_set("adp_weights_0.txt", look_u, look_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);
    load_split_set("adp_weights_1.txt", new_u, new_v);

    // Converge every beam on its own auxiliary beams
    env.wait_time(enable_time);
    begin_selected(reset_time);
    converge_all(enable_time, GOOD_ROUNDS, enable_time + SEARCH_ROUNDS * ROUND, good_before,
                 last_good);
    watch_until(last_good + 2048 + WINDOW);
    check_clean_solver("before the switch");

    // Switch the beam and the auxiliary set in one commit naming only the changed beams
    prepare_switch();
    switch_time = env.commit_time(1024);
    commit_changed(switch_targets(), changed, switch_time, 8'd2);
    dln_report::note($sformatf("%s: switch at %0d", name(), switch_time));

    // Wait for a post of every beam well after the switch: the restarted beams need a whole
    // window after their restart, the others only their next post
    for (int b = 0; b < env.n_user; b++) good_after[b] = -1;
    forever begin
      bit all_found = 1;
      for (int b = 0; b < env.n_user; b++) begin
        if (good_after[b] < 0)
          good_after[b] = good_post(b, switch_time, restarted(b) ? AFTER_ROUNDS : 2);
        if (good_after[b] < 0) all_found = 0;
      end
      if (all_found || env.time_now() > switch_time + (112 + AFTER_ROUNDS + 16) * ROUND) break;
      watch_step();
    end
    last_good = 0;
    for (int b = 0; b < env.n_user; b++) begin
      void'(dln_report::check(
          good_after[b] >= 0, $sformatf("beam %0d did not post after the switch", b)
      ));
      if (good_after[b] > last_good) last_good = good_after[b];
    end
    watch_until(last_good + 2048 + WINDOW + 1024);
    env.wait_cycles(800);

    // Check which beams restarted
    check_restarts(switch_time);
    check_delivery(env.horizon());
    report_run_time();

    // Hand the run to the float check
    meta("switch_time", switch_time);
    if (switch_targets() [TGT_MASK]) meta("mask_time", switch_time);
    meta("repoint_beam", beam);
    meta("new_source", new_source);
    meta("aux_changed", longint'(changed));
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("restarted_b%0d", b), restarted(b));
      meta($sformatf("keeps_b%0d", b), restarted(b) && !restarts(b));
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      meta($sformatf("post_start_b%0d", b), good_after[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask

  // Beams that restart at all, zeroed or keeping their weights
  virtual function bit restarted(int b);
    return restarts(b);
  endfunction

  // A restarted beam shows WAITING and posts only from a window after its restart; the
  // others never show WAITING and keep posting every 64 rounds
  function void check_restarts(longint switch_time);
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      dln_report::check_eq(faults_total[b], 0, $sformatf("FAULTS[%0d]", b));
      post_times(b, switch_time, times);
      if (restarted(b)) begin
        check_waiting(b, switch_time, env.time_now(), "the switch");
        if (times.size() > 0) begin
          dln_report::measure($sformatf("%s_first_post_rounds_b%0d", name(), b),
                              real'(times[0] - switch_time) / ROUND);
          void'(dln_report::check(
              times[0] - switch_time >= (WINDOW_ROUNDS - 1) * ROUND,
              $sformatf(
                  "beam %0d posted %0d samples after the switch, from a window that began before its restart",
                  b,
                  times[0] - switch_time)
          ));
          meta($sformatf("first_post_after_b%0d", b), times[0]);
        end
      end else begin
        check_not_waiting(b, switch_time - 2 * WINDOW, env.time_now(), "without a restart");
        check_posting(b, switch_time - POST_PERIOD, env.time_now() - 2048, "without a restart");
        dln_report::check_eq(event_count("skip", b, switch_time, env.time_now()), 0, $sformatf(
                             "SKIPS[%0d] after the switch", b));
      end
    end
  endfunction
endclass

`DLN_TEST(adp_repoint_aux)
