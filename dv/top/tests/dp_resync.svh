// Re-sync while running: old blocks delivered exactly or counted, DISC on each new timeline

class dp_resync extends dp_base;
  // Realign on new marks that arrive a given number of cycles after the pulse
  task realign(longint new_sync_time, int delay);
    bit [31:0] status;
    env.set_sync_time(new_sync_time);
    env.lanes.mark_all(int'(env.lanes.link_time) + delay);
    env.pulse_sync(8);
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status[STATUS_RUNNING], 0, "STATUS.RUNNING while realigning");
    env.wait_running();
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status[STATUS_RUNNING], 1, "STATUS.RUNNING after the release");
    dln_report::check_eq(status[7:4], 4'(env.model.gen), "STATUS.GEN after the release");
    check_time();
  endtask

  virtual task run();
    longint switch_time;
    real worst_db;
    longint latency[3];
    int span = 1200;

    dln_report::note("dp_resync: bring-up");
    bring_up(mark_at + 4 * span + 4000);
    for (int b = 0; b < env.n_user; b++) selected[b] = (5 * b + 3) % env.n_elem;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_time(switch_time + span);

    // Long realignment: the fill frames complete every old block
    dln_report::note("dp_resync: realign with a long gap");
    realign(64'h0000_0000_0010_0000, 400);
    env.wait_cycles(span);

    // Short realignment: the old timeline's last blocks are dropped and counted
    dln_report::note("dp_resync: realign with a short gap");
    realign(64'h0000_0003_0020_0000, 40);
    env.wait_cycles(span);
    env.wait_cycles(800);

    // Blocks, DISC, drop counts and data
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      int counted;
      real db;
      env.check_beam(b, env.horizon(), result);
      read_out_drop(b, counted);
      db = env.error_db(result);
      dln_report::note($sformatf(
                       "beam %0d: %0d delivered, %0d dropped at a timeline end, OUT_DROP %0d, error %0.1f dB",
                       b,
                       result.delivered,
                       result.end_drops,
                       counted,
                       db
                       ));
      dln_report::check_eq(counted, result.end_drops + result.skid_drops, $sformatf(
                           "OUT_DROP[%0d]", b));
      void'(dln_report::check(
          result.end_drops > 0,
          $sformatf(
              "beam %0d: the short realignment dropped nothing in the model", b)
      ));
      void'(dln_report::check(db <= -60.0, $sformatf("beam %0d error %0.1f dB", b, db)));
      if (b == 0) dln_report::measure("resync_end_drops", real'(counted));
    end

    // Same latency on every timeline
    for (int g = 1; g <= 3; g++)
      check_latency(g, $sformatf("resync_latency_gen%0d", g), latency[g-1]);
    dln_report::check_eq(latency[1], latency[0], "latency of the second timeline");
    dln_report::check_eq(latency[2], latency[0], "latency of the third timeline");
  endtask
endclass

`DLN_TEST(dp_resync)
