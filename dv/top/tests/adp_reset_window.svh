// Reset inside a post window test

class adp_reset_window extends adp_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint WINDOW = 8192;

  virtual function string name();
    return "adp_reset_window";
  endfunction

  virtual task run();
    int beam = (env.n_user > 2) ? 2 : 1;
    longint enable_time = sync_time + ENABLE_AFTER;
    longint end_time = enable_time + (3 + 114 + 192 + 24) * ROUND;
    longint keep_from = enable_time + (3 + 48 + 190) * ROUND;
    longint reset_time[MAX_USER];
    longint good[MAX_USER];
    longint first_post;
    longint window_reset;
    longint floor_on;
    longint floor_off;
    longint legit_post = -1;
    longint times[$];

    // Place users and interferers, steer and commit
    default_layout();
    new_scene(9);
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

    // Converge until a post that carries weights. A post less than 48 rounds after the reset
    // can hold every subband, because their problems have fewer than 32 updates.
    env.wait_time(enable_time);
    begin_adaptation(reset_time);
    wait_good_posts(enable_time, 48, enable_time + 118 * ROUND, good);
    first_post = good[beam];

    // Reset the beam halfway through its next window
    watch_until(first_post + (64 - WINDOW_ROUNDS / 2) * ROUND);
    adapt(beam, 1, 1, lambda_shift, input_shift, all_aux(), window_reset);
    watch_until(window_reset + 3 * ROUND);

    // Check that the window in progress does not post
    watch_until(first_post + 66 * ROUND);
    post_times(beam, window_reset, times);
    void'(dln_report::check(
        times.size() == 0,
        $sformatf(
            "beam %0d posted at %0d from the window its reset at %0d aborted",
            beam,
            times.size() > 0 ? times[0] : 0,
            window_reset)
    ));

    // Hold every subband at the next back-substitution, then let the one after post
    env.write_reg(REG_R_FLOOR, R_FLOOR_ALL);
    floor_on = env.time_now();
    watch_until(first_post + 130 * ROUND);
    env.write_reg(REG_R_FLOOR, R_FLOOR_RESET);
    floor_off = env.time_now();
    dln_report::check_eq(event_count("held", beam, floor_on, floor_off), N_SUB, $sformatf(
                         "HELD[%0d] while R_FLOOR held every subband", beam));
    watch_until(first_post + 194 * ROUND);
    post_times(beam, floor_off, times);
    if (times.size() > 0) legit_post = times[0];
    void'(dln_report::check(
        legit_post > 0, $sformatf("beam %0d did not post after R_FLOOR came back", beam)
    ));
    watch_until(legit_post + 2048 + 2 * WINDOW);
    env.wait_cycles(800);
    check_clean_solver("around the reset");
    dln_report::check_eq(event_count("held", beam, floor_off, env.time_now()), 0, $sformatf(
                         "HELD[%0d] after R_FLOOR came back", beam));
    check_delivery(env.horizon());

    // Hand the run to the float check
    meta("beam", beam);
    meta("first_post", first_post);
    meta("window_reset", window_reset);
    meta("floor_on", floor_on);
    meta("floor_off", floor_off);
    meta("legit_post", legit_post);
    dump_all(env.time_now() - 16);
  endtask
endclass

`DLN_TEST(adp_reset_window)
