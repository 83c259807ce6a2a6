// Commit and cancel writes held through reset and the clearing sweep

class ctl_reset_commit extends ctl_base;
  localparam longint OPEN_AFTER_RELEASE = 34;
  localparam longint NO_WAIT_CYCLES = 1;
  localparam longint CHECK_WAIT = 1;
  localparam bit [31:0] PARKED = 32'hFFFF_FFFF;

  // Closed-port watch over one reset
  bit watching;
  int closed_checks;
  int closed_errors;
  longint latest_request = -1;

  // Check PREADY, PSLVERR and PRDATA from the fall of reset to the end of the sweep
  task watch_apb();
    forever begin
      bit closed;
      @(posedge env.sys.clk);
      if (!watching) continue;
      closed = env.sys.rst_n === 1'b0 ||
          longint'(env.cycle()) < env.reset_release_cycle + OPEN_AFTER_RELEASE;
      if (!closed) continue;
      closed_checks++;
      if (env.apb.vif.pready !== 1'b0 || env.apb.vif.pslverr !== 1'b0 ||
          env.apb.vif.prdata !== 32'h0) begin
        if (closed_errors++ < 4)
          dln_report::error($sformatf(
                            "cycle %0d in reset or the sweep: pready %b pslverr %b prdata %h",
                            env.cycle(),
                            env.apb.vif.pready,
                            env.apb.vif.pslverr,
                            env.apb.vif.prdata
                            ));
      end
    end
  endtask

  // First cycle at or after a given one in which lane 0 took a beat
  function longint first_lane_accept(longint from_cycle);
    for (longint n = 0; n < env.lanes.length; n++)
    if (env.lanes.accepted(0, n) && env.lanes.present_cycle(0, n) >= from_cycle)
      return longint'(env.lanes.present_cycle(0, n));
    return -1;
  endfunction

  // Completion cycle the specification gives an access set up in a cycle
  function longint expected_done(longint setup_cycle, bit request);
    longint open_cycle = env.reset_release_cycle + OPEN_AFTER_RELEASE;
    longint done = setup_cycle + NO_WAIT_CYCLES;
    if (done < open_cycle) done = open_cycle;
    return done + (request ? CHECK_WAIT : 0);
  endfunction

  // Start an access so that its setup phase falls in a given cycle
  task access_at(longint setup_cycle, bit write, bit [11:0] addr, bit [31:0] word,
                 output bit [31:0] rdata, output bit slverr);
    while (longint'(env.cycle()) < setup_cycle - 2) @(posedge env.sys.clk);
    env.apb.access(write, addr, word, rdata, slverr);
  endtask

  // Compare the commit registers with the model after a request
  task check_request_result(string label, bit [11:0] addr, bit [31:0] word);
    bit [31:0] value;
    bit [31:0] expected;
    expect_reg(addr, word, {label, ": read back"});
    expected = {20'h0, env.model.sync_code, env.model.cancel_code, env.model.commit_code};
    expect_reg(REG_COMMIT_STATUS, expected, {label, ": COMMIT_STATUS"});
    expect_commit_reg(REG_PENDING, {label, ": PENDING"});
    check_epoch_regs(label);
    env.read_reg(REG_IRQ_STATUS, value);
    expected = env.model.irq_status & ((32'd1 << IRQ_COMMIT_ERR) | (32'd1 << IRQ_CANCEL_ERR));
    dln_report::check_eq(value & 32'h3, expected, {label, ": IRQ_STATUS request bits"});
    env.write_reg(REG_IRQ_STATUS, 32'h3);
    env.model.irq_status &= ~32'h3;
  endtask

  // Tell the model about a completed request and check its code and PSLVERR
  function void judge_request(string label, bit [11:0] addr, bit [31:0] word, bit slverr,
                              longint commit_time);
    bit [3:0] expected;
    if (addr == REG_COMMIT) begin
      expected = env.model.commit(longint'(env.apb.done_cycle), word, commit_time);
      dln_report::check_eq(slverr, expected != CODE_OK, {label, ": PSLVERR of the COMMIT write"});
    end else begin
      expected = env.model.cancel(longint'(env.apb.done_cycle), word);
      dln_report::check_eq(slverr, expected != CODE_CANCEL_OK, {
                           label, ": PSLVERR of the CANCEL write"});
    end
    dln_report::note($sformatf(
                     "%s: %s write done in cycle %0d, code %0d expected",
                     label,
                     addr == REG_COMMIT ? "COMMIT" : "CANCEL",
                     env.apb.done_cycle,
                     expected
                     ));
  endfunction

  // Check the completion cycle of one held access
  function void check_done(string label, bit request);
    longint expected = expected_done(longint'(env.apb.setup_cycle), request);
    longint release_cycle = env.reset_release_cycle;
    dln_report::note($sformatf(
                     "%s: reset released in cycle %0d, set up in %0d, done in %0d, expected %0d",
                     label,
                     release_cycle,
                     longint'(env.apb.setup_cycle) - release_cycle,
                     longint'(env.apb.done_cycle) - release_cycle,
                     expected - release_cycle
                     ));
    dln_report::check_eq(env.apb.done_cycle, expected, {label, ": completion cycle"});
  endfunction

  // The lanes open in the same cycle as the APB port, from the same INIT_DONE
  function void check_lane_open(string label);
    longint lane_cycle = first_lane_accept(env.reset_release_cycle);
    dln_report::check_eq(lane_cycle, env.reset_release_cycle + OPEN_AFTER_RELEASE, {
                         label, ": first lane beat after the release"});
  endfunction

  function void finish_watch(string label);
    watching = 0;
    void'(dln_report::check(
        closed_checks > OPEN_AFTER_RELEASE,
        $sformatf(
            "%s: APB checked in only %0d closed cycles", label, closed_checks)
    ));
  endfunction

  function void start_watch();
    closed_checks = 0;
    watching = 1;
  endfunction

  // A request or a read set up at an offset from the release of a reset of a given length; a
  // negative offset sets it up while rst_ni is low
  task sweep_access(string label, bit [11:0] addr, bit [31:0] word, int offset, int reset_cycles);
    bit [31:0] rdata;
    bit slverr;
    bit write = addr != REG_STATUS;
    bit request = addr == REG_COMMIT || addr == REG_CANCEL;
    start_watch();
    fork
      env.reset(reset_cycles);
      begin
        wait (env.sys.rst_n === 1'b0);
        if (offset < 0) begin
          repeat (reset_cycles + offset) @(posedge env.sys.clk);
          env.apb.access(write, addr, word, rdata, slverr);
        end else begin
          wait (env.sys.rst_n === 1'b1);
          access_at(env.reset_release_cycle + offset, write, addr, word, rdata, slverr);
          if (offset > 0)
            dln_report::check_eq(longint'(env.apb.setup_cycle) - env.reset_release_cycle, offset, {
                                 label, ": setup cycle after the release"});
        end
      end
    join
    finish_watch(label);
    check_done(label, request);
    check_lane_open(label);
    if (request) begin
      longint done_after = longint'(env.apb.done_cycle) - env.reset_release_cycle;
      if (offset < OPEN_AFTER_RELEASE - 1 && done_after > latest_request)
        latest_request = done_after;
      judge_request(label, addr, word, slverr, 0);
      check_request_result(label, addr, word);
    end else begin
      dln_report::check_eq(slverr, 0, {label, ": PSLVERR of the STATUS read"});
      dln_report::check_eq(rdata, 32'h1, {label, ": STATUS read"});
    end
  endtask

  // Align on fresh marks and check that the time base runs
  task realign(longint new_sync_time);
    env.set_sync_time(new_sync_time);
    env.lanes.mark_all(int'(env.lanes.link_time) + 60);
    env.pulse_sync();
    env.wait_running();
    env.wait_cycles(4);
  endtask

  // A request in its access phase when rst_ni falls, with a commit pending and the time base
  // running; the request completes after the sweep as if it had started then
  task interrupted_request(string label, string key, bit [11:0] addr, bit [31:0] word,
                           int reset_cycles, longint new_sync_time);
    bit [31:0] rdata;
    bit slverr;
    longint pending_time;
    longint request_time;
    bit [31:0] status;

    // One entry pending, and the request's own time ahead of the lead
    realign(new_sync_time);
    load_element(0, 1 % env.n_elem);
    pending_time = env.commit_time(6000);
    env.commit_ok(32'h1, pending_time, 8'd3);
    request_time = env.commit_time(3000);
    env.write_reg(REG_COMMIT_TIME_LO, request_time[31:0]);
    env.write_reg(REG_COMMIT_TIME_HI, request_time[63:32]);
    env.read_reg(REG_PENDING, status);
    dln_report::check_eq(status, 32'h1, {label, ": PENDING before the reset"});

    start_watch();
    fork
      env.apb.access(1'b1, addr, word, rdata, slverr);
      begin
        wait (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b0);
        env.reset(reset_cycles);
      end
    join
    finish_watch(label);
    void'(dln_report::check(
        env.apb.setup_cycle < env.reset_release_cycle - reset_cycles,
        $sformatf(
            "%s: the request was not set up before the reset", label)
    ));
    check_done(label, 1);
    dln_report::measure($sformatf("%s_done_cycles", key),
                        real'(longint'(env.apb.done_cycle) - env.reset_release_cycle));
    check_lane_open(label);
    judge_request(label, addr, word, slverr, 0);
    check_request_result(label, addr, word);

    // Neither the discarded entry nor the request applies on the next timeline
    realign(new_sync_time);
    env.wait_time(pending_time + 512);
    env.wait_time(request_time + 512);
    check_epoch_regs({label, ": after both times"});
    expect_reg(REG_PENDING, 0, {label, ": PENDING after both times"});
  endtask

  virtual task run();
    bit [31:0] commit_word = 32'h1 | (32'd1 << TGT_AUX) | (32'(8'h5A) << EPOCH_LSB);
    bit [31:0] cancel_word = 32'h1 | (32'd1 << TGT_CAL);
    int offsets[$] = '{-2, 1, 7, 20, 31, 32, 33, 34};
    longint base_time = 64'h0000_0002_0000_0000;
    longint commit_time;
    bit [31:0] value;

    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    env.lanes.resize(80000);
    env.lanes.fill_all_noise(noise_rms, env.rng);
    fork
      watch_apb();
    join_none
    env.lanes.start();
    env.wait_cycles(30);

    // Add setup points drawn from the seed, from reset to past the sweep
    repeat (4) offsets.push_back(int'(env.rng.below(44)) - 2);

    // Requests and a read set up during reset and at points of the sweep
    dln_report::note("ctl_reset_commit: requests through reset and the sweep");
    foreach (offsets[i]) begin
      int reset_cycles = 2 + int'(env.rng.below(6));
      sweep_access($sformatf("commit at %0d", offsets[i]), REG_COMMIT, commit_word + 32'(i << 24),
                   offsets[i], reset_cycles);
      sweep_access($sformatf("cancel at %0d", offsets[i]), REG_CANCEL, cancel_word + 32'(i << 24),
                   offsets[i], reset_cycles);
      if (offsets[i] >= 31)
        sweep_access($sformatf("read at %0d", offsets[i]), REG_STATUS, 0, offsets[i], reset_cycles);
    end

    dln_report::measure("sweep_request_done_cycles", real'(latest_request));

    // Requests cut by a reset while the time base runs and a commit is pending
    dln_report::note("ctl_reset_commit: requests cut by a reset");
    interrupted_request("held commit", "held_commit", REG_COMMIT, 32'h2 | (32'(8'h21) << EPOCH_LSB),
                        3, base_time);
    interrupted_request("held cancel", "held_cancel", REG_CANCEL, 32'h1, 5, base_time + 64'h1000);

    // The block takes commits again once aligned
    dln_report::note("ctl_reset_commit: commit after the last reset");
    realign(base_time);
    load_element(0, 2 % env.n_elem);
    commit_time = env.commit_time(256);
    env.commit_ok(32'h1, commit_time, 8'h66);
    env.wait_time(commit_time + 512);
    check_epoch_regs("after the commit that follows the resets");
    env.read_reg(REG_EPOCH_USER, value);
    dln_report::check_eq(value[7:0], 8'h66, "EPOCH_USER of beam 0 after the last commit");
  endtask
endclass

`DLN_TEST(ctl_reset_commit)
