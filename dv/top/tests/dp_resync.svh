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

  // Realign with one lane's copy of the first new mark late by more than the FIFO depth. The
  // other lanes fill and restart the search, the late lane then fills alone on its late copy,
  // and every lane releases on a second mark.
  task realign_overrun(longint new_sync_time, int late_lane);
    bit [31:0] status;
    int first = int'(env.lanes.link_time) + 100;
    int second = first + 200;
    longint first_cycle = longint'(env.lanes.present_cycle(0, first));
    for (int e = 0; e < env.n_elem; e++) env.lanes.mark[e][(e == late_lane) ? first + 40 : first] = 1'b1;
    env.lanes.mark_all(second);
    env.set_sync_time(new_sync_time);
    env.model.align_restarts.delete();
    env.pulse_sync(8);
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status, 32'h3 | (32'(4'(env.model.gen)) << 4), "STATUS while aligning");

    // Both restarts and the release against the model, and the model against the stimulus
    env.wait_running();
    dln_report::check_eq(env.model.align_restarts.size(), 2, "model restarts of the late mark");
    if (env.model.align_restarts.size() == 2) begin
      dln_report::check_eq(env.model.align_restarts[0] - first_cycle, 32,
                           "cycles from the first mark to the first restart");
      dln_report::check_eq(env.model.align_restarts[1] - first_cycle, 72,
                           "cycles from the first mark to the second restart");
    end
    for (int e = 0; e < env.n_elem; e++) begin
      dln_report::check_eq(env.model.align_overruns[e], 1, $sformatf(
                           "model overruns of lane %0d", e));
      dln_report::check_eq(env.model.timelines[$].mark_index[e], second, $sformatf(
                           "model release mark of lane %0d", e));
      void'(dln_report::check(env.lanes.accepted(e, second), $sformatf(
                              "lane %0d did not take its marked beat %0d", e, second)));
    end
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status, 32'h5 | (32'(4'(env.model.gen)) << 4), "STATUS after the release");
    check_time();
    check_refused("late mark");

    // Counters and interrupt bits: overruns before the release are alignment failures only
    for (int e = 0; e < env.n_elem; e++) begin
      bit [31:0] value;
      env.read_reg(env.lane_reg(REG_OVERRUNS, e), value);
      dln_report::check_eq(value, env.model.take_align_overruns(e), $sformatf("OVERRUNS[%0d]", e));
      env.read_reg(env.lane_reg(REG_UNDERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("UNDERRUNS[%0d]", e));
    end
    env.read_reg(REG_IRQ_STATUS, status);
    dln_report::check_eq(status[IRQ_ALIGN_FAIL], env.model.irq_status[IRQ_ALIGN_FAIL],
                         "IRQ_STATUS.ALIGN_FAIL after the late mark");
    dln_report::check_eq(status[IRQ_LANE_ERR], 0, "IRQ_STATUS.LANE_ERR after the late mark");
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_ALIGN_FAIL);
    env.model.irq_status[IRQ_ALIGN_FAIL] = 1'b0;
  endtask

  virtual task run();
    longint switch_time;
    real worst_db;
    longint latency[4];
    int span = 1200;

    dln_report::note("dp_resync: bring-up");
    bring_up(mark_at + 6 * span + 4000);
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

    // Realignment that overruns twice before it releases
    dln_report::note("dp_resync: realign with one lane's mark late by more than the FIFO depth");
    realign_overrun(64'h0000_0004_0030_0000, env.n_elem - 3);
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
    for (int g = 1; g <= 4; g++)
      check_latency(g, $sformatf("resync_latency_gen%0d", g), latency[g-1]);
    dln_report::check_eq(latency[1], latency[0], "latency of the second timeline");
    dln_report::check_eq(latency[2], latency[0], "latency of the third timeline");
    dln_report::check_eq(latency[3], latency[0], "latency of the fourth timeline");
  endtask
endclass

`DLN_TEST(dp_resync)
