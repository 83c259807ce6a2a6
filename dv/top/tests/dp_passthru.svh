// Pass-through and combined weights on wideband noise, latency across commits

class dp_passthru extends dp_base;
  virtual task run();
    real worst_db;
    longint latency;
    longint switch_time;
    int span = 1200;

    dln_report::note("dp_passthru: bring-up");
    bring_up(mark_at + 6 * span + 2000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();

    // Epoch 1: beam b carries element b
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_time(switch_time + span);

    // Epoch 2: every beam sums all elements with unit-norm weights
    dln_report::note("dp_passthru: combined weights");
    for (int b = 0; b < env.n_user; b++) load_combination(b);
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd2);
    env.wait_time(switch_time + span);

    // Epoch 3: beam b carries one of the last elements
    dln_report::note("dp_passthru: last elements");
    for (int b = 0; b < env.n_user; b++) selected[b] = env.n_elem - 1 - b;
    load_pass_through();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd3);
    env.wait_time(switch_time + span);
    env.wait_cycles(800);

    // Compare with the time-domain model
    check_outputs("passthru_error_db", worst_db);
    check_latency(env.model.gen, "latency_cycles", latency);
    check_clean_lanes();
  endtask
endclass

`DLN_TEST(dp_passthru)
