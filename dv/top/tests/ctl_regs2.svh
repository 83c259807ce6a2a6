// Whole register map: reset values, read-write fields, read-only, W1C and read-to-clear

class ctl_regs2 extends ctl_map;
  virtual function string name();
    return "ctl_regs2";
  endfunction

  // Writable bits read back, reserved bits read zero, writes take no wait state
  task check_read_write();
    bit [31:0] patterns[$] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0};
    bit [31:0] value;
    bit slverr;
    dln_report::note("ctl_regs2: read-write registers");
    foreach (regs[i]) begin
      bit [31:0] readable;
      if (regs[i].access != ACCESS_RW) continue;
      readable = regs[i].writable;

      // RESET of ADAPT_CTRL requests a reset and reads zero
      foreach (patterns[p]) begin
        bit [31:0] pattern = patterns[p];
        if (regs[i].name.substr(0, 9) == "ADAPT_CTRL") pattern &= ~(32'(1) << ADAPT_RESET);
        timed_access(1, regs[i].addr, pattern, value, slverr);
        dln_report::check_eq(slverr, 0, $sformatf("PSLVERR of a write to %s", regs[i].name));
        timed_access(0, regs[i].addr, 0, value, slverr);
        dln_report::check_eq(value, pattern & readable, $sformatf(
                             "%s after writing 0x%08h", regs[i].name, pattern));
      end
      env.write_reg(regs[i].addr, regs[i].reset_value);
      expect_reg(regs[i].addr, regs[i].reset_value, {regs[i].name, " restored"});
    end
  endtask

  // Writes to read-only and read-to-clear registers are ignored without error
  task check_read_only();
    bit [31:0] earlier;
    bit [31:0] after;
    bit slverr;
    dln_report::note("ctl_regs2: writes to read-only registers");
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RO) continue;
      env.read_reg(regs[i].addr, earlier);
      timed_access(1, regs[i].addr, ~earlier, after, slverr);
      dln_report::check_eq(slverr, 0, $sformatf("PSLVERR of a write to %s", regs[i].name));
      env.read_reg(regs[i].addr, after);
      dln_report::check_eq(after, earlier, $sformatf("%s after a write", regs[i].name));
    end

    // Quiet counters read zero after a write of ones
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_RC || regs[i].name.substr(0, 4) == "SKIPS") continue;
      timed_access(1, regs[i].addr, 32'hFFFF_FFFF, after, slverr);
      dln_report::check_eq(slverr, 0, $sformatf("PSLVERR of a write to %s", regs[i].name));
      expect_reg(regs[i].addr, 0, $sformatf("%s after a write of ones", regs[i].name));
    end
  endtask

  // COMMIT and CANCEL take one wait state and read back the last value written
  task check_requests();
    bit [31:0] value;
    bit slverr;
    dln_report::note("ctl_regs2: COMMIT and CANCEL before alignment");
    timed_access(1, REG_COMMIT, 32'h0042_0001, value, slverr, 1);
    dln_report::check_eq(slverr, 1, "PSLVERR of a commit with no time base");
    expect_reg(REG_COMMIT, 32'h0042_0001, "COMMIT read back");
    expect_reg(REG_COMMIT_STATUS, CODE_NO_TIME, "COMMIT_STATUS after the refused commit");
    timed_access(1, REG_CANCEL, 32'h0000_0100, value, slverr, 1);
    dln_report::check_eq(slverr, 1, "PSLVERR of a cancel with nothing pending");
    expect_reg(REG_CANCEL, 32'h0000_0100, "CANCEL read back");
    expect_reg(REG_COMMIT_STATUS, {24'h0, 4'(CODE_CANCEL_NONE), 4'(CODE_NO_TIME)},
               "COMMIT_STATUS after the cancel");
  endtask

  // Each IRQ_STATUS bit clears alone on a written one and drives irq_o through its enable
  task check_w1c(bit [31:0] set_bits, string when);
    bit [31:0] value;
    dln_report::note($sformatf("ctl_regs2: W1C of IRQ_STATUS 0x%03h %s", set_bits, when));
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value & set_bits, set_bits, $sformatf("IRQ_STATUS %s", when));
    set_bits = value;
    for (int i = 0; i < IRQ_BITS; i++) begin
      if (!set_bits[i]) continue;
      env.write_reg(REG_IRQ_ENABLE, ~(32'(1) << i) & ((32'd1 << IRQ_BITS) - 1) & ~set_bits);
      env.wait_cycles(2);
      dln_report::check_eq(env.sys.irq === 1'b1, 0, $sformatf("irq_o with bit %0d not enabled", i));
      env.write_reg(REG_IRQ_ENABLE, 32'(1) << i);
      env.wait_cycles(2);
      dln_report::check_eq(env.sys.irq === 1'b1, 1, $sformatf("irq_o with bit %0d enabled", i));
      env.write_reg(REG_IRQ_STATUS, ~set_bits);
      expect_reg(REG_IRQ_STATUS, set_bits, $sformatf("IRQ_STATUS after writing ones to clear bits"));
      env.write_reg(REG_IRQ_STATUS, 32'(1) << i);
      set_bits[i] = 1'b0;
      env.read_reg(REG_IRQ_STATUS, value);
      dln_report::check_eq(value, set_bits, $sformatf("IRQ_STATUS after clearing bit %0d", i));
      env.wait_cycles(2);
      dln_report::check_eq(env.sys.irq === 1'b1, 0, $sformatf("irq_o after clearing bit %0d", i));
    end
    env.write_reg(REG_IRQ_ENABLE, 0);
  endtask

  // Read a counter often while a gap run lasts; the reads must add up to the run
  task check_counter_under_reads(int lane, int run_length);
    bit [31:0] value;
    longint total = 0;
    int reads = 0;
    int first = int'(env.lanes.link_time) + 100;
    env.lanes.add_gap(lane, first, run_length);
    while (int'(env.lanes.link_time) < first + run_length + 120) begin
      env.read_reg(env.lane_reg(REG_GAPS, lane), value);
      total += value;
      reads++;
    end
    env.read_reg(env.lane_reg(REG_GAPS, lane), value);
    total += value;
    dln_report::note($sformatf("ctl_regs2: %0d reads of GAPS[%0d] during a %0d-gap run add up to %0d",
                               reads, lane, run_length, total));
    dln_report::check_eq(total, run_length, $sformatf("GAPS[%0d] summed over reads", lane));
    read_clear(env.lane_reg(REG_LINK_DROPS, lane), 1, $sformatf("LINK_DROPS[%0d]", lane));
  endtask

  task read_clear(bit [11:0] addr, bit [31:0] expected, string what);
    expect_reg(addr, expected, {what, " first read"});
    expect_reg(addr, 0, {what, " second read"});
  endtask

  // A counter with an unknown non-zero count reads it once, then zero
  task read_clear_some(bit [11:0] addr, string what, output bit [31:0] value);
    env.read_reg(addr, value);
    void'(dln_report::check(value != 0, {what, " counted nothing"}));
    expect_reg(addr, 0, {what, " second read"});
  endtask

  // Beam weights that clip the beamformer on every cycle
  task saturate_user(int beam);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e < env.n_elem) ? cpx_pack(32767, 0) : 0;
    dln_env::flat_table(vector, words);
    env.load_user(beam, words);
  endtask

  task saturate_aux(int aux);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e < env.n_elem) ? cpx_pack(0, 32767) : 0;
    dln_env::flat_table(vector, words);
    env.load_aux(aux, words);
  endtask

  task zero_user(int beam);
    bit [31:0] words[N_SUB][MAX_ELEM];
    bit [31:0] vector[MAX_ELEM];
    foreach (vector[e]) vector[e] = 0;
    dln_env::flat_table(vector, words);
    env.load_user(beam, words);
  endtask

  task zero_aux(int aux);
    bit [31:0] words[N_SUB][MAX_ELEM];
    bit [31:0] vector[MAX_ELEM];
    foreach (vector[e]) vector[e] = 0;
    dln_env::flat_table(vector, words);
    env.load_aux(aux, words);
  endtask

  // Beamformer saturations counted per beam and cleared on read
  task check_comb_sat();
    int sat_user = env.n_user - 1;
    int sat_aux = env.n_aux - 1;
    bit [31:0] value;
    bit [31:0] counts[MAX_USER+MAX_AUX];
    dln_report::note("ctl_regs2: beamformer saturation counters");
    saturate_user(sat_user);
    saturate_aux(sat_aux);
    commit_settled((32'(1) << sat_user) | (32'(1) << TGT_AUX), 8'd2);

    // Drive every lane with a large constant for a while, so that even eight elements clip
    begin
      int first = int'(env.lanes.link_time) + 50;
      for (int n = first; n < first + 600; n++)
      for (int e = 0; e < env.n_elem; e++) env.lanes.samples[e][n] = cpx_pack(20000, 0);
    end
    env.wait_cycles(900);
    zero_user(sat_user);
    zero_aux(sat_aux);
    commit_settled((32'(1) << sat_user) | (32'(1) << TGT_AUX), 8'd3);
    env.wait_cycles(300);
    for (int b = 0; b < env.n_user + env.n_aux; b++) begin
      if (b == sat_user || b == env.n_user + sat_aux) begin
        read_clear_some(REG_COMB_SAT + 12'(4 * b), $sformatf("COMB_SAT[%0d]", b), counts[b]);
        dln_report::note($sformatf("COMB_SAT[%0d] counted %0d", b, counts[b]));
      end else begin
        read_clear(REG_COMB_SAT + 12'(4 * b), 0, $sformatf("COMB_SAT[%0d]", b));
      end
    end
  endtask

  // Poll POSTS until every beam has posted; each count reads once, then zero, as does HELD
  task wait_posts(int rounds);
    bit [MAX_USER-1:0] seen = '0;
    bit [31:0] value;
    longint deadline = longint'(env.cycle()) + rounds * ROUND;
    while (longint'(env.cycle()) < deadline && seen != MAX_USER'((1 << env.n_user) - 1)) begin
      for (int b = 0; b < env.n_user; b++) begin
        if (seen[b]) continue;
        env.read_reg(REG_POSTS + 12'(4 * b), value);
        if (value == 0) continue;
        seen[b] = 1'b1;
        dln_report::note($sformatf("POSTS[%0d] read %0d", b, value));
        expect_reg(REG_POSTS + 12'(4 * b), 0, $sformatf("POSTS[%0d] second read", b));
        env.read_reg(REG_HELD + 12'(4 * b), value);
        dln_report::note($sformatf("HELD[%0d] read %0d", b, value));
        expect_reg(REG_HELD + 12'(4 * b), 0, $sformatf("HELD[%0d] second read", b));
      end
      env.wait_cycles(ROUND);
    end
    for (int b = 0; b < env.n_user; b++)
      void'(dln_report::check(seen[b], $sformatf("beam %0d never posted in %0d rounds", b, rounds)));
  endtask

  virtual task run();
    bit [31:0] value;
    bit [31:0] count;
    bit slverr;
    dln_beam_result_t result;
    longint reset_time[MAX_USER];
    longint started = longint'(env.cycle());
    int stall_beam = 0;

    dln_report::note("ctl_regs2: reset");
    env.lanes.resize(130000);
    env.lanes.fill_all_noise(8230.0, env.rng);
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    build_map();
    check_map_reset("after reset");
    check_holes("after reset");
    check_misaligned("after reset");
    check_map_reset("after the accesses outside the map");
    check_read_write();
    check_read_only();
    check_requests();
    check_w1c(32'(1) << IRQ_COMMIT_ERR | 32'(1) << IRQ_CANCEL_ERR, "after refused requests");

    // Align, run pass-through beams and make the counters count
    dln_report::note("ctl_regs2: alignment and counters");
    env.set_sync_time(sync_time);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();
    commit_settled(env.all_user_targets(), 8'd1);
    env.write_reg(REG_LINK_DROP_CYCLES, 100);
    check_counter_under_reads(2, 300);
    check_comb_sat();

    // Output drops under a long stall
    env.beams.stall_once(stall_beam, 1500);
    env.wait_cycles(2500);
    env.check_beam(stall_beam, env.horizon(), result);
    read_clear(REG_OUT_DROP + 12'(4 * stall_beam), result.skid_drops, "OUT_DROP under a stall");
    void'(dln_report::check(result.skid_drops > 0, "the stall dropped no block"));
    check_w1c(32'(1) << IRQ_LINK_DROP | 32'(1) << IRQ_COMB_SAT | 32'(1) << IRQ_OUT_DROP,
              "after gaps, saturation and drops");

    // Every beam posts once its window comes round, then snapshots skip around a re-sync
    dln_report::note("ctl_regs2: solver counters");
    load_aux_set(env.n_user);
    commit_settled(32'(1) << TGT_AUX, 8'd4);
    for (int b = 0; b < env.n_user; b++) adapt(b, 1, 1, 8, 0, all_aux(), reset_time[b]);
    wait_posts(240);
    for (int b = 0; b < env.n_user; b++) env.read_reg(REG_SKIPS + 12'(4 * b), count);
    env.lanes.mark_all(int'(env.lanes.link_time) + 300);
    env.pulse_sync();
    env.wait_running();
    env.wait_cycles(3 * ROUND);
    for (int b = 0; b < env.n_user; b++)
      read_clear_some(REG_SKIPS + 12'(4 * b), $sformatf("SKIPS[%0d] after a re-sync", b), count);
    for (int b = 0; b < env.n_user; b++) begin
      read_clear(REG_FAULTS + 12'(4 * b), 0, $sformatf("FAULTS[%0d]", b));
      read_clear(REG_CANC_SAT + 12'(4 * b), 0, $sformatf("CANC_SAT[%0d]", b));
    end
    dln_report::measure("regs2_cycles", real'(longint'(env.cycle()) - started));
  endtask
endclass

`DLN_TEST(ctl_regs2)
