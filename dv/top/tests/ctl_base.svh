// Control-path test helpers

virtual class ctl_base extends dp_base;
  typedef struct {
    bit [31:0] pending;
    bit [31:0] axi_open;
    bit [31:0] epoch_user;
    bit [31:0] epoch_other;
    bit [31:0] mask_active;
  } ctl_state_t;

  // Cycles from the call of an APB write to its completion, measured per register
  longint commit_latency = -1;
  longint cancel_latency = -1;

  // Show more error lines with +MAX_MESSAGES=n
  function new();
    int limit;
    if ($value$plusargs("MAX_MESSAGES=%d", limit)) dln_report::max_messages = limit;
  endfunction

  // Bring up with beam b passing element b under epoch 1
  task run_pass_through(int samples);
    bring_up(samples);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    align();
    commit_settled(env.all_user_targets(), 8'd1);
  endtask

  // Commit shortly ahead and check the commit registers on both sides of the switch, so that
  // the shadows can be loaded after it
  task commit_settled(bit [31:0] targets, byte unsigned epoch);
    longint commit_time = env.commit_time(128);
    env.commit_ok(targets, commit_time, epoch);
    check_switch(targets, $sformatf("commit of 0x%03h at %0d", targets, commit_time));
  endtask

  task read_state(output ctl_state_t state);
    env.read_reg(REG_PENDING, state.pending);
    env.read_reg(REG_AXI_OPEN, state.axi_open);
    env.read_reg(REG_EPOCH_USER, state.epoch_user);
    env.read_reg(REG_EPOCH_OTHER, state.epoch_other);
    env.read_reg(REG_MASK_ACTIVE, state.mask_active);
  endtask

  // A refused request must leave every commit register as it was
  task expect_state(ctl_state_t earlier, string what);
    ctl_state_t now;
    read_state(now);
    dln_report::check_eq(now.pending, earlier.pending, {what, ": PENDING"});
    dln_report::check_eq(now.axi_open, earlier.axi_open, {what, ": AXI_OPEN"});
    dln_report::check_eq(now.epoch_user, earlier.epoch_user, {what, ": EPOCH_USER"});
    dln_report::check_eq(now.epoch_other, earlier.epoch_other, {what, ": EPOCH_OTHER"});
    dln_report::check_eq(now.mask_active, earlier.mask_active, {what, ": MASK_ACTIVE"});
  endtask

  task check_epoch_regs(string what);
    expect_commit_reg(REG_EPOCH_USER, {what, ": EPOCH_USER"});
    expect_commit_reg(REG_EPOCH_OTHER, {what, ": EPOCH_OTHER"});
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_reg(addr, value);
    dln_report::check_eq(value, expected, what);
  endtask

  // Read IRQ_STATUS, check the given bits are set, then clear them
  task expect_irq(bit [31:0] bits, string what);
    bit [31:0] value;
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value & bits, bits, {what, ": IRQ_STATUS bits"});
    env.write_reg(REG_IRQ_STATUS, bits);
  endtask

  // Shadow table of a beam that passes one element with a given weight
  task load_element(int beam, int elem, bit [31:0] weight = UNITY_Q14);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e == elem) ? weight : 0;
    dln_env::flat_table(vector, words);
    env.load_user(beam, words);
  endtask

  // Flat auxiliary tables, auxiliary beam a passing element a + offset
  task load_aux_set(int offset);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    for (int a = 0; a < env.n_aux; a++) begin
      foreach (vector[e]) vector[e] = (e == (a + offset) % env.n_elem) ? UNITY_Q14 : 0;
      dln_env::flat_table(vector, words);
      env.load_aux(a, words);
    end
  endtask

  // Calibration table, unity except one element
  task load_cal_one(int elem, bit [31:0] coefficient);
    bit [31:0] words[MAX_ELEM];
    foreach (words[e]) words[e] = (e == elem) ? coefficient : UNITY_Q14;
    env.load_cal(words);
  endtask

  // A commit whose COMMIT write completes at a chosen cycle; the model decides the code
  task timed_commit(bit [31:0] targets, longint commit_time, byte unsigned epoch,
                    longint done_cycle, output bit [3:0] code, output longint done_time);
    bit [31:0] word = targets | (32'(epoch) << EPOCH_LSB);
    bit [31:0] status;
    bit [3:0] expected;
    bit slverr;
    longint call_cycle;
    env.write_reg(REG_COMMIT_TIME_LO, commit_time[31:0]);
    env.write_reg(REG_COMMIT_TIME_HI, commit_time[63:32]);

    // Start the write so that it completes in done_cycle if the latency holds
    if (commit_latency < 0) commit_latency = 3;
    while (longint'(env.cycle()) < done_cycle - commit_latency) @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.write(REG_COMMIT, word, slverr);
    commit_latency = longint'(env.apb.done_cycle) - call_cycle;
    done_time = env.model.time_at(env.apb.done_cycle);

    // Check against the model at the real completion cycle
    expected = env.model.commit(env.apb.done_cycle, word, commit_time);
    env.read_reg(REG_COMMIT_STATUS, status);
    code = status[3:0];
    dln_report::check_eq(
        code, expected, $sformatf(
        "COMMIT_CODE of commit 0x%08h at %0d, TIME %0d", word, commit_time, done_time));
    dln_report::check_eq(slverr, expected != CODE_OK, "PSLVERR of the COMMIT write");
    dln_report::note($sformatf(
                     "timed commit 0x%03h at %0d completed at TIME %0d (T - TIME = %0d): code %0d",
                     targets,
                     commit_time,
                     done_time,
                     commit_time - done_time,
                     code
                     ));
  endtask

  // A cancel whose CANCEL write completes at a chosen cycle, no model check
  task timed_cancel(bit [31:0] targets, longint done_cycle, output bit [3:0] code,
                    output bit slverr, output longint done_time);
    bit [31:0] status;
    longint call_cycle;
    if (cancel_latency < 0) cancel_latency = 3;
    while (longint'(env.cycle()) < done_cycle - cancel_latency) @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.write(REG_CANCEL, targets, slverr);
    cancel_latency = longint'(env.apb.done_cycle) - call_cycle;
    done_time = env.model.time_at(env.apb.done_cycle);
    env.read_reg(REG_COMMIT_STATUS, status);
    code = status[7:4];
  endtask

  // Poll a register until (value & mask) == match; returns the sample time of the matching read
  task poll_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] match, int limit, output bit found,
                output longint seen_time, output bit [31:0] value);
    found = 0;
    seen_time = -1;
    for (int i = 0; i < limit; i++) begin
      env.read_reg(addr, value);
      if ((value & mask) == match) begin
        found = 1;
        seen_time = env.model.time_at(env.apb.done_cycle);
        return;
      end
      env.wait_cycles(8);
    end
  endtask

  // Wait for a burst started in the background to have its write address accepted
  task wait_aw_accepted(longint unsigned since);
    for (int i = 0; i < 20000 && env.axi.aw_cycle <= since; i++) @(posedge env.sys.clk);
    void'(dln_report::check(
        env.axi.aw_cycle > since, "write address of the background burst never accepted"
    ));
  endtask
endclass
