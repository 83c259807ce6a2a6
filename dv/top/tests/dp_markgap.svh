// Lost beats at expected mark slots among ordinary gaps: gaps and missed marks only

class dp_markgap extends dp_lane_base;
  int drop_cycles = 100;

  // Lose beats from first to first + count - 1 on a lane and expect their counts
  function void lose(int lane, int first, int count);
    env.lanes.add_gap(lane, first, count);
    expected_gaps[lane] += count;
    for (int n = first; n < first + count; n++) if (is_mark(n)) expected_missed[lane]++;
    if (count >= drop_cycles) expected_drops[lane]++;
  endfunction

  // Ordinary single gaps away from the marks
  function void scatter(int lane, int first, int last, int count);
    int placed = 0;
    while (placed < count) begin
      int n = first + int'(env.rng.below(last - first));
      if (is_mark(n - 1) || is_mark(n) || is_mark(n + 1) || env.lanes.hole[lane][n]) continue;
      lose(lane, n, 1);
      placed++;
    end
  endfunction

  // One period of lost marks on several lanes, checked after it has passed
  task gap_phase(string label);
    int base = next_mark(int'(env.lanes.link_time) + 3 * period);
    int lane_single = 1 % env.n_elem;
    int lane_run = 2 % env.n_elem;
    int lane_twice = 4 % env.n_elem;
    int lane_beside = 6 % env.n_elem;
    int lane_drop = env.n_elem - 1;
    int span = 12 * period;
    bit [31:0] value;

    // A lost marked beat, a short run over a mark, two marks in a row, neighbours of a mark,
    // and a link drop over several marks
    lose(lane_single, base, 1);
    lose(lane_run, base + period - 2, 5);
    lose(lane_twice, base + 2 * period, 1);
    lose(lane_twice, base + 3 * period, 1);
    lose(lane_beside, base + 4 * period - 1, 1);
    lose(lane_beside, base + 4 * period + 1, 1);
    lose(lane_drop, base + 5 * period - 10, 2 * period + 40);
    for (int e = 0; e < env.n_elem; e++) scatter(e, base - period, base + span, 6);
    dln_report::note($sformatf(
                     "%s: lost marks from link index %0d, missed marks expected %0d %0d %0d %0d %0d",
                     label,
                     base,
                     expected_missed[lane_single],
                     expected_missed[lane_run],
                     expected_missed[lane_twice],
                     expected_missed[lane_beside],
                     expected_missed[lane_drop]
                     ));
    while (int'(env.lanes.link_time) < base + span + 2 * period) @(posedge env.sys.clk);
    check_lane_counters(label);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_LANE_ERR], 0, $sformatf("%s: IRQ_STATUS.LANE_ERR", label));
    dln_report::check_eq(value[IRQ_LINK_DROP], 1, $sformatf("%s: IRQ_STATUS.LINK_DROP", label));
    env.write_reg(REG_IRQ_STATUS, value);
  endtask

  virtual task run();
    longint switch_time;
    real worst_db;
    bit [31:0] value;

    started_cycle = longint'(env.cycle());
    period = 64;
    dln_report::note("dp_markgap: bring-up with marks every 64 samples");
    bring_up(12000);
    clear_expected();
    mark_periodic(period);
    env.write_reg(REG_LANE_MARK_PERIOD, period);
    env.write_reg(REG_LINK_DROP_CYCLES, drop_cycles);
    env.write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_LANE_ERR);
    for (int b = 0; b < env.n_user; b++) selected[b] = (b + 1) % env.n_elem;
    if (env.n_user > 3) selected[3] = env.n_elem - 1;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    gap_phase("period64");

    // 90 is rounded down to 64
    dln_report::note("dp_markgap: LANE_MARK_PERIOD 90 acts as 64");
    env.write_reg(REG_LANE_MARK_PERIOD, 90);
    realign(64'h0000_0000_0010_0000);
    gap_phase("period90");

    // 33 acts as 64
    dln_report::note("dp_markgap: LANE_MARK_PERIOD 33 acts as 64");
    env.write_reg(REG_LANE_MARK_PERIOD, 33);
    realign(64'h0000_0000_0020_0000);
    gap_phase("period33");
    dln_report::check_eq(env.sys.irq === 1'b1, 0, "irq_o with only LANE_ERR enabled");

    // Beams carry zeros in the gaps and every other sample in its slot
    env.wait_cycles(800);
    check_outputs("markgap_error_db", worst_db);
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused by the lanes");
    report_runtime("markgap");
  endtask
endclass

`DLN_TEST(dp_markgap)
