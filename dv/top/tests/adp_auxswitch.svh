// Auxiliary set switch test

class adp_auxswitch extends adp_base;
  localparam longint ENABLE_AFTER = 8192;
  localparam longint BEFORE_ROUNDS = 48;
  localparam longint AFTER_ROUNDS = 144;
  localparam longint WINDOW = 8192;

  virtual function string name();
    return "adp_auxswitch";
  endfunction

  virtual task run();
    int beam = (env.n_user > 2) ? 2 : 1;
    real new_u = (env.n_user > 2) ? 0.127 : 0.003;
    real new_v = (env.n_user > 2) ? -0.05 : 0.0;
    real look_u[$];
    real look_v[$];
    longint enable_time = sync_time + ENABLE_AFTER;
    longint switch_limit = enable_time + (3 + BEFORE_ROUNDS + 64 + 12) * ROUND;
    longint end_time = switch_limit + (AFTER_ROUNDS + 64 + 20) * ROUND;
    longint keep_from = enable_time + (BEFORE_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint good_after[MAX_USER];
    longint switch_time;
    longint last_good = 0;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;
    int new_source;

    // Place every user, the user the beam turns to, then the interferers
    default_layout();
    new_scene(3);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    new_source = add_user(new_u, new_v, 20.0e6);
    add_interferers();
    scene.prepare();
    for (int s = 0; s <= new_source; s++) scene.track(s);
    fill_scene(link_index(end_time) + 4000, keep_from, end_time - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");

    // Activate the first set, then load the re-pointed beam and the second set as shadows
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);
    look_u = user_u;
    look_v = user_v;
    look_u[beam] = new_u;
    look_v[beam] = new_v;
    if (env.n_elem == 32) begin
      aux_u = '{-0.6, -0.2, 0.2, 0.6, -0.3, 0.3, 0.0, 0.7};
      aux_v = '{0.15, 0.15, 0.15, 0.15, 0.75, 0.75, 0.45, 0.5};
    end else begin
      aux_u = '{-0.6, -0.1, 0.45, 0.8};
    end
    load_weight_set("adp_weights_1.txt", look_u, look_v);

    // Converge on the first set
    env.wait_time(enable_time);
    begin_adaptation(reset_time);
    wait_good_posts(enable_time, BEFORE_ROUNDS, switch_limit - 12 * ROUND, good_before);
    for (int b = 0; b < env.n_user; b++) if (good_before[b] > last_good) last_good = good_before[b];

    // Switch the beam and the auxiliary set in one commit
    watch_until(last_good + 2048 + WINDOW);
    switch_time = env.commit_time(1024);
    env.commit_ok((32'd1 << beam) | (32'd1 << TGT_AUX), switch_time, 8'd2);

    // Converge again on the second set
    wait_good_posts(switch_time, AFTER_ROUNDS, switch_time + (AFTER_ROUNDS + 64) * ROUND,
                    good_after);
    last_good = 0;
    for (int b = 0; b < env.n_user; b++) if (good_after[b] > last_good) last_good = good_after[b];
    watch_until(last_good + 2048 + 2 * WINDOW);
    env.wait_cycles(800);

    // Check that no beam posts from a window that began before the switch
    check_clean_solver("around the auxiliary switch");
    check_post_rhythm(enable_time);
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      check_no_holds(b, reset_time[b], switch_time);
      check_no_holds(b, switch_time);
      post_times(b, switch_time, times);
      if (times.size() == 0) continue;
      dln_report::measure($sformatf("adp_switch_first_post_rounds_b%0d", b),
                          real'(times[0] - switch_time) / ROUND);
      void'(dln_report::check(
          times[0] - switch_time >= (WINDOW_ROUNDS - 1) * ROUND,
          $sformatf(
              "beam %0d posted %0d samples after the auxiliary switch, from a window that began before it",
              b,
              times[0] - switch_time)
      ));
      meta($sformatf("first_post_after_b%0d", b), times[0]);
    end
    check_delivery(env.horizon());

    // Hand the run to the float check
    meta("switch_time", switch_time);
    meta("repoint_beam", beam);
    meta("new_source", new_source);
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      meta($sformatf("post_start_b%0d", b), good_after[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask
endclass

`DLN_TEST(adp_auxswitch)
