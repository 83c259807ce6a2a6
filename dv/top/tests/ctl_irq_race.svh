// Status bit and counter events in the cycle of their clearing access

class ctl_irq_race extends ctl_base;
  localparam int LANE = 5;
  longint write_cycles = -1;
  longint read_cycles = -1;

  // APB access that completes in a chosen cycle
  task access_at(bit write, bit [11:0] addr, bit [31:0] wdata, longint done_cycle,
                 output bit [31:0] rdata);
    longint latency = write ? write_cycles : read_cycles;
    longint call_cycle;
    bit slverr;
    void'(dln_report::check(longint'(env.cycle()) < done_cycle - latency,
                            $sformatf("access to complete in cycle %0d set up too late", done_cycle)));
    while (longint'(env.cycle()) < done_cycle - latency) @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.access(write, addr, wdata, rdata, slverr);
    dln_report::check_eq(slverr, 0, $sformatf("PSLVERR of the access to 0x%03h", addr));
    dln_report::check_eq(longint'(env.apb.done_cycle), done_cycle,
                         $sformatf("completion cycle of the access to 0x%03h", addr));
  endtask

  // Measure how many cycles after the call a read and a write complete
  task measure_latency();
    bit [31:0] value;
    bit slverr;
    longint call_cycle;
    @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.access(0, REG_ID, 0, value, slverr);
    read_cycles = longint'(env.apb.done_cycle) - call_cycle;
    @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.access(1, REG_IRQ_ENABLE, 32'd1 << IRQ_LINK_DROP, value, slverr);
    write_cycles = longint'(env.apb.done_cycle) - call_cycle;
    dln_report::note($sformatf("ctl_irq_race: reads complete %0d cycles after the call, writes %0d",
                               read_cycles, write_cycles));
  endtask

  // Place one gap on the lane and return the cycle that pops its slot. With LINK_DROP_CYCLES
  // at 0 the gap is also a link drop, and both are counted in that cycle.
  function longint place_gap(longint lead);
    longint sample_time = env.time_now() + lead;
    longint link = env.model.timelines[$].mark_index[LANE] + (sample_time - env.model.timelines[$].sync_time);
    env.lanes.add_gap(LANE, int'(link), 1);
    return env.model.cycle_of(sample_time);
  endfunction

  virtual task run();
    bit [31:0] value;
    bit [31:0] first;
    bit [31:0] second;

    dln_report::note("ctl_irq_race: bring-up");
    run_pass_through(40000);
    env.write_reg(REG_LINK_DROP_CYCLES, 0);
    measure_latency();
    env.write_reg(REG_IRQ_STATUS, 32'h7FF);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS before the gaps");

    // Clear LINK_DROP two cycles before the event, at the event and two cycles after
    for (int offset = -2; offset <= 2; offset++) begin
      longint event_cycle = place_gap(600);
      bit expected = offset <= 0;
      dln_report::note($sformatf("ctl_irq_race: LINK_DROP cleared %0d cycles from its event", offset));
      access_at(1, REG_IRQ_STATUS, 32'd1 << IRQ_LINK_DROP, event_cycle + offset, value);
      env.wait_cycles(4);
      dln_report::check_eq(env.sys.irq === 1'b1, expected, $sformatf(
                           "irq_o after a clear %0d cycles from the link drop", offset));
      env.read_reg(REG_IRQ_STATUS, value);
      dln_report::check_eq(value, 32'(expected) << IRQ_LINK_DROP, $sformatf(
                           "IRQ_STATUS after a clear %0d cycles from the link drop", offset));
      expect_reg(env.lane_reg(REG_GAPS, LANE), 1, $sformatf("GAPS[%0d] after gap %0d", LANE, offset));
      expect_reg(env.lane_reg(REG_LINK_DROPS, LANE), 1, $sformatf(
                 "LINK_DROPS[%0d] after gap %0d", LANE, offset));
      env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_LINK_DROP);
      expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS cleared between gaps");
    end

    // Read GAPS one cycle before the gap is counted, in its cycle and one cycle after
    for (int offset = -1; offset <= 1; offset++) begin
      longint event_cycle = place_gap(600);
      dln_report::note($sformatf("ctl_irq_race: GAPS read %0d cycles from its event", offset));
      access_at(0, env.lane_reg(REG_GAPS, LANE), 0, event_cycle + offset, first);
      env.wait_cycles(4);
      env.read_reg(env.lane_reg(REG_GAPS, LANE), second);
      dln_report::check_eq(first, offset > 0, $sformatf(
                           "GAPS[%0d] read %0d cycles from the gap", LANE, offset));
      dln_report::check_eq(second, offset <= 0, $sformatf(
                           "GAPS[%0d] read after the read %0d cycles from the gap", LANE, offset));
      expect_reg(env.lane_reg(REG_LINK_DROPS, LANE), 1, $sformatf(
                 "LINK_DROPS[%0d] after gap %0d", LANE, offset));
      env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_LINK_DROP);
    end
    env.write_reg(REG_IRQ_ENABLE, 0);
    env.write_reg(REG_LINK_DROP_CYCLES, 64);

    // The gaps did not move the lane
    env.wait_cycles(1200);
    begin
      real worst_db;
      check_outputs("irq_race_error_db", worst_db);
    end
  endtask
endclass

`DLN_TEST(ctl_irq_race)
