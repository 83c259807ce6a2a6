// Periodic lane marks, slip bookkeeping and counter checks

virtual class dp_lane_base extends dp_base;
  localparam bit [11:0] REG_LANE_MARK_PERIOD = 12'h058;
  localparam bit [11:0] REG_MISSED_MARKS = 12'h400;

  int period = 128;
  int expected_gaps[MAX_ELEM];
  int expected_drops[MAX_ELEM];
  int expected_missed[MAX_ELEM];
  int expected_underruns[MAX_ELEM];
  int expected_overruns[MAX_ELEM];
  longint started_cycle = 0;

  // Mark every lane at mark_at and every period samples after it
  function void mark_periodic(int every);
    for (int n = mark_at; n < env.lanes.length; n += every) env.lanes.mark_all(n);
  endfunction

  function bit is_mark(int index);
    return index >= mark_at && (index - mark_at) % period == 0;
  endfunction

  function void clear_expected();
    for (int e = 0; e < MAX_ELEM; e++) begin
      expected_gaps[e] = 0;
      expected_drops[e] = 0;
      expected_missed[e] = 0;
      expected_underruns[e] = 0;
      expected_overruns[e] = 0;
    end
  endfunction

  // Link index of the first mark at or after a link index
  function int next_mark(int index);
    if (index <= mark_at) return mark_at;
    return mark_at + ((index - mark_at + period - 1) / period) * period;
  endfunction

  // Pulse in the cycle whose reference-lane link time sits a given distance before a mark,
  // so that the frame in progress ends well ahead of every lane's next marked beat
  task pulse_before_mark(int lead = 48);
    int target;
    @(posedge env.sys.clk);
    target = next_mark(int'(env.lanes.link_time) + lead + 8) - lead;
    while (int'(env.lanes.link_time) + 1 < target) @(posedge env.sys.clk);
    env.pulse_sync();
  endtask

  // Realign on the next marks and check the new timeline
  task realign(longint new_sync_time);
    bit [31:0] status;
    env.set_sync_time(new_sync_time);
    pulse_before_mark();
    env.wait_running();
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status[STATUS_RUNNING], 1, "STATUS.RUNNING after the release");
    dln_report::check_eq(status[7:4], 4'(env.model.gen), "STATUS.GEN after the release");
  endtask

  // Read every lane counter and compare with the expected counts, with the overruns that the
  // model's alignment search counted, then clear the expectation
  task check_lane_counters(string when);
    bit [31:0] value;
    for (int e = 0; e < env.n_elem; e++) expected_overruns[e] += env.model.take_align_overruns(e);
    for (int e = 0; e < env.n_elem; e++) begin
      env.read_reg(env.lane_reg(REG_GAPS, e), value);
      dln_report::check_eq(value, expected_gaps[e], $sformatf("%s: GAPS[%0d]", when, e));
      env.read_reg(env.lane_reg(REG_LINK_DROPS, e), value);
      dln_report::check_eq(value, expected_drops[e], $sformatf("%s: LINK_DROPS[%0d]", when, e));
      env.read_reg(env.lane_reg(REG_UNDERRUNS, e), value);
      dln_report::check_eq(value, expected_underruns[e], $sformatf("%s: UNDERRUNS[%0d]", when, e
                           ));
      env.read_reg(env.lane_reg(REG_OVERRUNS, e), value);
      dln_report::check_eq(value, expected_overruns[e], $sformatf("%s: OVERRUNS[%0d]", when, e));
      env.read_reg(REG_MISSED_MARKS + 12'(4 * e), value);
      dln_report::check_eq(value, expected_missed[e], $sformatf("%s: MISSED_MARKS[%0d]", when, e
                           ));
    end
    clear_expected();
  endtask

  // Sample time of a link index on the current timeline, for a lane that has not slipped
  function longint time_of_index(int index);
    return env.model.timelines[$].sync_time + longint'(index) -
        env.model.timelines[$].mark_index[0];
  endfunction

  // Error of one pass-through beam against its element as sent, over blocks from first to last
  function real ideal_error_db(int beam, int elem, int generation, longint first, longint last,
                               output int blocks);
    int index = env.model.timeline_index(generation);
    real error_power = 0.0;
    real signal_power = 0.0;
    blocks = 0;
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      if (block.tag < first || block.tag > last) continue;
      blocks++;
      for (int s = 0; s < BLOCK_LEN; s++) begin
        longint link = env.model.timelines[index].mark_index[elem] + block.tag + s -
            env.model.timelines[index].sync_time;
        bit [31:0] x = env.lanes.hole[elem][link] ? 32'h0 : env.lanes.samples[elem][link];
        error_power += (cpx_re(block.data[s]) - cpx_re(x)) ** 2 +
            (cpx_im(block.data[s]) - cpx_im(x)) ** 2;
        signal_power += real'(cpx_re(x)) ** 2 + real'(cpx_im(x)) ** 2;
      end
    end
    if (signal_power <= 0.0) return 0.0;
    return 10.0 * $log10((error_power + 1.0e-9) / signal_power);
  endfunction

  // Poll IRQ_STATUS until a bit sets; returns the cycle of the first read that saw it
  task wait_irq_bit(int bit_index, int limit_cycles, output longint seen_cycle);
    bit [31:0] value;
    longint deadline = longint'(env.cycle()) + limit_cycles;
    seen_cycle = -1;
    while (longint'(env.cycle()) < deadline) begin
      env.read_reg(REG_IRQ_STATUS, value);
      if (value[bit_index]) begin
        seen_cycle = longint'(env.apb.done_cycle);
        return;
      end
    end
  endtask

  task report_runtime(string label);
    dln_report::measure($sformatf("%s_cycles", label), real'(env.cycle() - started_cycle));
  endtask
endclass
