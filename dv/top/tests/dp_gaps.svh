// Gaps and link drops after release: zeros in place, counters, no slip

class dp_gaps extends dp_base;
  virtual task run();
    longint switch_time;
    longint first;
    bit [31:0] value;
    real worst_db;
    int single_lane = 1;
    int burst_lane = 2;
    int drop_lane;
    int expected_gaps[MAX_ELEM];
    int expected_drops[MAX_ELEM];
    int drop_cycles = 32;
    int span = 3000;
    int gaps_read = 0;

    dln_report::note("dp_gaps: bring-up");
    drop_lane = env.n_elem - 2;
    bring_up(mark_at + span + 2500);
    first = mark_at + 600;
    foreach (expected_gaps[e]) begin
      expected_gaps[e]  = 0;
      expected_drops[e] = 0;
    end

    // Single missing beats on one lane
    for (int i = 0; i < 24; i++) begin
      env.lanes.add_gap(single_lane, int'(first) + 97 * i + int'(env.rng.below(60)), 1);
      expected_gaps[single_lane]++;
    end

    // Short runs of two to five on another
    for (int i = 0; i < 12; i++) begin
      int run_length = 2 + int'(env.rng.below(4));
      env.lanes.add_gap(burst_lane, int'(first) + 181 * i, run_length);
      expected_gaps[burst_lane] += run_length;
    end

    // Runs around the link-drop length, then a long drop
    env.lanes.add_gap(drop_lane, int'(first) + 100, drop_cycles - 1);
    env.lanes.add_gap(drop_lane, int'(first) + 300, drop_cycles);
    env.lanes.add_gap(drop_lane, int'(first) + 600, 300);
    expected_gaps[drop_lane] = drop_cycles - 1 + drop_cycles + 300;
    expected_drops[drop_lane] = 2;

    // Beams 0 and 1 carry the gapped lanes, the rest the dropped one and a mix
    selected[0] = single_lane;
    selected[1] = (env.n_user > 2) ? burst_lane : drop_lane;
    if (env.n_user > 2) selected[2] = drop_lane;
    if (env.n_user > 3) selected[3] = 0;
    env.write_reg(REG_LINK_DROP_CYCLES, drop_cycles);
    env.write_reg(REG_IRQ_ENABLE, 32'h3FF);
    load_pass_through();
    if (env.n_user > 3) load_combination(3);
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);

    // Run past every gap, then drain
    env.wait_cycles(span);
    all_ready();
    env.wait_cycles(800);
    check_outputs("gaps_error_db", worst_db);

    // Counters match the gaps that were made
    for (int e = 0; e < env.n_elem; e++) begin
      env.read_reg(env.lane_reg(REG_GAPS, e), value);
      dln_report::check_eq(value, expected_gaps[e], $sformatf("GAPS[%0d]", e));
      gaps_read += int'(value);
      env.read_reg(env.lane_reg(REG_LINK_DROPS, e), value);
      dln_report::check_eq(value, expected_drops[e], $sformatf("LINK_DROPS[%0d]", e));
      env.read_reg(env.lane_reg(REG_UNDERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("UNDERRUNS[%0d]", e));
      env.read_reg(env.lane_reg(REG_OVERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("OVERRUNS[%0d]", e));
    end
    dln_report::measure("gaps_counted", real'(gaps_read));
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_LINK_DROP], 1, "IRQ_STATUS.LINK_DROP");
    dln_report::check_eq(value[IRQ_LANE_ERR], 0, "IRQ_STATUS.LANE_ERR");
    dln_report::check_eq(sys_irq(), 1, "irq_o with LINK_DROP enabled");

    // Clearing the flag drops the interrupt
    env.write_reg(REG_IRQ_STATUS, value);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_LINK_DROP], 0, "IRQ_STATUS.LINK_DROP after W1C");
    env.wait_cycles(2);
    dln_report::check_eq(sys_irq(), value != 0, "irq_o after clearing");
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused by the lanes");
  endtask

  function bit sys_irq();
    return env.sys.irq === 1'b1;
  endfunction
endclass

`DLN_TEST(dp_gaps)
