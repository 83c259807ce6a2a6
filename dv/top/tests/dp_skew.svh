// Lane skew up to 24 samples, and a gap between a lane's marked beat and the release

class dp_skew extends dp_base;
  virtual task run();
    longint switch_time;
    real worst_db;
    longint latency;
    bit [31:0] value;
    int late_lane;
    int gap_lane = 0;
    int span = 2500;

    dln_report::note("dp_skew: bring-up");
    late_lane = env.n_elem - 1;
    bring_up(mark_at + span + 2500);

    // Random skews, one lane at the supported limit
    for (int e = 0; e < env.n_elem; e++) env.lanes.skew[e] = int'(env.rng.below(20)) + 1;
    env.lanes.skew[gap_lane]  = 0;
    env.lanes.skew[late_lane] = 24;

    // The earliest lane misses beats after its marked beat, before the release
    env.lanes.add_gap(gap_lane, mark_at + 3, 4);
    env.lanes.add_gap(gap_lane, mark_at + 12, 1);

    selected[0] = gap_lane;
    selected[1] = late_lane;
    load_pass_through();
    for (int b = 2; b < env.n_user; b++) load_combination(b);
    align();
    void'(dln_report::check(
        env.model.timelines[$].last_lane == late_lane,
        "the most skewed lane was not the last to see its marked beat"
    ));
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_cycles(span);
    env.wait_cycles(800);

    // Every element must sit in its own slot
    check_outputs("skew_error_db", worst_db);
    check_latency(env.model.gen, "skew_latency_cycles", latency);

    // The 24-sample lane never fell into gaps
    env.read_reg(env.lane_reg(REG_GAPS, late_lane), value);
    dln_report::check_eq(value, 0, $sformatf("GAPS[%0d] of the 24-sample lane", late_lane));
    env.read_reg(env.lane_reg(REG_GAPS, gap_lane), value);
    dln_report::note($sformatf("GAPS[%0d] after gaps before the release: %0d", gap_lane, value));
    void'(dln_report::check(
        value == 0 || value == 5,
        $sformatf(
            "GAPS[%0d] is %0d, expected 0 or the 5 gaps before the release", gap_lane, value)
    ));
    for (int e = 0; e < env.n_elem; e++) begin
      if (e == gap_lane) continue;
      env.read_reg(env.lane_reg(REG_GAPS, e), value);
      dln_report::check_eq(value, 0, $sformatf("GAPS[%0d]", e));
      env.read_reg(env.lane_reg(REG_OVERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("OVERRUNS[%0d]", e));
      env.read_reg(env.lane_reg(REG_UNDERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("UNDERRUNS[%0d]", e));
    end
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_ALIGN_FAIL], 0, "IRQ_STATUS.ALIGN_FAIL");
    dln_report::check_eq(value[IRQ_LANE_ERR], 0, "IRQ_STATUS.LANE_ERR");
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused by the lanes");
  endtask
endclass

`DLN_TEST(dp_skew)
