// Shadow loads and commits every 50 us while every beam runs

class dp_soak extends dp_base;
  virtual task run();
    real worst_db;
    longint latency;
    longint switch_time;
    bit [31:0] targets;
    int period = 23040;
    int n_commit = 6;

    dln_report::note("dp_soak: bring-up");
    bring_up(mark_at + (n_commit + 1) * period + 3000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);

    // Reload every user beam and commit 50 us after the last commit, with the auxiliary set
    // in every second commit
    for (int i = 0; i < n_commit; i++) begin
      env.wait_time(switch_time + period - 6000);
      for (int b = 0; b < env.n_user; b++) selected[b] = (selected[b] + 1 + b) % env.n_elem;
      load_pass_through();
      targets = env.all_user_targets();
      if (i % 2 == 1) targets |= 32'(1) << TGT_AUX;
      switch_time += period;
      dln_report::note($sformatf("dp_soak: commit %0d of %0d at %0d", i + 1, n_commit, switch_time));
      env.commit_ok(targets, switch_time, 8'(i + 2));
    end
    env.wait_time(switch_time + 1200);
    env.wait_cycles(800);

    // Every block against the model, one latency over all epochs
    check_outputs("soak_error_db", worst_db);
    check_latency(env.model.gen, "soak_latency_cycles", latency);
    check_clean_lanes();
  endtask
endclass

`DLN_TEST(dp_soak)
