// Lane slips after release: late and early marked beats, LANE_ERR, beams until the re-sync

class dp_slip extends dp_lane_base;
  int late_lane;
  int early_lane;
  longint first_switch;

  // Slip both lanes in one period each and follow the counts and the interrupt
  task slip_phase(string label, int pause_cycles, int skip_count, bit check_on);
    int pause_index;
    int skip_index;
    int late_mark;
    int early_mark;
    longint late_cycle;
    longint early_cycle;
    longint seen_cycle;
    longint pause_time;
    longint skip_time;
    longint release_time = env.model.timelines[$].sync_time;
    int generation = env.model.gen;
    longint clean_from = (generation == 1) ? first_switch : release_time;
    real db;
    int blocks;
    bit [31:0] value;

    // Slip mid-period, two periods ahead, the early lane one period after the late one
    pause_index = next_mark(int'(env.lanes.link_time) + 6 * period) + period / 2;
    late_mark = next_mark(pause_index);
    skip_index = late_mark + period / 2;
    early_mark = next_mark(skip_index + skip_count);
    pause_time = time_of_index(pause_index);
    skip_time = time_of_index(skip_index);
    env.lanes.add_pause(late_lane, pause_index, pause_cycles);
    env.lanes.add_skip(early_lane, skip_index, skip_count);
    dln_report::note($sformatf(
                     "%s: link time %0d, marks at %0d and %0d, release mark %0d",
                     label,
                     env.lanes.link_time,
                     late_mark,
                     early_mark,
                     env.model.timelines[$].mark_index[0]
                     ));
    dln_report::note($sformatf(
                     "%s: lane %0d pauses %0d cycles at time %0d, lane %0d skips %0d samples at time %0d",
                     label,
                     late_lane,
                     pause_cycles,
                     pause_time,
                     early_lane,
                     skip_count,
                     skip_time
                     ));

    // The late lane's expected slot takes the real beat before the mark
    late_cycle = longint'(env.lanes.present_cycle(late_lane, late_mark - pause_cycles));
    early_cycle = longint'(env.lanes.present_cycle(early_lane, early_mark));
    env.write_reg(REG_IRQ_STATUS, 32'hFFFF_FFFF);
    while (longint'(env.cycle()) < late_cycle - 24) @(posedge env.sys.clk);
    wait_irq_bit(IRQ_LANE_ERR, 80, seen_cycle);
    if (check_on) begin
      dln_report::note($sformatf(
                       "%s: LANE_ERR seen in cycle %0d, late lane's expected slot in cycle %0d",
                       label,
                       seen_cycle,
                       late_cycle
                       ));
      void'(dln_report::check(
          seen_cycle >= late_cycle && seen_cycle <= late_cycle + 8,
          $sformatf(
              "%s: LANE_ERR for the late lane seen in cycle %0d, expected slot written in %0d",
              label,
              seen_cycle,
              late_cycle)
      ));
      dln_report::check_eq(env.sys.irq === 1'b1, 1, $sformatf("%s: irq_o with LANE_ERR", label));
      env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_LANE_ERR);
      env.wait_cycles(2);
      dln_report::check_eq(env.sys.irq === 1'b1, 0, $sformatf("%s: irq_o after the clear", label));
    end else begin
      dln_report::check_eq(seen_cycle, -1, $sformatf("%s: LANE_ERR with the check off", label));
    end

    // The early lane's marked beat comes before its slot
    while (longint'(env.cycle()) < early_cycle - 24) @(posedge env.sys.clk);
    wait_irq_bit(IRQ_LANE_ERR, 80, seen_cycle);
    if (check_on) begin
      dln_report::note($sformatf(
                       "%s: LANE_ERR seen in cycle %0d, early marked beat in cycle %0d",
                       label,
                       seen_cycle,
                       early_cycle
                       ));
      void'(dln_report::check(
          seen_cycle >= early_cycle && seen_cycle <= early_cycle + 8,
          $sformatf(
              "%s: LANE_ERR for the early lane seen in cycle %0d, marked beat written in %0d",
              label,
              seen_cycle,
              early_cycle)
      ));
      env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_LANE_ERR);
    end else begin
      dln_report::check_eq(seen_cycle, -1, $sformatf("%s: LANE_ERR with the check off", label));
    end

    // Three more periods count nothing more
    env.wait_cycles(3 * period + 40);
    expected_gaps[late_lane] = pause_cycles;
    if (check_on) begin
      expected_underruns[late_lane] = 1;
      expected_overruns[early_lane] = 1;
    end
    check_lane_counters(label);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_LANE_ERR], 0, $sformatf(
                         "%s: LANE_ERR after the counted slips", label));

    // Beams of the slipped lanes are clean before the slip and off after it
    env.wait_cycles(900);
    db = ideal_error_db(0, late_lane, generation, clean_from, pause_time - 272, blocks);
    dln_report::note($sformatf("%s: beam 0 before the pause, %0d blocks, %0.1f dB", label, blocks, db));
    void'(dln_report::check(blocks > 0 && db <= -60.0, $sformatf(
                            "%s: beam 0 before the pause at %0.1f dB over %0d blocks", label, db, blocks)));
    db = ideal_error_db(0, late_lane, generation, pause_time + 256, time_of_index(
                        int'(env.lanes.link_time)) - 900, blocks);
    dln_report::note($sformatf("%s: beam 0 after the pause, %0d blocks, %0.1f dB", label, blocks, db));
    void'(dln_report::check(blocks > 0 && db >= -10.0, $sformatf(
                            "%s: beam 0 after the pause at %0.1f dB over %0d blocks", label, db, blocks)));
    dln_report::measure($sformatf("%s_late_beam_db", label), db);
    db = ideal_error_db(1, early_lane, generation, skip_time + 256, time_of_index(
                        int'(env.lanes.link_time)) - 900, blocks);
    dln_report::note($sformatf("%s: beam 1 after the skip, %0d blocks, %0.1f dB", label, blocks, db));
    void'(dln_report::check(blocks > 0 && db >= -10.0, $sformatf(
                            "%s: beam 1 after the skip at %0.1f dB over %0d blocks", label, db, blocks)));
    dln_report::measure($sformatf("%s_early_beam_db", label), db);
  endtask

  // Beams of a fresh timeline match the elements as sent
  task check_clean_timeline(string label);
    int generation = env.model.gen;
    longint first = env.model.timelines[$].sync_time;
    real db;
    int blocks;
    env.wait_cycles(1500);
    for (int b = 0; b < 2; b++) begin
      db = ideal_error_db(b, selected[b], generation, first, env.time_now() - 800, blocks);
      dln_report::note($sformatf("%s: beam %0d after the re-sync, %0d blocks, %0.1f dB", label, b,
                                 blocks, db));
      void'(dln_report::check(blocks > 0 && db <= -60.0, $sformatf(
                              "%s: beam %0d after the re-sync at %0.1f dB over %0d blocks", label, b,
                              db, blocks)));
    end
  endtask

  virtual task run();
    longint switch_time;
    real worst_db;
    bit [31:0] value;
    int samples = 16000;

    started_cycle = longint'(env.cycle());
    late_lane = 3 % env.n_elem;
    early_lane = 5 % env.n_elem;
    dln_report::note("dp_slip: bring-up with marks every 128 samples");
    bring_up(samples);
    clear_expected();
    mark_periodic(period);
    env.write_reg(REG_LANE_MARK_PERIOD, period);
    env.write_reg(REG_IRQ_ENABLE, 32'(1) << IRQ_LANE_ERR);
    selected[0] = late_lane;
    selected[1] = early_lane;
    for (int b = 2; b < env.n_user; b++) selected[b] = b - 2;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    first_switch = switch_time;

    // Slip by one sample each way, then re-sync
    slip_phase("slip1", 1, 1, 1);
    realign(64'h0000_0000_0040_0000);
    check_clean_timeline("slip1");
    check_lane_counters("re-sync after slip1");

    // Slip by several samples, then re-sync
    slip_phase("slip5", 5, 3, 1);
    realign(64'h0000_0000_0080_0000);
    check_clean_timeline("slip5");
    check_lane_counters("re-sync after slip5");

    // With the period at 0 a slip counts nothing
    env.write_reg(REG_LANE_MARK_PERIOD, 0);
    realign(64'h0000_0000_00C0_0000);
    slip_phase("check_off", 2, 2, 0);

    // Every block, slipped or not, is what the lanes delivered in their slots
    env.wait_cycles(800);
    check_outputs("slip_model_error_db", worst_db);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      int counted;
      env.check_beam(b, env.horizon(), result);
      read_out_drop(b, counted);
      dln_report::check_eq(counted, result.end_drops + result.skid_drops, $sformatf(
                           "OUT_DROP[%0d] against the blocks missing at the modem", b));
    end
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused by the lanes");
    report_runtime("slip");
  endtask
endclass

`DLN_TEST(dp_slip)
