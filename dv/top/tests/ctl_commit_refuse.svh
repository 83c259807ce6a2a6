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
    int pending_beam = (env.n_user > 2) ? 2 : 0;
    bit [31:0] pending_target = 32'd1 << pending_beam;
    bit [16:0] open_addr = AXI_USER_BASE + 17'(3 * AXI_REGION_BYTES);
    bit [31:0] open_target = 32'h8;
    bit [31:0] absent;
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
    load_element(1, env.n_elem / 4 + 1);
    load_element(pending_beam, env.n_elem / 4 + 2);

    dln_report::note("ctl_commit_refuse: NO_TARGET");
    refuse("NO_TARGET", 32'h0, env.commit_time(512), 8'd9, CODE_NO_TARGET);

    // Name only user beams that the build lacks and reserved bits
    absent = 32'hFFFF & ~env.all_user_targets() & ~(32'h7 << TGT_AUX);
    refuse($sformatf("NO_TARGET with only absent or reserved bits 0x%04h", absent), absent,
           env.commit_time(512), 8'd9, CODE_NO_TARGET);

    dln_report::note("ctl_commit_refuse: UNALIGNED");
    refused_time = env.commit_time(512) + 8;
    refuse("UNALIGNED", 32'h2, refused_time, 8'd9, CODE_UNALIGNED);

    dln_report::note("ctl_commit_refuse: LATE");
    now = env.time_now() & ~64'hF;
    refuse("LATE ahead", 32'h2, now + 16, 8'd9, CODE_LATE);
    refuse("LATE past", 32'h2, now - 160, 8'd9, CODE_LATE);
    refuse("UNALIGNED before LATE", 32'h2, now - 152, 8'd9, CODE_UNALIGNED);

    // Leave one beam pending, then overlap it
    dln_report::note($sformatf("ctl_commit_refuse: PENDING on beam %0d", pending_beam));
    pending_time = env.commit_time(3000);
    env.commit_ok(pending_target, pending_time, 8'd4);
    refuse("PENDING", 32'h2 | pending_target, env.commit_time(600), 8'd9, CODE_PENDING);
    refuse("LATE before PENDING", pending_target, now, 8'd9, CODE_LATE);

    // Hold beam 3 open on the loader and commit it with beam 1. Use the auxiliary set in a
    // build without beam 3.
    if (env.n_user < 4) begin
      open_addr   = AXI_AUX_BASE;
      open_target = 32'd1 << TGT_AUX;
    end
    dln_report::note($sformatf("ctl_commit_refuse: AXI_OPEN on target 0x%03h", open_target));
    foreach (vector[e]) vector[e] = (e == 12 % env.n_elem) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    for (int k = 0; k < N_SUB; k++)
      for (int e = 0; e < MAX_ELEM; e += 4) begin
        data.push_back({words[k][e+3], words[k][e+2], words[k][e+1], words[k][e]});
        strb.push_back(16'hFFFF);
      end
    env.axi.w_idle_percent = 90;
    fork
      begin
        env.axi.write_burst(open_addr, data, strb, resp);
      end
      begin
        bit found;
        longint seen;
        bit [31:0] value;
        longint unsigned since = env.axi.aw_cycle;
        wait_aw_accepted(since);
        env.model.axi_open(env.axi.aw_cycle, TIME_NONE, open_target);
        poll_reg(REG_AXI_OPEN, open_target, open_target, 50, found, seen, value);
        void'(dln_report::check(found, "AXI_OPEN never showed the open target"));
        refuse("AXI_OPEN", 32'h2 | open_target, env.commit_time(512), 8'd9, CODE_AXI_OPEN);
        refuse("PENDING before AXI_OPEN", pending_target | open_target, env.commit_time(512), 8'd9,
               CODE_PENDING);
      end
    join
    env.axi.w_idle_percent = 0;
    env.model.axi_open_until[$] = longint'(env.axi.b_cycle);
    dln_report::check_eq(resp, AXI_RESP_OKAY, "BRESP of the slow burst to the open target");
    env.model.axi_store(open_addr, data);

    // Check past every refused time that only the pending beam switched
    dln_report::note("ctl_commit_refuse: outputs after the refused times");
    env.wait_time(pending_time + 16 * 80);
    env.wait_cycles(800);
    check_outputs("commit_refuse_error_db", worst_db);
    check_epoch_regs("after the refusals");
  endtask
endclass

`DLN_TEST(ctl_commit_refuse)
