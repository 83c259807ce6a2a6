// Masked element test

class adp_mask extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint GOOD_ROUNDS = 48;
  localparam longint SEARCH_ROUNDS = 116;
  localparam longint TRACK_ROUNDS = 192;
  localparam longint WINDOW = 8192;

  longint change_time;

  virtual function string name();
    return "adp_mask";
  endfunction

  // Drop one element at a frame boundary without resetting adaptation
  virtual task change_array();
    int drop_elem = (env.n_elem > 19) ? 19 : 5;
    env.write_reg(REG_MASK_SHADOW, 32'd1 << drop_elem);
    change_time = env.commit_time(1024);
    env.commit_ok(32'd1 << TGT_MASK, change_time, 8'd2);
    meta("mask_element", drop_elem);
    meta("mask_time", change_time);
  endtask

  // Hook for the element errors of the scene
  virtual function void configure_scene();
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint end_time = enable_time + (3 + SEARCH_ROUNDS + 12 + TRACK_ROUNDS + 64 + 20) * ROUND;
    longint keep_from = enable_time + (GOOD_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint good_after[MAX_USER];
    longint last_good;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;

    wall_start = clock_seconds();
    raise_cycle_limit(600000);

    // Place users and interferers, and adapt with a long memory
    default_layout();
    shared_layout();
    lambda_shift = 9;
    new_scene(11);
    configure_scene();
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    add_interferers();
    scene.prepare();
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);

    // Converge on the whole array
    env.wait_time(enable_time);
    begin_selected(reset_time);
    converge_all(enable_time, GOOD_ROUNDS, enable_time + SEARCH_ROUNDS * ROUND, good_before,
                 last_good);
    watch_until(last_good + 2048 + WINDOW);
    check_clean_solver("before the change");

    // Change the array; every beam restarts and keeps its weights until its next post
    change_array();
    dln_report::note($sformatf("%s: array changes at %0d", name(), change_time));

    // Track the change until each beam's last post within 256 updates of it
    converge_all(change_time, TRACK_ROUNDS, change_time + (TRACK_ROUNDS + 66) * ROUND, good_after,
                 last_good);
    watch_until(last_good + 2048 + WINDOW + 1024);
    env.wait_cycles(800);

    // Check the restart from the status and the posts
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      dln_report::check_eq(faults_total[b], 0, $sformatf("FAULTS[%0d]", b));
      check_waiting(b, change_time, env.time_now(), "the array change");
      post_times(b, change_time, times);
      if (times.size() > 0) begin
        dln_report::measure($sformatf("%s_first_post_rounds_b%0d", name(), b),
                            real'(times[0] - change_time) / ROUND);
        void'(dln_report::check(
            times[0] - change_time >= (WINDOW_ROUNDS - 1) * ROUND,
            $sformatf(
                "beam %0d posted %0d samples after the change, from a window that began before its restart",
                b,
                times[0] - change_time)
        ));
        meta($sformatf("first_post_after_b%0d", b), times[0]);
      end
      dln_report::measure($sformatf("%s_tracked_rounds_b%0d", name(), b),
                          real'(good_after[b] - change_time) / ROUND);
      void'(dln_report::check(
          good_after[b] - change_time <= 256 * ROUND + 1024,
          $sformatf(
              "beam %0d measured post at %0d is more than 256 updates after the change",
              b,
              good_after[b])
      ));
      dln_report::measure($sformatf("%s_held_b%0d", name(), b), real'(event_count(
                          "held", b, change_time, env.time_now())));
      dln_report::measure($sformatf("%s_skips_b%0d", name(), b), real'(event_count(
                          "skip", b, change_time, env.time_now())));
    end
    check_delivery(env.horizon());
    report_run_time();

    // Hand the run to the float check
    meta("change_time", change_time);
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      meta($sformatf("post_start_b%0d", b), good_after[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask
endclass

`DLN_TEST(adp_mask)
