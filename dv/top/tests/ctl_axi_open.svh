// Commits against an open loader burst

class ctl_axi_open extends ctl_base;
  // Beats of a flat table that passes one element
  function void element_beats(int elem, output bit [127:0] data[$], output bit [15:0] strb[$]);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    data.delete();
    strb.delete();
    foreach (vector[e]) vector[e] = (e == elem) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    for (int k = 0; k < N_SUB; k++) begin
      for (int e = 0; e < MAX_ELEM; e += 4) begin
        data.push_back({words[k][e+3], words[k][e+2], words[k][e+1], words[k][e]});
        strb.push_back(16'hFFFF);
      end
    end
  endfunction

  // Slow burst to one target; while it is open, commits naming it must be refused
  task burst_with_commits(string what, bit [16:0] addr, bit [31:0] target, int elem,
                          bit [31:0] other_ok, byte unsigned epoch);
    bit [127:0] data [$];
    bit [ 15:0] strb [$];
    bit [  1:0] resp;
    element_beats(elem, data, strb);
    env.axi.w_idle_percent = 85;
    fork
      env.axi.write_burst(addr, data, strb, resp, 4'h6);
      begin
        bit [3:0] code;
        bit found;
        longint seen;
        bit [31:0] value;
        ctl_state_t earlier;
        wait_aw_accepted(env.axi.aw_cycle);
        env.model.axi_open(env.axi.aw_cycle, TIME_NONE, target);
        poll_reg(REG_AXI_OPEN, target, target, 50, found, seen, value);
        void'(dln_report::check(found, {"AXI_OPEN never showed the ", what, " burst"}));

        // Commit the open target alone, then with a free one
        read_state(earlier);
        env.commit(target, env.commit_time(512), epoch, code);
        dln_report::check_eq(code, CODE_AXI_OPEN, {"commit of the open ", what, " target"});
        env.commit(target | other_ok, env.commit_time(512), epoch, code);
        dln_report::check_eq(code, CODE_AXI_OPEN, {
                             "commit of the open ", what, " target with another"});
        expect_state(earlier, {"after the commits against the open ", what, " burst"});
        expect_irq(32'(1) << IRQ_COMMIT_ERR, "commits against an open burst");

        // Commit another target, which goes ahead
        if (other_ok != 0) env.commit_ok(other_ok, env.commit_time(512), epoch);
      end
    join
    env.axi.w_idle_percent = 0;
    env.model.axi_open_until[$] = longint'(env.axi.b_cycle);
    dln_report::check_eq(resp, AXI_RESP_OKAY, {"BRESP of the slow ", what, " burst"});
    env.model.axi_store(addr, data);
    expect_reg(REG_AXI_OPEN, 0, {"AXI_OPEN after the ", what, " response"});
  endtask

  virtual task run();
    int free_beam = (env.n_user > 2) ? 2 : 0;
    bit [31:0] words[MAX_ELEM];
    bit [3:0] code;
    longint last_time;
    real worst_db;

    dln_report::note("ctl_axi_open: bring-up");
    run_pass_through(30000);
    load_element(free_beam, 14 % env.n_elem);

    // Hold beam 1 open and commit the free beam meanwhile
    dln_report::note($sformatf("ctl_axi_open: beam 1 open, beam %0d free", free_beam));
    burst_with_commits("beam 1", AXI_USER_BASE + 17'(AXI_REGION_BYTES), 32'h2, 12 % env.n_elem,
                       32'd1 << free_beam, 8'd2);

    // Commit the table that the slow burst loaded
    last_time = env.commit_time(256);
    env.commit_ok(32'h2, last_time, 8'd3);

    // Hold the auxiliary set, then the calibration bank, open, once beam 1 has switched
    check_switch(32'h2, "commit of the slow burst's table");
    dln_report::note("ctl_axi_open: auxiliary set open");
    burst_with_commits("auxiliary", AXI_AUX_BASE + 17'(AXI_REGION_BYTES), 32'd1 << TGT_AUX, 3, 0,
                       8'd4);
    dln_report::note("ctl_axi_open: calibration open");
    foreach (words[e]) words[e] = UNITY_Q14;
    env.axi.w_idle_percent = 0;
    fork
      begin
        bit [127:0] data [$];
        bit [ 15:0] strb [$];
        bit [  1:0] resp;
        for (int e = 0; e < MAX_ELEM; e += 4) begin
          data.push_back({words[e+3], words[e+2], words[e+1], words[e]});
          strb.push_back(16'hFFFF);
        end
        env.axi.w_idle_percent = 95;
        env.axi.write_burst(AXI_CAL_BASE, data, strb, resp, 4'h7);
        env.axi.w_idle_percent = 0;
        env.model.axi_open_until[$] = longint'(env.axi.b_cycle);
        dln_report::check_eq(resp, AXI_RESP_OKAY, "BRESP of the slow calibration burst");
        env.model.axi_store(AXI_CAL_BASE, data);
      end
      begin
        wait_aw_accepted(env.axi.aw_cycle);
        env.model.axi_open(env.axi.aw_cycle, TIME_NONE, 32'd1 << TGT_CAL);
        env.commit(32'd1 << TGT_CAL, env.commit_time(512), 8'd5, code);
        dln_report::check_eq(code, CODE_AXI_OPEN, "commit of the open calibration bank");
      end
    join

    // Check beam 1 and the free beam on their new elements
    env.wait_time(last_time + 16 * 80);
    env.wait_cycles(800);
    check_outputs("axi_open_error_db", worst_db);
    check_epoch_regs("after the open-burst commits");
  endtask
endclass

`DLN_TEST(ctl_axi_open)
