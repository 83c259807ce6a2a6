// Canceller convergence test

class adp_converge extends adp_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint SPARE_ROUNDS = 40;
  longint measure_rounds = 256;

  virtual function string name();
    return "adp_converge";
  endfunction

  // Hook for variants of the scene
  virtual function void configure();
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint measure_time;
    longint end_time;
    longint reset_time[MAX_USER];
    int min_posts;
    int max_posts;

    // Place a user on every beam, a CW and a wideband interferer
    default_layout();
    configure();
    measure_time = enable_time + measure_rounds * ROUND;
    end_time = measure_time + SPARE_ROUNDS * ROUND;
    min_posts = int'((measure_rounds + SPARE_ROUNDS - 82) / 64) + 1;
    max_posts = int'((measure_rounds + SPARE_ROUNDS + 63) / 64);
    new_scene(1);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    add_interferers();
    scene.prepare();
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_time) + 4000, measure_time - 2048, (SPARE_ROUNDS + 2) * ROUND);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");

    // Steer the users, null their directions in the auxiliary beams and commit both
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);

    // Enable and reset every beam, then watch the solver
    env.wait_time(enable_time);
    begin_adaptation(reset_time);
    watch_until(end_time);
    env.wait_cycles(800);

    // Check the counters, the holds and the post rhythm
    check_clean_solver("during convergence");
    check_post_rhythm(enable_time);
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      post_times(b, reset_time[b], times);
      void'(dln_report::check(
          posts_total[b] >= min_posts && posts_total[b] <= max_posts,
          $sformatf(
              "beam %0d posted %0d times in %0d rounds, expected %0d to %0d",
              b,
              posts_total[b],
              measure_rounds + SPARE_ROUNDS,
              min_posts,
              max_posts)
      ));
      if (times.size() > 0) begin
        dln_report::measure($sformatf("adp_first_post_rounds_b%0d", b),
                            real'(times[0] - reset_time[b]) / ROUND);
        void'(dln_report::check(
            times[0] - reset_time[b] >= (WINDOW_ROUNDS - 1) * ROUND,
            $sformatf(
                "beam %0d posted %0d samples after its reset, before a whole window could pass",
                b,
                times[0] - reset_time[b])
        ));
      end
      dln_report::measure($sformatf("adp_held_b%0d", b), real'(held_total[b]));
      check_no_holds(b, reset_time[b]);
    end
    check_delivery(env.horizon());

    // Hand the run to the float check
    meta("measure_time", measure_time);
    meta("updates", measure_rounds);
    dump_all(env.time_now() - 16);
  endtask
endclass

`DLN_TEST(adp_converge)
