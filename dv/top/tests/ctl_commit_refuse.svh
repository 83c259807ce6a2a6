// Every commit refusal code, each from a state it would have changed

class ctl_commit_refuse extends ctl_base;
  // A refused request: expected code from the model, then every register as it was
  task refuse(string what, bit [31:0] targets, longint commit_time, byte unsigned epoch,
              bit [3:0] expected);
    ctl_state_t earlier;
    bit [3:0] code;
    bit [31:0] value;
    read_state(earlier);
    env.commit(targets, commit_time, epoch, code);
    dln_report::check_eq(code, expected, {"code of the ", what, " commit"});
    expect_state(earlier, {"after the ", what, " commit"});
    env.read_reg(REG_COMMIT, value);
    dln_report::check_eq(value, targets | (32'(epoch) << EPOCH_LSB), {
                         "COMMIT read after the ", what, " commit"});
    expect_irq(32'(1) << IRQ_COMMIT_ERR, what);
  endtask

  virtual task run();
    bit [16:0] beam3 = AXI_USER_BASE + 17'(3 * AXI_REGION_BYTES);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    bit [127:0] data[$];
    bit [15:0] strb[$];
    bit [1:0] resp;
    longint now;
    longint pending_time;
    longint refused_time;
    real worst_db;

    dln_report::note("ctl_commit_refuse: bring-up");
    bring_up(30000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;

    // Commit before the first alignment
    dln_report::note("ctl_commit_refuse: NO_TIME before alignment");
    load_element(0, 5);
    refuse("NO_TIME", 32'h1, sync_time + 1024, 8'd9, CODE_NO_TIME);
    refuse("NO_TIME without targets", 32'h0, sync_time + 1024, 8'd9, CODE_NO_TIME);

    // Align, beam 0 stays silent because its commit was refused
    align();
    env.wait_cycles(600);
    load_pass_through();
    commit_settled(env.all_user_targets(), 8'd1);

    // Load shadows that a wrongly accepted commit would bring live
    load_element(1, 9);
    load_element(2, 10);

    dln_report::note("ctl_commit_refuse: NO_TARGET");
    refuse("NO_TARGET", 32'h0, env.commit_time(512), 8'd9, CODE_NO_TARGET);

    dln_report::note("ctl_commit_refuse: UNALIGNED");
    refused_time = env.commit_time(512) + 8;
    refuse("UNALIGNED", 32'h2, refused_time, 8'd9, CODE_UNALIGNED);

    dln_report::note("ctl_commit_refuse: LATE");
    now = env.time_now() & ~64'hF;
    refuse("LATE ahead", 32'h2, now + 16, 8'd9, CODE_LATE);
    refuse("LATE past", 32'h2, now - 160, 8'd9, CODE_LATE);
    refuse("UNALIGNED before LATE", 32'h2, now - 152, 8'd9, CODE_UNALIGNED);

    // Leave beam 2 pending, then overlap it
    dln_report::note("ctl_commit_refuse: PENDING");
    pending_time = env.commit_time(3000);
    env.commit_ok(32'h4, pending_time, 8'd4);
    refuse("PENDING", 32'h6, env.commit_time(600), 8'd9, CODE_PENDING);
    refuse("LATE before PENDING", 32'h4, now, 8'd9, CODE_LATE);

    // Hold beam 3 open on the loader and commit it with beam 1
    dln_report::note("ctl_commit_refuse: AXI_OPEN");
    foreach (vector[e]) vector[e] = (e == 12) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    for (int k = 0; k < N_SUB; k++)
      for (int e = 0; e < MAX_ELEM; e += 4) begin
        data.push_back({words[k][e+3], words[k][e+2], words[k][e+1], words[k][e]});
        strb.push_back(16'hFFFF);
      end
    env.axi.w_idle_percent = 90;
    fork
      begin
        env.axi.write_burst(beam3, data, strb, resp);
      end
      begin
        bit found;
        longint seen;
        bit [31:0] value;
        longint unsigned since = env.axi.aw_cycle;
        wait_aw_accepted(since);
        env.model.axi_open(env.axi.aw_cycle, TIME_NONE, 32'h8);
        poll_reg(REG_AXI_OPEN, 32'h8, 32'h8, 50, found, seen, value);
        void'(dln_report::check(found, "AXI_OPEN never showed beam 3"));
        refuse("AXI_OPEN", 32'hA, env.commit_time(512), 8'd9, CODE_AXI_OPEN);
        refuse("PENDING before AXI_OPEN", 32'hC, env.commit_time(512), 8'd9, CODE_PENDING);
      end
    join
    env.axi.w_idle_percent = 0;
    env.model.axi_open_until[$] = longint'(env.axi.b_cycle);
    dln_report::check_eq(resp, AXI_RESP_OKAY, "BRESP of the slow burst to beam 3");
    env.model.axi_store(beam3, data);

    // Check past every refused time that only beam 2 switched
    dln_report::note("ctl_commit_refuse: outputs after the refused times");
    env.wait_time(pending_time + 16 * 80);
    env.wait_cycles(800);
    check_outputs("commit_refuse_error_db", worst_db);
    check_epoch_regs("after the refusals");
  endtask
endclass

`DLN_TEST(ctl_commit_refuse)
