// Requests that meet in one cycle

class ctl_race extends ctl_base;
  localparam bit [16:0] BEAM1_ADDR = AXI_USER_BASE + 17'(AXI_REGION_BYTES);

  longint commit_cycles = -1;
  longint cancel_cycles = -1;
  longint next_sync = 64'h0000_0004_0000_0000;

  // Cycles from the call of a COMMIT or CANCEL write to its completion, from refused requests
  task measure_requests();
    longint call_cycle;
    bit slverr;
    bit [3:0] code;
    @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.write(REG_COMMIT, 32'h0, slverr);
    commit_cycles = longint'(env.apb.done_cycle) - call_cycle;
    code = env.model.commit(longint'(env.apb.done_cycle), 32'h0, 0);
    check_request("probe commit", code, slverr, 1);
    @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.apb.write(REG_CANCEL, 32'h1, slverr);
    cancel_cycles = longint'(env.apb.done_cycle) - call_cycle;
    code = env.model.cancel(longint'(env.apb.done_cycle), 32'h1);
    check_request("probe cancel", code, slverr, 0);
    dln_report::note(
        $sformatf(
        "ctl_race: COMMIT write %0d cycles, CANCEL write %0d cycles", commit_cycles, cancel_cycles
        ));
  endtask

  // Start a COMMIT or CANCEL write so that it completes in a given cycle
  task request_at(bit [11:0] addr, bit [31:0] word, longint done_cycle, output bit slverr);
    longint latency = (addr == REG_COMMIT) ? commit_cycles : cancel_cycles;
    void'(dln_report::check(
        longint'(env.cycle()) < done_cycle - latency,
        $sformatf(
            "request to complete in cycle %0d set up too late", done_cycle)
    ));
    while (longint'(env.cycle()) < done_cycle - latency) @(posedge env.sys.clk);
    env.apb.write(addr, word, slverr);
  endtask

  // Start a burst so that its write address is accepted in a given cycle
  task burst_at(bit [16:0] addr, bit [127:0] data[$], longint aw_cycle, output bit [1:0] resp);
    bit [15:0] strb[$];
    foreach (data[i]) strb.push_back(16'hFFFF);
    while (longint'(env.cycle()) < aw_cycle - 2) @(posedge env.sys.clk);
    env.axi.write_burst(addr, data, strb, resp);
  endtask

  // A full flat table passing one element
  function void table_beats(int elem, output bit [127:0] data[$]);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    data.delete();
    foreach (vector[e]) vector[e] = (e == elem) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    for (int k = 0; k < N_SUB; k++)
    for (int e = 0; e < MAX_ELEM; e += 4)
    data.push_back({words[k][e+3], words[k][e+2], words[k][e+1], words[k][e]});
  endfunction

  // Judge a burst in the model, with its response and shadow write
  function bit [1:0] judge_burst(bit [16:0] addr, bit [127:0] data[$]);
    bit [1:0] expected = env.model.axi_response(
        longint'(env.axi.aw_cycle), addr, data.size(), 3'd4, AXI_BURST_INCR, 1'b1
    );
    env.model.axi_open(longint'(env.axi.aw_cycle), longint'(env.axi.b_cycle), env.model.axi_target(
                       addr));
    if (expected == AXI_RESP_OKAY) env.model.axi_store(addr, data);
    return expected;
  endfunction

  // Code, PSLVERR and status of a request against the model
  task check_request(string label, bit [3:0] expected, bit slverr, bit is_commit);
    bit [31:0] status;
    bit [31:0] value;
    env.read_reg(REG_COMMIT_STATUS, status);
    dln_report::check_eq(status, {
                         20'h0, env.model.sync_code, env.model.cancel_code, env.model.commit_code},
                         {label, ": COMMIT_STATUS"});
    dln_report::check_eq(slverr, is_commit ? expected != CODE_OK : expected != CODE_CANCEL_OK, {
                         label, ": PSLVERR"});
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value & 32'h7, env.model.irq_status & 32'h7, {
                         label, ": IRQ_STATUS request bits"});
    env.write_reg(REG_IRQ_STATUS, 32'h7);
    env.model.irq_status &= ~32'h7;
  endtask

  // AXI_ERR set exactly when the burst was refused, then cleared
  task check_axi_err(string label, bit refused);
    bit [31:0] value;
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_AXI_ERR], refused, {label, ": IRQ_STATUS.AXI_ERR"});
    env.write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_AXI_ERR);
  endtask

  // A burst to beam 1 whose write address is taken offset cycles after a COMMIT of beam 1
  // completes
  task commit_meets_burst(int offset, int burst_elem, byte unsigned epoch);
    string label = $sformatf("commit and burst, write address %0d cycles after the commit", offset);
    bit [31:0] word = 32'h2 | (32'(epoch) << EPOCH_LSB);
    bit [127:0] data[$];
    bit [1:0] resp;
    bit [1:0] expected_resp;
    bit [3:0] expected_code;
    bit slverr;
    longint commit_time = env.commit_time(1200);
    longint done_cycle;
    dln_report::note({"ctl_race: ", label});
    table_beats(burst_elem, data);
    env.write_reg(REG_COMMIT_TIME_LO, commit_time[31:0]);
    env.write_reg(REG_COMMIT_TIME_HI, commit_time[63:32]);
    done_cycle = longint'(env.cycle()) + 40;
    fork
      request_at(REG_COMMIT, word, done_cycle, slverr);
      burst_at(BEAM1_ADDR, data, done_cycle + offset, resp);
    join
    dln_report::check_eq(longint'(env.axi.aw_cycle) - longint'(env.apb.done_cycle), offset, {
                         label, ": cycles from the COMMIT completion to the write address"});

    // Judge in cycle order, the commit first when both fall in one cycle
    if (env.axi.aw_cycle < env.apb.done_cycle) begin
      expected_resp = judge_burst(BEAM1_ADDR, data);
      expected_code = env.model.commit(longint'(env.apb.done_cycle), word, commit_time);
    end else begin
      expected_code = env.model.commit(longint'(env.apb.done_cycle), word, commit_time);
      expected_resp = judge_burst(BEAM1_ADDR, data);
    end
    dln_report::note($sformatf(
                     "%s: code %0d and BRESP %0d expected, BRESP %0d seen",
                     label,
                     expected_code,
                     expected_resp,
                     resp
                     ));
    dln_report::check_eq(resp, expected_resp, {label, ": BRESP"});
    check_request(label, expected_code, slverr, 1);
    expect_commit_reg(REG_PENDING, {label, ": PENDING"});
    expect_reg(REG_AXI_OPEN, 0, {label, ": AXI_OPEN after the response"});
    check_axi_err(label, expected_resp != AXI_RESP_OKAY);
    env.wait_time(commit_time + 640);
  endtask

  // A sync pulse offset cycles after a COMMIT of beam 1 completes
  task commit_meets_pulse(int offset, byte unsigned epoch);
    string label = $sformatf("commit and sync pulse, pulse %0d cycles after the commit", offset);
    bit [31:0] word = 32'h2 | (32'(epoch) << EPOCH_LSB);
    bit [3:0] expected_code;
    bit slverr;
    longint commit_time = env.commit_time(2000);
    longint done_cycle;
    longint pulse_cycle;
    dln_report::note({"ctl_race: ", label});
    load_element(1, (5 + epoch) % env.n_elem);
    env.set_sync_time(next_sync);
    next_sync += 64'h0000_0001_0000_0000;
    env.write_reg(REG_COMMIT_TIME_LO, commit_time[31:0]);
    env.write_reg(REG_COMMIT_TIME_HI, commit_time[63:32]);
    done_cycle  = longint'(env.cycle()) + 40;
    pulse_cycle = done_cycle + offset;
    env.lanes.mark_all(int'(env.lanes.link_time) + 40 + offset + 120);
    fork
      begin
        request_at(REG_COMMIT, word, done_cycle, slverr);

        // Judge in cycle order, the pulse first when both fall in one cycle
        if (longint'(env.apb.done_cycle) >= pulse_cycle)
          while (env.model.timelines[$].pulse_cycle == TIME_NONE) @(posedge env.sys.clk);
        expected_code = env.model.commit(longint'(env.apb.done_cycle), word, commit_time);
      end
      begin
        while (longint'(env.cycle()) < pulse_cycle - 2) @(posedge env.sys.clk);
        env.pulse_sync();
      end
    join
    dln_report::check_eq(env.model.timelines[$].pulse_cycle - longint'(env.apb.done_cycle), offset,
                         {label, ": cycles from the COMMIT completion to the pulse"});
    dln_report::note($sformatf("%s: code %0d expected", label, expected_code));
    env.wait_running();
    env.wait_cycles(8);
    check_request(label, expected_code, slverr, 1);
    expect_reg(REG_PENDING, 0, {label, ": PENDING after the release"});
  endtask

  // A burst to beam 1 whose write address is taken offset cycles after a CANCEL of its entry
  // completes
  task cancel_meets_burst(int offset, int burst_elem, byte unsigned epoch);
    string label = $sformatf("cancel and burst, write address %0d cycles after the cancel", offset);
    bit [127:0] data[$];
    bit [1:0] resp;
    bit [1:0] expected_resp;
    bit [3:0] expected_code;
    bit slverr;
    longint done_cycle;
    dln_report::note({"ctl_race: ", label});
    table_beats(burst_elem, data);
    env.commit_ok(32'h2, env.commit_time(3000), epoch);
    done_cycle = longint'(env.cycle()) + 40;
    fork
      request_at(REG_CANCEL, 32'h2, done_cycle, slverr);
      burst_at(BEAM1_ADDR, data, done_cycle + offset, resp);
    join
    dln_report::check_eq(longint'(env.axi.aw_cycle) - longint'(env.apb.done_cycle), offset, {
                         label, ": cycles from the CANCEL completion to the write address"});

    // Judge in cycle order, the burst first when both fall in one cycle
    if (env.axi.aw_cycle <= env.apb.done_cycle) begin
      expected_resp = judge_burst(BEAM1_ADDR, data);
      expected_code = env.model.cancel(longint'(env.apb.done_cycle), 32'h2);
    end else begin
      expected_code = env.model.cancel(longint'(env.apb.done_cycle), 32'h2);
      expected_resp = judge_burst(BEAM1_ADDR, data);
    end
    dln_report::note($sformatf(
                     "%s: code %0d and BRESP %0d expected, BRESP %0d seen",
                     label,
                     expected_code,
                     expected_resp,
                     resp
                     ));
    dln_report::check_eq(resp, expected_resp, {label, ": BRESP"});
    check_request(label, expected_code, slverr, 0);
    expect_commit_reg(REG_PENDING, {label, ": PENDING"});
    check_axi_err(label, expected_resp != AXI_RESP_OKAY);
  endtask

  // CANCEL completes offset samples from T of an entry. At T the entry stays, because T is
  // reached, and it is still pending, because frame T has not reached the beamformer yet.
  task cancel_at(bit [31:0] targets, bit [31:0] named, int offset, byte unsigned epoch);
    string label = $sformatf(
        "cancel at T %s %0d", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset
    );
    bit [3:0] expected_code;
    bit slverr;
    longint commit_time = env.commit_time(600);
    longint done_cycle;
    longint done_time;
    dln_report::note({"ctl_race: ", label});
    env.commit_ok(targets, commit_time, epoch);
    request_at(REG_CANCEL, named, env.model.cycle_of(commit_time + offset), slverr);
    done_cycle = longint'(env.apb.done_cycle);
    done_time = env.model.time_at(done_cycle);
    dln_report::check_eq(done_time - commit_time, offset, {label, ": TIME - T at the completion"});
    expected_code = env.model.cancel(done_cycle, named);
    expect_commit_reg(REG_PENDING, {label, ": PENDING right after the cancel"});
    check_request(label, expected_code, slverr, 0);
    if (env.model.pending_targets() != 0) begin
      wait_settled(targets);
      expect_commit_regs({label, ": once the entry has retired"});
    end
  endtask

  // Entries of beam 1 and of the auxiliary set that switch on one frame, in either order
  task same_frame_pair(bit beam_first, byte unsigned beam_epoch, byte unsigned aux_epoch,
                       output longint commit_time);
    string label = "beam 1 and auxiliary entries on one frame, auxiliary committed first";
    bit [31:0] aux_target = 32'd1 << TGT_AUX;
    if (beam_first) label = "beam 1 and auxiliary entries on one frame, beam committed first";
    dln_report::note({"ctl_race: ", label});
    load_element(1, (beam_epoch + 3) % env.n_elem);
    commit_time = env.commit_time(600);
    if (beam_first) begin
      env.commit_ok(32'h2, commit_time, beam_epoch);
      env.commit_ok(aux_target, commit_time, aux_epoch);
    end else begin
      env.commit_ok(aux_target, commit_time, aux_epoch);
      env.commit_ok(32'h2, commit_time, beam_epoch);
    end
    expect_reg(REG_PENDING, 32'h2 | aux_target, {label, ": PENDING"});
    check_switch(32'h2 | aux_target, label);
  endtask

  // Blocks from T on carry the beam's own epoch on beam 1 and the auxiliary epoch on beam 0
  function void check_pair_epochs(longint commit_time, byte unsigned beam_epoch,
                                  byte unsigned aux_epoch);
    int seen[2] = '{0, 0};
    for (int b = 0; b < 2; b++) begin
      byte unsigned expected = (b == 1) ? beam_epoch : aux_epoch;
      foreach (env.beams.blocks[b][i]) begin
        dln_block_t block = env.beams.blocks[b][i];
        if (block.tag < commit_time || block.tag >= commit_time + 16 * 20) continue;
        seen[b]++;
        if (block.epoch != expected || block.trans)
          dln_report::error($sformatf(
                            "beam %0d block %0d has EPOCH %0d TRANS %0b, expected %0d 0",
                            b,
                            block.tag,
                            block.epoch,
                            block.trans,
                            expected
                            ));
      end
      dln_report::check_eq(seen[b], 20, $sformatf(
                           "blocks of beam %0d checked after the pair at %0d", b, commit_time));
    end
  endfunction

  virtual task run();
    bit [31:0] mask_pair = 32'h1 | (32'd1 << TGT_MASK);
    int mask_elem = env.n_elem - 2;
    longint pair_time[2];
    real worst_db;

    dln_report::note("ctl_race: bring-up");
    run_pass_through(40000);
    measure_requests();

    // A write address in the cycle before, of and after a COMMIT completion
    load_element(1, 3);
    commit_meets_burst(-1, 4, 8'd2);
    load_element(1, 5 % env.n_elem);
    commit_meets_burst(0, 6 % env.n_elem, 8'd3);
    commit_meets_burst(1, 7 % env.n_elem, 8'd4);

    // A write address in the cycle before, of and after a CANCEL completion
    cancel_meets_burst(-1, 2, 8'd5);
    cancel_meets_burst(0, 4, 8'd6);
    cancel_meets_burst(1, 6 % env.n_elem, 8'd7);
    commit_settled(32'h2, 8'd8);

    // A sync pulse in the cycle before, of and after a COMMIT completion
    commit_meets_pulse(-1, 8'd9);
    commit_meets_pulse(0, 8'd10);
    commit_meets_pulse(1, 8'd11);

    // Cancels that complete one sample before T and at T
    load_element(1, 1);
    cancel_at(32'h2, 32'h2, -1, 8'd12);
    load_combination(0);
    env.write_reg(REG_MASK_SHADOW, 32'd1 << mask_elem);
    cancel_at(mask_pair, 32'd1 << TGT_MASK, 0, 8'd13);

    // A beam commit and an auxiliary commit that switch on one frame
    same_frame_pair(1, 8'd20, 8'd21, pair_time[0]);
    same_frame_pair(0, 8'd22, 8'd23, pair_time[1]);

    // Every block against the model, and the epochs
    env.wait_cycles(1500);
    check_pair_epochs(pair_time[0], 8'd20, 8'd21);
    check_pair_epochs(pair_time[1], 8'd22, 8'd23);
    check_outputs("race_error_db", worst_db);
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
    expect_commit_regs("after the races");
  endtask
endclass

`DLN_TEST(ctl_race)
