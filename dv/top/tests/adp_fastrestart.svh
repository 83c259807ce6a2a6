// Restarts faster than the stated spacing test

class adp_fastrestart extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint GOOD_ROUNDS = 48;
  localparam longint SEARCH_ROUNDS = 116;
  localparam longint WINDOW = 8192;

  // Restarts come every 24 rounds, fewer than the 32 updates a subband needs to be posted,
  // so every subband of a window between two of them is held
  localparam longint FAST_ROUNDS = 24;
  localparam int RESTARTS = 3;

  // Restart spacing after which a beam posts again, counted from the restart frame
  localparam longint SPACING_ROUNDS = 114;
  localparam longint MASK_RESTART_DELAY = 240;

  virtual function string name();
    return "adp_fastrestart";
  endfunction

  virtual task run();
    int moving = (env.n_user > 2) ? 2 : 1;
    int resetting = 0;
    int drop_elem = (env.n_elem > 19) ? 19 : 5;
    longint enable_time = sync_time + ENABLE_AFTER;
    longint phase_limit = enable_time + (3 + SEARCH_ROUNDS + 12) * ROUND;
    longint end_time = phase_limit + (2 * RESTARTS * FAST_ROUNDS + SPACING_ROUNDS + 24) * ROUND;
    longint keep_from = enable_time + (GOOD_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint reset_at[RESTARTS];
    longint switch_at[RESTARTS];
    longint mask_at[RESTARTS];
    longint last_good;
    longint last_restart;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;
    real look_u[2][$];
    real look_v[2][$];
    bit [31:0] changed;

    wall_start = clock_seconds();
    raise_cycle_limit(640000);

    // One beam re-points with its own auxiliary beams, another is reset, the rest stay
    default_layout();
    split_layout(moving);
    look_u[0] = user_u;
    look_v[0] = user_v;
    look_u[1] = user_u;
    look_v[1] = user_v;
    look_u[1][moving] = (env.n_user > 2) ? 0.127 : 0.003;
    look_v[1][moving] = (env.n_user > 2) ? -0.05 : 0.0;
    changed = changed_aux(look_u[0], look_v[0], look_u[1], look_v[1]);
    new_scene(19);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    add_interferers();
    scene.prepare();
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");
    start_block();
    load_split_set("adp_weights_1.txt", look_u[1], look_v[1]);
    load_split_set("adp_weights_0.txt", look_u[0], look_v[0]);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);

    // Converge every beam
    env.wait_time(enable_time);
    begin_selected(reset_time);
    converge_all(enable_time, GOOD_ROUNDS, phase_limit - 12 * ROUND, good_before, last_good);
    watch_until(last_good + 2048 + WINDOW);
    check_clean_solver("before the restarts");

    // Reset one beam and switch the other's auxiliary beams, each every 24 rounds
    for (int i = 0; i < RESTARTS; i++) begin
      int next = (i + 1) % 2;
      if (i > 0) watch_until(switch_at[i-1] + (FAST_ROUNDS / 2) * ROUND);
      adapt(resetting, 1, 1, lambda_shift, input_shift, aux_sel[resetting], reset_at[i]);
      load_repoint_watched(moving, look_u[next], look_v[next]);
      switch_at[i] = (reset_at[i] + (FAST_ROUNDS / 2) * ROUND) & ~64'hF;
      watch_until(switch_at[i] - 2048);
      commit_changed((32'd1 << moving) | (32'd1 << TGT_AUX), changed, switch_at[i], 8'(i + 2));
      meta($sformatf("reset_at_%0d", i), reset_at[i]);
      meta($sformatf("switch_at_%0d", i), switch_at[i]);
    end

    // Mask and unmask an element every 24 rounds, restarting every beam. The first mask follows
    // the last reset by 24 rounds too, so no beam ever gets a longer gap.
    for (int i = 0; i < RESTARTS; i++) begin
      if (i == 0) watch_until(switch_at[RESTARTS-1] + (FAST_ROUNDS / 2 - 2) * ROUND);
      else watch_until(mask_at[i-1] + (FAST_ROUNDS - 2) * ROUND);
      env.write_reg(REG_MASK_SHADOW, (i % 2 == 0) ? (32'd1 << drop_elem) : 32'd0);
      mask_at[i] = env.commit_time(2048);
      env.commit_ok(32'd1 << TGT_MASK, mask_at[i], 8'(i + 10));
      meta($sformatf("mask_at_%0d", i), mask_at[i]);
    end
    last_restart = mask_at[RESTARTS-1];

    // Give every beam the stated spacing to post again
    watch_until(last_restart + MASK_RESTART_DELAY + SPACING_ROUNDS * ROUND + 1024);
    watch_until(env.time_now() + 2048 + WINDOW);
    env.wait_cycles(800);

    // Check the posts and the status of each beam
    for (int b = 0; b < env.n_user; b++) begin
      longint first_restart = (b == resetting) ? reset_at[0] : (b == moving) ? switch_at[0] :
          mask_at[0];
      longint times[$];
      dln_report::check_eq(faults_total[b], 0, $sformatf("FAULTS[%0d]", b));
      dln_report::measure($sformatf("adp_fastrestart_fast_posts_b%0d", b), real'(event_count(
                          "post", b, first_restart + 2 * ROUND, last_restart)));
      dln_report::measure($sformatf("adp_fastrestart_fast_held_b%0d", b), real'(event_count(
                          "held", b, first_restart + 2 * ROUND, last_restart)));
      post_times(b, last_restart + (WINDOW_ROUNDS - 1) * ROUND, times);
      void'(dln_report::check(
          times.size() > 0,
          $sformatf(
              "beam %0d did not post within %0d rounds of its last restart at %0d",
              b,
              SPACING_ROUNDS,
              last_restart)
      ));
      check_waiting(b, last_restart, env.time_now(), "the last of the fast restarts");
      if (times.size() > 0) begin
        dln_report::measure($sformatf("adp_fastrestart_post_rounds_b%0d", b),
                            real'(times[0] - last_restart) / ROUND);
        void'(dln_report::check(
            times[0] <= last_restart + MASK_RESTART_DELAY + SPACING_ROUNDS * ROUND + 512,
            $sformatf(
                "beam %0d posted %0d rounds after its last restart, more than the spacing of %0d",
                b,
                (times[0] - last_restart) / ROUND,
                SPACING_ROUNDS)
        ));
        meta($sformatf("first_post_after_b%0d", b), times[0]);
      end
      meta($sformatf("first_restart_b%0d", b), first_restart);
      meta($sformatf("zeroed_b%0d", b), b == resetting || b == moving);
    end
    check_delivery(env.horizon());
    report_run_time();

    // Hand the run to the float check
    meta("restarts", RESTARTS);
    meta("last_restart", last_restart);
    meta("moving_beam", moving);
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask
endclass

`DLN_TEST(adp_fastrestart)
