// Register reset values, access rules, W1C and read-to-clear counters

class ctl_regs extends ctl_base;
  localparam bit [11:0] REG_POWER_FRAMES = 12'h0A8;
  localparam bit [11:0] REG_POWER_TAG = 12'h0AC;
  localparam bit [11:0] REG_POWER_MAIN = 12'h1A0;
  localparam bit [11:0] REG_POWER_CANC = 12'h1A4;
  localparam int unsigned POWER_STRIDE = 8;

  bit [31:0] elem_bits;

  // Every register of the build at its reset value
  task check_reset_values(string when);
    bit [31:0] value;
    dln_report::note({"ctl_regs: reset values ", when});
    expect_reg(REG_ID, ID_VALUE, {"ID ", when});
    expect_reg(REG_BUILD, {8'd32, 8'(env.n_aux), 8'(env.n_user), 8'(env.n_elem)}, {"BUILD ", when});
    expect_reg(REG_STATUS, 32'h1, {"STATUS ", when});
    env.read_reg(REG_LANE_EN, value);
    dln_report::check_eq(value & elem_bits, elem_bits, {"LANE_EN ", when});
    expect_reg(REG_SYNC_TIME_LO, 0, {"SYNC_TIME_LO ", when});
    expect_reg(REG_SYNC_TIME_HI, 0, {"SYNC_TIME_HI ", when});
    expect_reg(REG_LINK_DROP_CYCLES, 64, {"LINK_DROP_CYCLES ", when});
    expect_reg(REG_TIME_LO, 0, {"TIME_LO ", when});
    expect_reg(REG_TIME_HI, 0, {"TIME_HI ", when});
    expect_reg(REG_COMMIT_TIME_LO, 0, {"COMMIT_TIME_LO ", when});
    expect_reg(REG_COMMIT_TIME_HI, 0, {"COMMIT_TIME_HI ", when});
    expect_reg(REG_COMMIT, 0, {"COMMIT ", when});
    expect_reg(REG_CANCEL, 0, {"CANCEL ", when});
    expect_reg(REG_COMMIT_STATUS, 0, {"COMMIT_STATUS ", when});
    expect_reg(REG_PENDING, 0, {"PENDING ", when});
    expect_reg(REG_AXI_OPEN, 0, {"AXI_OPEN ", when});
    expect_reg(REG_EPOCH_USER, 0, {"EPOCH_USER ", when});
    expect_reg(REG_EPOCH_OTHER, 0, {"EPOCH_OTHER ", when});
    expect_reg(REG_MASK_SHADOW, 0, {"MASK_SHADOW ", when});
    expect_reg(REG_MASK_ACTIVE, 0, {"MASK_ACTIVE ", when});
    expect_reg(REG_AUX_CHANGED, 32'((1 << env.n_aux) - 1), {"AUX_CHANGED ", when});
    expect_reg(REG_IRQ_STATUS, 0, {"IRQ_STATUS ", when});
    expect_reg(REG_IRQ_ENABLE, 0, {"IRQ_ENABLE ", when});
    for (int b = 0; b < env.n_user; b++) begin
      expect_reg(REG_ADAPT_CTRL + 12'(4 * b), 0, $sformatf("ADAPT_CTRL[%0d] %s", b, when));
      expect_reg(REG_CANC_SAT + 12'(4 * b), 0, $sformatf("CANC_SAT[%0d] %s", b, when));
      expect_reg(REG_OUT_DROP + 12'(4 * b), 0, $sformatf("OUT_DROP[%0d] %s", b, when));
    end
    for (int b = 0; b < env.n_user + env.n_aux; b++)
      expect_reg(REG_COMB_SAT + 12'(4 * b), 0, $sformatf("COMB_SAT[%0d] %s", b, when));
    expect_reg(REG_POWER_FRAMES, 10, {"POWER_FRAMES ", when});
    expect_reg(REG_POWER_TAG, 0, {"POWER_TAG ", when});
    for (int u = 0; u < env.n_user; u++) begin
      expect_reg(REG_POWER_MAIN + 12'(POWER_STRIDE * u), 0, $sformatf("POWER_MAIN[%0d] %s", u, when));
      expect_reg(REG_POWER_CANC + 12'(POWER_STRIDE * u), 0, $sformatf("POWER_CANC[%0d] %s", u, when));
    end
    for (int e = 0; e < env.n_elem; e++) begin
      expect_reg(env.lane_reg(REG_GAPS, e), 0, $sformatf("GAPS[%0d] %s", e, when));
      expect_reg(env.lane_reg(REG_UNDERRUNS, e), 0, $sformatf("UNDERRUNS[%0d] %s", e, when));
      expect_reg(env.lane_reg(REG_OVERRUNS, e), 0, $sformatf("OVERRUNS[%0d] %s", e, when));
      expect_reg(env.lane_reg(REG_LINK_DROPS, e), 0, $sformatf("LINK_DROPS[%0d] %s", e, when));
    end
    void'(dln_report::check(env.sys.irq === 1'b0, {"irq_o low ", when}));
  endtask

  // Addresses outside this build's map: zero and PSLVERR, writes change nothing
  task check_unmapped();
    bit [11:0] holes[$] = '{12'h060, 12'h07C, 12'h0FC, 12'h13C, 12'h1FC, 12'hFFC, 12'h800, 12'h7FC};
    bit [31:0] value;
    bit slverr;
    dln_report::note("ctl_regs: addresses outside the map");
    holes.push_back(REG_ADAPT_CTRL + 12'(4 * env.n_user));
    holes.push_back(REG_COMB_SAT + 12'(4 * (env.n_user + env.n_aux)));
    if (env.n_user < 4) begin
      holes.push_back(REG_OUT_DROP + 12'(4 * env.n_user));
      holes.push_back(12'h160 + 12'(4 * env.n_user));
      holes.push_back(12'h190 + 12'(4 * env.n_user));
      holes.push_back(12'h0B0 + 12'(4 * env.n_user));
    end
    holes.push_back(REG_POWER_MAIN + 12'(POWER_STRIDE * env.n_user));
    holes.push_back(REG_POWER_CANC + 12'(POWER_STRIDE * env.n_user));
    if (env.n_user < 4) holes.push_back(REG_CANC_SAT + 12'(4 * env.n_user));
    holes.push_back(12'h400 + 12'(4 * env.n_elem));

    // In the large build the lane counters run up to 0x3FC and MISSED_MARKS follow them
    if (env.n_elem < 32) begin
      holes.push_back(env.lane_reg(REG_GAPS, env.n_elem));
      holes.push_back(env.lane_reg(REG_LINK_DROPS, env.n_elem));
    end
    foreach (holes[i]) begin
      env.apb.write(holes[i], 32'hFFFF_FFFF, slverr);
      dln_report::check_eq(slverr, 1, $sformatf("PSLVERR of a write to 0x%03h", holes[i]));
      env.apb.read(holes[i], value, slverr);
      dln_report::check_eq(slverr, 1, $sformatf("PSLVERR of a read of 0x%03h", holes[i]));
      dln_report::check_eq(value, 0, $sformatf("read of 0x%03h", holes[i]));
    end
    expect_reg(REG_ADAPT_CTRL + 12'(4 * (env.n_user - 1)), 0,
               "last ADAPT_CTRL after writes outside the map");
    expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after writes outside the map");
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after writes outside the map");
  endtask

  // Write a pattern, read it back, then restore
  task check_rw(bit [11:0] addr, bit [31:0] pattern, bit [31:0] readback, bit [31:0] restore,
                string name);
    env.write_reg(addr, pattern);
    expect_reg(addr, readback, {name, " read back"});
    env.write_reg(addr, restore);
    expect_reg(addr, restore, {name, " restored"});
  endtask

  task check_read_write();
    bit [31:0] adapt;
    bit [31:0] value;
    bit slverr;
    dln_report::note("ctl_regs: read-write registers");
    check_rw(REG_LANE_EN, 32'h5A5A_5A5A & elem_bits, 32'h5A5A_5A5A & elem_bits, elem_bits,
             "LANE_EN");
    check_rw(REG_SYNC_TIME_LO, 32'h1234_567F, 32'h1234_5670, 0, "SYNC_TIME_LO");
    check_rw(REG_SYNC_TIME_HI, 32'h89AB_CDEF, 32'h89AB_CDEF, 0, "SYNC_TIME_HI");
    check_rw(REG_LINK_DROP_CYCLES, 32'h0000_1234, 32'h0000_1234, 64, "LINK_DROP_CYCLES");
    check_rw(REG_COMMIT_TIME_LO, 32'hDEAD_BEE0, 32'hDEAD_BEE0, 0, "COMMIT_TIME_LO");
    check_rw(REG_COMMIT_TIME_HI, 32'h0123_4567, 32'h0123_4567, 0, "COMMIT_TIME_HI");
    check_rw(REG_MASK_SHADOW, 32'hA5A5_A5A5 & elem_bits, 32'hA5A5_A5A5 & elem_bits, 0,
             "MASK_SHADOW");
    check_rw(REG_AUX_CHANGED, 32'hFFFF_FF5A, 32'h5A & ((32'd1 << env.n_aux) - 1),
             (32'd1 << env.n_aux) - 1, "AUX_CHANGED");
    check_rw(REG_IRQ_ENABLE, 32'h3FF, 32'h3FF, 0, "IRQ_ENABLE");
    check_rw(REG_POWER_FRAMES, 32'hFFFF_FFF3, 32'h3, 10, "POWER_FRAMES");
    for (int b = 0; b < env.n_user; b++) begin
      adapt = 32'h1 | (32'(b + 6) << 4) | (32'(b + 1) << 8) | (32'(8'h5A >> b) & ((32'd1 << env.n_aux) - 1)) << 16;
      check_rw(REG_ADAPT_CTRL + 12'(4 * b), adapt, adapt, 0, $sformatf("ADAPT_CTRL[%0d]", b));
    end

    // Read back COMMIT and CANCEL after refused requests
    env.apb.write(REG_COMMIT, 32'h0007_0001, slverr);
    dln_report::check_eq(slverr, 1, "PSLVERR of a commit before alignment");
    expect_reg(REG_COMMIT, 32'h0007_0001, "COMMIT read back");
    expect_reg(REG_COMMIT_STATUS, CODE_NO_TIME, "COMMIT_STATUS after the refused commit");
    env.apb.write(REG_CANCEL, 32'h0000_0001, slverr);
    dln_report::check_eq(slverr, 1, "PSLVERR of a cancel with nothing pending");
    expect_reg(REG_CANCEL, 32'h0000_0001, "CANCEL read back");
    expect_reg(REG_COMMIT_STATUS, {24'h0, 4'(CODE_CANCEL_NONE), 4'(CODE_NO_TIME)},
               "COMMIT_STATUS after the cancel");
  endtask

  // Writes to read-only registers are ignored without error
  task check_read_only();
    bit [11:0] fixed[$] = '{
        REG_ID,
        REG_BUILD,
        REG_STATUS,
        REG_TIME_LO,
        REG_TIME_HI,
        REG_COMMIT_STATUS,
        REG_PENDING,
        REG_AXI_OPEN,
        REG_EPOCH_USER,
        REG_EPOCH_OTHER,
        REG_MASK_ACTIVE,
        REG_COMB_SAT,
        REG_CANC_SAT,
        REG_OUT_DROP,
        REG_GAPS,
        REG_LINK_DROPS,
        REG_POWER_TAG,
        REG_POWER_MAIN,
        REG_POWER_CANC
    };
    bit [31:0] earlier;
    bit [31:0] after;
    bit slverr;
    dln_report::note("ctl_regs: writes to read-only registers");
    foreach (fixed[i]) begin
      env.read_reg(fixed[i], earlier);
      env.apb.write(fixed[i], ~earlier, slverr);
      dln_report::check_eq(slverr, 0, $sformatf("PSLVERR of a write to read-only 0x%03h", fixed[i]
                           ));
      env.read_reg(fixed[i], after);
      dln_report::check_eq(after, earlier, $sformatf("read-only 0x%03h after a write", fixed[i]));
    end
  endtask

  // IRQ_STATUS bits clear on a written one, irq_o follows the enables
  task check_irq();
    bit [31:0] value;
    bit slverr;
    dln_report::note("ctl_regs: IRQ_STATUS and irq_o");
    expect_reg(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after a refused commit and cancel");
    env.wait_cycles(2);
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high with no enable"));
    env.write_reg(REG_IRQ_ENABLE, 32'h2);
    env.wait_cycles(2);
    void'(dln_report::check(env.sys.irq === 1'b1, "irq_o low with CANCEL_ERR enabled and set"));
    env.write_reg(REG_IRQ_STATUS, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after clearing COMMIT_ERR");
    env.write_reg(REG_IRQ_STATUS, 32'h0);
    expect_reg(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after writing zero");
    env.write_reg(REG_IRQ_ENABLE, 32'h1);
    env.wait_cycles(2);
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high with only a clear bit enabled"));
    env.write_reg(REG_IRQ_ENABLE, 32'h2);
    env.wait_cycles(2);
    void'(dln_report::check(env.sys.irq === 1'b1, "irq_o low after enabling CANCEL_ERR again"));
    env.write_reg(REG_IRQ_STATUS, 32'h2);
    env.wait_cycles(2);
    expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing CANCEL_ERR");
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high after clearing every bit"));
    env.write_reg(REG_IRQ_ENABLE, 0);
  endtask

  // Read a counter twice: the count, then zero
  task read_clear(bit [11:0] addr, bit [31:0] expected, string name);
    expect_reg(addr, expected, {name, " first read"});
    expect_reg(addr, 0, {name, " second read"});
  endtask

  virtual task run();
    int quiet_lane = 2;
    int spread_lane = 6 % env.n_elem;
    int drop_lane = 9 % env.n_elem;
    int single_lane = 12 % env.n_elem;
    int stall_beam = 1;
    longint base;
    longint time_before_wrap;
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] value;
    dln_beam_result_t result;
    real worst_db;

    elem_bits = (env.n_elem == 32) ? 32'hFFFF_FFFF : ((32'd1 << env.n_elem) - 1);
    dln_report::note("ctl_regs: reset");
    env.lanes.resize(16000);
    env.lanes.fill_all_noise(noise_rms, env.rng);
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    check_reset_values("after the first reset");
    check_unmapped();
    check_read_write();
    check_read_only();
    check_irq();

    // Place ten single gaps and one run long enough for a link drop
    base = mark_at + 1200;
    for (int i = 0; i < 10; i++) env.lanes.add_gap(spread_lane, int'(base) + 37 * i, 1);
    env.lanes.add_gap(drop_lane, int'(base) + 100, 100);

    // Align with the time low word 4096 samples short of its wrap
    dln_report::note("ctl_regs: alignment and counters");
    env.set_sync_time(sync_time);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();
    env.commit_ok(env.all_user_targets(), env.commit_time(128), 8'd1);

    // Read the counters of the first gap pattern
    env.wait_time(sync_time + 1200 + 600);
    read_clear(env.lane_reg(REG_GAPS, spread_lane), 10, "GAPS of the spread lane");
    read_clear(env.lane_reg(REG_LINK_DROPS, spread_lane), 0, "LINK_DROPS of the spread lane");
    read_clear(env.lane_reg(REG_GAPS, drop_lane), 100, "GAPS of the link-drop lane");
    read_clear(env.lane_reg(REG_LINK_DROPS, drop_lane), 1, "LINK_DROPS of the link-drop lane");
    read_clear(env.lane_reg(REG_GAPS, quiet_lane), 0, "GAPS of a quiet lane");
    expect_irq(32'(1) << IRQ_LINK_DROP, "link drop");

    // Set LINK_DROP_CYCLES to 0, which acts as 1, so every gap run counts a link drop
    env.write_reg(REG_LINK_DROP_CYCLES, 0);
    base = env.lanes.link_time + 200;
    env.lanes.add_gap(single_lane, int'(base), 1);
    env.lanes.add_gap(single_lane, int'(base) + 20, 1);
    env.lanes.add_gap(single_lane, int'(base) + 40, 5);
    env.wait_cycles(400);
    read_clear(env.lane_reg(REG_GAPS, single_lane), 7, "GAPS with LINK_DROP_CYCLES 0");
    read_clear(env.lane_reg(REG_LINK_DROPS, single_lane), 3, "LINK_DROPS with LINK_DROP_CYCLES 0");
    env.write_reg(REG_LINK_DROP_CYCLES, 64);
    expect_irq(32'(1) << IRQ_LINK_DROP, "link drops with LINK_DROP_CYCLES 0");

    // Read TIME_LO before the low-word wrap and TIME_HI after it
    dln_report::note("ctl_regs: TIME_LO latches TIME_HI across the wrap");
    time_before_wrap = (sync_time | 64'hFFFF_FFFF) - 200;
    void'(dln_report::check(env.time_now() < time_before_wrap, "time already past the wrap point"));
    env.wait_time(time_before_wrap);
    env.read_reg(REG_TIME_LO, low);
    env.wait_time(time_before_wrap + 400);
    env.read_reg(REG_TIME_HI, high);
    dln_report::check_eq(high, time_before_wrap[63:32], "TIME_HI latched before the wrap");
    check_time();

    // Stall one beam and count the lost blocks
    dln_report::note("ctl_regs: OUT_DROP under a long stall");
    env.beams.stall_once(stall_beam, 1500);
    env.wait_cycles(3000);
    env.read_reg(REG_OUT_DROP + 12'(4 * stall_beam), value);
    env.check_beam(stall_beam, env.horizon(), result);
    dln_report::check_eq(value, result.skid_drops,
                         "OUT_DROP against the blocks missing at the modem");
    void'(dln_report::check(value > 0, "the stall dropped no block"));
    dln_report::measure("regs_out_drop_blocks", real'(value));
    expect_reg(REG_OUT_DROP + 12'(4 * stall_beam), 0, "OUT_DROP second read");
    expect_irq(32'(1) << IRQ_OUT_DROP, "dropped output blocks");

    // Reset in mid-traffic
    dln_report::note("ctl_regs: reset while running");
    env.write_reg(REG_IRQ_ENABLE, 32'h3FF);
    env.write_reg(REG_MASK_SHADOW, 32'h1);
    env.reset();
    env.wait_init();
    check_reset_values("after a reset while running");
  endtask
endclass

`DLN_TEST(ctl_regs)
