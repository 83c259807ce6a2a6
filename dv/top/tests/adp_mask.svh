// Masked element test

class adp_mask extends adp_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint GOOD_ROUNDS = 48;
  localparam longint SEARCH_ROUNDS = 112;
  localparam longint RECOVER_ROUNDS = 112;
  localparam longint WINDOW = 8192;

  virtual function string name();
    return "adp_mask";
  endfunction

  virtual task run();
    int drop_elem = (env.n_elem > 19) ? 19 : 5;
    longint enable_time = sync_time + ENABLE_AFTER;
    longint end_time = enable_time + (3 + SEARCH_ROUNDS + 11 + RECOVER_ROUNDS + 64 + 20) * ROUND;
    longint keep_from = enable_time + (GOOD_ROUNDS - 8) * ROUND;
    longint reset_time[MAX_USER];
    longint good_before[MAX_USER];
    longint good_after[MAX_USER];
    longint mask_time;
    longint last_good = 0;
    longint first_before = 64'sh7FFF_FFFF_FFFF_FFFF;

    // Place users and interferers, and shorten the memory so that the solver tracks the change
    default_layout();
    lambda_shift = 6;
    new_scene(11);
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

    // Converge on the full array
    env.wait_time(enable_time);
    begin_adaptation(reset_time);
    wait_good_posts(enable_time, GOOD_ROUNDS, enable_time + SEARCH_ROUNDS * ROUND, good_before);
    for (int b = 0; b < env.n_user; b++) if (good_before[b] > last_good) last_good = good_before[b];

    // Mask one element without resetting adaptation
    watch_until(last_good + 2048 + WINDOW);
    env.write_reg(REG_MASK_SHADOW, 32'd1 << drop_elem);
    mask_time = env.commit_time(1024);
    env.commit_ok(32'd1 << TGT_MASK, mask_time, 8'd2);

    // Track the change for the recovery rounds
    wait_good_posts(mask_time, RECOVER_ROUNDS, mask_time + (RECOVER_ROUNDS + 64) * ROUND,
                    good_after);
    last_good = 0;
    for (int b = 0; b < env.n_user; b++) if (good_after[b] > last_good) last_good = good_after[b];
    watch_until(last_good + 2048 + 2 * WINDOW);
    env.wait_cycles(800);

    // Check that no post went missing and nothing was skipped, as the mask resets nothing
    check_clean_solver("across the mask");
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      post_times(b, enable_time, times);
      for (int i = 1; i < times.size(); i++)
      void'(dln_report::check(
          times[i] - times[i-1] <= POST_PERIOD + 1024,
          $sformatf(
              "beam %0d missed a post between %0d and %0d (mask at %0d)",
              b,
              times[i-1],
              times[i],
              mask_time)
      ));
    end
    check_post_rhythm(enable_time);
    for (int b = 0; b < env.n_user; b++) check_no_holds(b, reset_time[b]);
    check_delivery(env.horizon());

    // Hand the run to the float check
    meta("mask_element", drop_elem);
    meta("mask_time", mask_time);
    for (int b = 0; b < env.n_user; b++) begin
      meta($sformatf("pre_start_b%0d", b), good_before[b] + 1024);
      meta($sformatf("post_start_b%0d", b), good_after[b] + 1024);
      if (good_before[b] + 1024 < first_before) first_before = good_before[b] + 1024;
    end
    dump_all(env.time_now() - 16, first_before - 1024, end_time);
  endtask
endclass

`DLN_TEST(adp_mask)
