// Smoke test: alignment, one pass-through commit, a few output blocks

class dp_smoke extends dp_base;
  virtual task run();
    real worst_db;
    longint latency;
    longint switch_time;
    dln_report::note("dp_smoke: bring-up");
    bring_up(4000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();

    // Commit the pass-through weights
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_time(switch_time + 1600);
    env.wait_cycles(800);
    check_outputs("smoke_error_db", worst_db);
    check_latency(env.model.gen, "smoke_latency_cycles", latency);
  endtask
endclass

`DLN_TEST(dp_smoke)
