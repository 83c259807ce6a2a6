// All-zero auxiliary beams test

class adp_zeroaux extends adp_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint ZERO_ROUNDS = 140;
  localparam longint LIVE_ROUNDS = 100;

  virtual function string name();
    return "adp_zeroaux";
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint zero_end = enable_time + ZERO_ROUNDS * ROUND;
    longint end_time = zero_end + LIVE_ROUNDS * ROUND;
    longint reset_time[MAX_USER];
    longint switch_time;
    longint horizon;
    int min_windows = int'((ZERO_ROUNDS - 3 - 82) / 64) + 1;
    int max_windows = int'((ZERO_ROUNDS + 63) / 64);

    // Place users and interferers, and let each user beam pass one element
    default_layout();
    new_scene(5);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    add_interferers();
    scene.prepare();
    fill_scene(link_index(end_time) + 4000, 0, 0);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples");
    start_block();
    for (int b = 0; b < env.n_user; b++) selected[b] = (2 * b + 1) % env.n_elem;
    load_pass_through();
    align();
    commit_settled(env.all_user_targets(), 8'd1);

    // Adapt on auxiliary beams that are all zero, as after reset
    env.wait_time(enable_time);
    begin_adaptation(reset_time);
    watch_until(zero_end);

    // Check that the weights held at zero, so that every beam still equals its main beam
    check_clean_solver("with zero auxiliary beams");
    for (int b = 0; b < env.n_user; b++) begin
      dln_report::measure($sformatf("adp_zero_posts_b%0d", b), real'(posts_total[b]));
      dln_report::measure($sformatf("adp_zero_held_b%0d", b), real'(held_total[b]));
      void'(dln_report::check(
          held_total[b] >= N_SUB * min_windows && held_total[b] <= N_SUB * (max_windows + 1),
          $sformatf(
              "beam %0d held %0d subbands in %0d rounds, expected all %0d of each of %0d to %0d back-substitutions",
              b,
              held_total[b],
              ZERO_ROUNDS,
              N_SUB,
              min_windows,
              max_windows)
      ));
      void'(dln_report::check(
          posts_total[b] <= max_windows,
          $sformatf(
              "beam %0d counted %0d posts in %0d rounds", b, posts_total[b], ZERO_ROUNDS)
      ));
    end
    horizon = env.horizon();
    check_flat_outputs(horizon, "adp_zero_error_db");

    // Switch in auxiliary beams that see the interferers, then check that adaptation acts
    load_weight_set("adp_weights_1.txt", user_u, user_v);
    switch_time = env.commit_time(1024);
    env.commit_ok(32'd1 << TGT_AUX, switch_time, 8'd2);
    watch_until(switch_time - 512);
    clear_totals();
    watch_until(switch_time + 3 * ROUND);
    watch_until(end_time);
    env.wait_cycles(800);
    check_clean_solver("after the auxiliary switch");
    for (int b = 0; b < env.n_user; b++) check_no_holds(b, switch_time);
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      int blocks;
      real error_db;
      post_times(b, switch_time, times);
      void'(dln_report::check(
          times.size() > 0, $sformatf("beam %0d never posted after the auxiliary switch", b)
      ));
      if (times.size() == 0) continue;
      error_db = range_error_db(b, switch_time, times[0] - 2048, blocks);
      dln_report::measure($sformatf("adp_live_main_error_db_b%0d", b), error_db);
      void'(dln_report::check(
          blocks > 0 && error_db <= -60.0,
          $sformatf(
              "beam %0d differs from its main beam by %0.1f dB before its first post", b, error_db)
      ));
      error_db = range_error_db(b, times[0] + 1024, env.horizon(), blocks);
      dln_report::measure($sformatf("adp_live_cancel_db_b%0d", b), error_db);
      void'(dln_report::check(
          blocks > 0 && error_db >= -20.0,
          $sformatf(
              "beam %0d still equals its main beam after a post (%0.1f dB), the canceller did nothing",
              b,
              error_db)
      ));
    end
    dump_events();
  endtask

  // Compare every block up to the horizon with the pass-through model
  task check_flat_outputs(longint horizon, string label);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      real error_db;
      env.check_beam(b, horizon, result);
      error_db = env.error_db(result);
      dln_report::measure($sformatf("%s_b%0d", label, b), error_db);
      void'(dln_report::check(
          result.data_blocks > 0 && error_db <= -60.0,
          $sformatf(
              "beam %0d differs from its main beam by %0.1f dB over %0d blocks",
              b,
              error_db,
              result.data_blocks)
      ));
      void'(dln_report::check(
          result.worst_block_db <= -50.0,
          $sformatf(
              "beam %0d block %0d differs from its main beam by %0.1f dB",
              b,
              result.worst_block_tag,
              result.worst_block_db)
      ));
    end
  endtask
endclass

`DLN_TEST(adp_zeroaux)
