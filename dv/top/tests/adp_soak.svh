// Commits every 50 us while every beam adapts

class adp_soak extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint GOOD_ROUNDS = 48;
  localparam longint SEARCH_ROUNDS = 116;
  localparam longint PERIOD = 23040;
  localparam int COMMITS = 8;
  localparam int REFUSED_AFTER = 3;
  localparam longint WINDOW = 8192;

  virtual function string name();
    return "adp_soak";
  endfunction

  virtual task run();
    int beam = (env.n_user > 2) ? 2 : 1;
    longint enable_time = sync_time + ENABLE_AFTER;
    longint series_limit = enable_time + (3 + SEARCH_ROUNDS + 12) * ROUND;
    longint end_time = series_limit + COMMITS * PERIOD + 24 * ROUND;
    longint keep_from = enable_time + (GOOD_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint good_during[MAX_USER];
    longint commit_at[COMMITS];
    longint last_good;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;
    real look_u[2][$];
    real look_v[2][$];
    bit [31:0] changed;
    bit [31:0] targets;
    bit [3:0] code;
    ctl_state_t state;

    wall_start = clock_seconds();
    raise_cycle_limit(600000);

    // The re-pointed beam has its own auxiliary beams and swings between two directions
    default_layout();
    split_layout(beam);
    look_u[0] = user_u;
    look_v[0] = user_v;
    look_u[1] = user_u;
    look_v[1] = user_v;
    look_u[1][beam] = (env.n_user > 2) ? 0.127 : 0.003;
    look_v[1][beam] = (env.n_user > 2) ? -0.05 : 0.0;
    changed = changed_aux(look_u[0], look_v[0], look_u[1], look_v[1]);
    targets = (32'd1 << beam) | (32'd1 << TGT_AUX);
    new_scene(17);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    void'(add_user(look_u[1][beam], look_v[1][beam], 20.0e6));
    add_interferers();
    scene.prepare();
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");
    dln_report::note($sformatf(
                     "%s: beam %0d re-points every %0d samples, AUX_CHANGED 0x%02h",
                     name(),
                     beam,
                     PERIOD,
                     changed
                     ));

    // Activate the first set and write both sets for the float check
    start_block();
    load_split_set("adp_weights_1.txt", look_u[1], look_v[1]);
    load_split_set("adp_weights_0.txt", look_u[0], look_v[0]);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);

    // Converge every beam
    env.wait_time(enable_time);
    begin_selected(reset_time);
    converge_all(enable_time, GOOD_ROUNDS, series_limit - 12 * ROUND, good_before, last_good);
    watch_until(last_good + 2048 + WINDOW);
    check_clean_solver("before the commits");

    // Re-point every 50 us: load the beam and the auxiliary set, then commit
    for (int i = 0; i < COMMITS; i++) begin
      int next = (i + 1) % 2;
      if (i > 0) watch_until(commit_at[i-1] + 512);
      load_repoint_watched(beam, look_u[next], look_v[next]);
      commit_at[i] = (i == 0) ? env.commit_time(1024) : commit_at[i-1] + PERIOD;
      dln_report::note($sformatf(
                       "%s: commit %0d of %0d at %0d", name(), i + 1, COMMITS, commit_at[i]));
      commit_changed(targets, changed, commit_at[i], 8'(i + 2));
      meta($sformatf("commit_time_%0d", i), commit_at[i]);

      // Ask once for a commit that must be refused, and check that it changed nothing
      if (i == REFUSED_AFTER) begin
        read_state(state);
        env.commit(32'd1 << beam, commit_at[i] + 16, 8'hEE, code);
        dln_report::check_eq(code, CODE_PENDING, "commit of a pending beam");
        expect_state(state, "refused commit");
      end
    end

    // Let each steady beam post at least once more inside the series, then drain
    watch_until(commit_at[COMMITS-1] + 2 * ROUND);
    env.wait_cycles(800);
    for (int b = 0; b < env.n_user; b++) begin
      good_during[b] = good_post(b, commit_at[0], 64);
      if (b == beam) continue;
      void'(dln_report::check(
          good_during[b] > 0 && good_during[b] + 2048 + WINDOW + 1024 < commit_at[COMMITS-1],
          $sformatf(
              "beam %0d has no post with room for a window inside the series", b)
      ));
    end

    // Check the steady beams, then the swinging beam
    for (int b = 0; b < env.n_user; b++) begin
      dln_report::check_eq(faults_total[b], 0, $sformatf("FAULTS[%0d]", b));
      dln_report::measure($sformatf("adp_soak_posts_b%0d", b), real'(event_count(
                          "post", b, commit_at[0], env.time_now())));
      if (b == beam) begin
        longint seen_first;
        longint seen_last;
        event_span("waiting", b, commit_at[1], env.time_now(), seen_first, seen_last);
        void'(dln_report::check(
            seen_first >= 0 && seen_last > commit_at[COMMITS-1] - 4096,
            $sformatf(
                "beam %0d did not stay WAITING while it restarted every 50 us", b)
        ));
        continue;
      end
      check_not_waiting(b, commit_at[0] - 2 * WINDOW, env.time_now(),
                        "with its auxiliary beams unchanged");
      check_posting(b, commit_at[0] - POST_PERIOD, env.time_now() - 2048, "while the commits ran");
      dln_report::check_eq(event_count("skip", b, commit_at[0], env.time_now()), 0, $sformatf(
                           "SKIPS[%0d] while the commits ran", b));
    end
    check_delivery(env.horizon());
    report_run_time();

    // Hand the run to the float check
    meta("commits", COMMITS);
    meta("period", PERIOD);
    meta("repoint_beam", beam);
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      meta($sformatf("post_start_b%0d", b), good_during[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask
endclass

`DLN_TEST(adp_soak)
