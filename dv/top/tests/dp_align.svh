// Alignment restarts and disabled lanes

class dp_align extends dp_lane_base;
  int fill_lane = 0;
  int missing_lane = 1;
  int silent_lane = 2;
  int idle_lane = 3;
  int late_lane;

  // Lane 0 leads alone by 8 samples and the last lane trails the others by 5 or more
  function void set_skews();
    for (int e = 0; e < env.n_elem; e++) env.lanes.skew[e] = 8 + e % 4;
    env.lanes.skew[fill_lane] = 0;
    env.lanes.skew[late_lane] = 16;
  endfunction

  // Wait for the release that the model's search decides, and check that every enabled lane
  // released on its copy of one marked beat, as the stimulus was built for
  task expect_release_on(int mark, string label);
    bit [31:0] enabled = env.model.armed_lane_en;
    env.wait_running();
    for (int e = 0; e < env.n_elem; e++) begin
      if (!enabled[e]) continue;
      dln_report::check_eq(env.model.timelines[$].mark_index[e], mark, $sformatf(
                           "%s: model release mark of lane %0d", label, e));
      void'(dln_report::check(env.lanes.accepted(e, mark), $sformatf(
                              "%s: lane %0d did not take its marked beat %0d", label, e, mark)));
    end
    dln_report::note($sformatf("%s: lanes release in cycle %0d on mark %0d", label,
                               env.model.timelines[$].release_cycle, mark));
  endtask

  // The model's search must restart on exactly one lane's overrun per failed alignment
  function void expect_search_restarts(int lane, int restarts, string label);
    dln_report::check_eq(env.model.align_restarts.size(), restarts, {label, ": model restarts"});
    for (int e = 0; e < env.n_elem; e++)
      dln_report::check_eq(env.model.align_overruns[e], (e == lane) ? restarts : 0, $sformatf(
                           "%s: model overruns of lane %0d", label, e));
    env.model.align_restarts.delete();
  endfunction

  // ALIGN_FAIL must rise once the filling lane has written its 32 entries, not before, and not
  // before the model's restart
  task expect_align_fail(string label, longint mark_cycle);
    longint seen_cycle;
    wait_irq_bit(IRQ_ALIGN_FAIL, 200, seen_cycle);
    void'(dln_report::check(
        env.model.irq_status[IRQ_ALIGN_FAIL] && seen_cycle > env.model.align_restarts[$],
        $sformatf("%s: ALIGN_FAIL seen in cycle %0d, model restart in cycle %0d", label,
                  seen_cycle, env.model.align_restarts.size() > 0 ? env.model.align_restarts[$] : -1)
    ));
    env.model.irq_status[IRQ_ALIGN_FAIL] = 1'b0;
    dln_report::note($sformatf(
                     "%s: ALIGN_FAIL seen in cycle %0d, filling lane marked in cycle %0d",
                     label,
                     seen_cycle,
                     mark_cycle
                     ));
    void'(dln_report::check(
        seen_cycle >= mark_cycle + 30 && seen_cycle <= mark_cycle + 44,
        $sformatf(
            "%s: ALIGN_FAIL seen in cycle %0d, %0d cycles after the filling lane's marked beat",
            label,
            seen_cycle,
            seen_cycle - mark_cycle)
    ));
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_ALIGN_FAIL);
  endtask

  // STATUS and TIME after a release
  task check_running(string label);
    bit [31:0] value;
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value, 32'h5 | (32'(4'(env.model.gen)) << 4), {
                         label, ": STATUS after the release"});
    check_time();
  endtask

  // No alignment failure, lane error or link drop since the last clear
  task check_quiet(string label);
    bit [31:0] value;
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_ALIGN_FAIL], 0, {label, ": ALIGN_FAIL"});
    dln_report::check_eq(value[IRQ_LANE_ERR], 0, {label, ": LANE_ERR"});
    dln_report::check_eq(value[IRQ_LINK_DROP], 0, {label, ": LINK_DROP"});
  endtask

  // STATUS and TIME while the lanes wait for their marked beats
  task check_aligning(string label);
    bit [31:0] value;
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value, 32'h3 | (32'(4'(env.model.gen)) << 4), {
                         label, ": STATUS while aligning"});
    check_time();
  endtask

  // Every delivered block of a beam in one generation holds zeros
  function void expect_zero_beam(int beam, int generation, string label);
    int index = env.model.timeline_index(generation);
    longint first = env.model.timelines[index].sync_time;
    longint last = env.model.timelines[index].end_time;
    int blocks = 0;
    int nonzero = 0;
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      if (block.tag < first || block.tag >= last) continue;
      blocks++;
      for (int s = 0; s < BLOCK_LEN; s++) if (block.data[s] != 0) nonzero++;
    end
    dln_report::note(
        $sformatf("%s: beam %0d, %0d blocks, %0d non-zero samples", label, beam, blocks, nonzero));
    void'(dln_report::check(
        blocks > 20, $sformatf("%s: beam %0d delivered %0d blocks", label, beam, blocks)
    ));
    dln_report::check_eq(nonzero, 0, $sformatf("%s: non-zero samples on beam %0d", label, beam));
  endfunction

  virtual task run();
    bit [31:0] value;
    bit [31:0] all_lanes;
    longint latency[4];
    longint first_cycle;
    longint pulse_cycle;
    int mark;
    real worst_db;

    started_cycle = longint'(env.cycle());
    period = 64;
    late_lane = env.n_elem - 1;
    all_lanes = env.model.elem_mask();
    dln_report::note("dp_align: bring-up with marks every 64 samples");
    bring_up(12000);
    clear_expected();
    set_skews();
    mark_periodic(period);
    env.write_reg(REG_LANE_MARK_PERIOD, period);
    selected[0] = silent_lane;
    selected[1] = fill_lane;
    if (env.n_user > 2) selected[2] = late_lane;
    if (env.n_user > 3) selected[3] = missing_lane;
    load_pass_through();
    load_combination(1);

    // Pulse between the other lanes' copies of the first mark and the late lane's copy
    dln_report::note("dp_align: pulse between two lanes' copies of one marked beat");
    env.lanes.start();
    env.wait_cycles(2);
    first_cycle = longint'(env.lanes.present_cycle(late_lane, mark_at));
    env.pulse_sync_at(first_cycle - 3);
    check_aligning("first alignment");

    // The late lane aligns alone and fills its FIFO, then every lane takes the next mark
    expect_align_fail("first alignment", first_cycle);
    expect_release_on(mark_at + period, "first alignment");
    expect_search_restarts(late_lane, 1, "first alignment");
    check_refused("first alignment");
    check_running("first alignment");
    env.commit_ok(env.all_user_targets(), env.commit_time(128), 8'd1);
    env.wait_cycles(1200);
    check_lane_counters("first alignment");
    check_quiet("first alignment");

    // Re-sync with the missing lane's copy of the next mark lost
    dln_report::note($sformatf(
                     "dp_align: re-sync with lane %0d missing its marked beat", missing_lane));
    mark = next_mark(int'(env.lanes.link_time) + 120);
    env.lanes.add_gap(missing_lane, mark, 1);
    first_cycle = longint'(env.lanes.present_cycle(fill_lane, mark));
    env.set_sync_time(64'h0000_0000_0020_0000);
    env.pulse_sync_at(first_cycle - 40);
    check_aligning("missing mark");
    expect_align_fail("missing mark", first_cycle);
    expect_release_on(mark + period, "missing mark");
    expect_search_restarts(fill_lane, 1, "missing mark");
    check_refused("missing mark");
    check_running("missing mark");
    env.wait_cycles(1200);
    check_lane_counters("missing mark");
    check_quiet("missing mark");

    // Re-sync with one lane silent and another streaming, both disabled at the pulse
    dln_report::note($sformatf(
                     "dp_align: lanes %0d (silent) and %0d disabled", silent_lane, idle_lane));
    env.write_reg(REG_LANE_EN, all_lanes & ~(32'(1) << silent_lane) & ~(32'(1) << idle_lane));
    env.set_sync_time(64'h0000_0001_0040_0000);
    pulse_before_mark(40);
    env.lanes.silent[silent_lane] = 1'b1;

    // Enable every lane again before the release, which must not wait for the silent lane
    env.write_reg(REG_LANE_EN, all_lanes);
    env.wait_running();
    check_running("disabled lanes");
    env.wait_cycles(1500);
    check_lane_counters("disabled lanes");
    check_quiet("disabled lanes");

    // Re-sync with every lane enabled and the silent lane streaming again
    dln_report::note("dp_align: every lane enabled again");
    env.lanes.silent[silent_lane] = 1'b0;
    env.set_sync_time(64'h0000_0002_0060_0000);
    pulse_before_mark(40);
    env.wait_running();
    check_running("lanes enabled again");
    env.wait_cycles(1500);
    env.wait_cycles(800);
    check_lane_counters("lanes enabled again");
    check_quiet("lanes enabled again");

    // Every block against the model, zeros from the disabled lane, drops counted
    dln_report::note("dp_align: output checks");
    check_outputs("align_error_db", worst_db);
    expect_zero_beam(0, 3, "disabled lanes");
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      int counted;
      env.check_beam(b, env.horizon(), result);
      read_out_drop(b, counted);
      dln_report::check_eq(result.skid_drops, 0, $sformatf(
                           "blocks of beam %0d lost with the modem ready", b));
      dln_report::check_eq(counted, result.end_drops, $sformatf(
                           "OUT_DROP[%0d] against the blocks dropped at the re-syncs", b));
    end

    // One latency over the four timelines
    for (int g = 1; g <= 4; g++)
      check_latency(g, $sformatf("align_latency_gen%0d", g), latency[g-1]);
    for (int g = 2; g <= 4; g++)
      dln_report::check_eq(latency[g-1], latency[0], $sformatf("latency of timeline %0d", g));
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused after the failed alignments");
    report_runtime("align");
  endtask
endclass

`DLN_TEST(dp_align)
