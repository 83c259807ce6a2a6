// Loader bursts across region boundaries and short bursts inside table rows

class ctl_axi_cross extends ctl_base;
  // Beats of one word value everywhere
  function void fill_beats(int count, bit [31:0] word, output bit [127:0] data[$]);
    data.delete();
    for (int i = 0; i < count; i++) data.push_back({4{word}});
  endfunction

  // A burst with a known response, which the model must give too
  task crossing_burst(string what, bit [16:0] addr, int beats, bit [31:0] word, bit [1:0] expected);
    bit [127:0] data [$];
    bit [  1:0] resp;
    fill_beats(beats, word, data);
    dln_report::check_eq(env.model.axi_response(
                         longint'(env.cycle()), addr, beats, 3'd4, AXI_BURST_INCR, 1'b1), expected,
                         {"model response of the ", what, " burst"});
    env.load_burst(addr, data, resp);
    dln_report::check_eq(resp, expected, {"BRESP of the ", what, " burst"});
    dln_report::note(
        $sformatf("ctl_axi_cross: %s burst at 0x%05h, %0d beats: BRESP %0d", what, addr, beats, resp
        ));
  endtask

  // A slow burst across a boundary, which holds open only the region it starts in
  task slow_cross(string what, bit [16:0] addr, bit [31:0] open_target, bit [31:0] free_target,
                  bit [1:0] expected, byte unsigned epoch);
    bit [127:0] data [$];
    bit [ 15:0] strb [$];
    bit [  1:0] resp;
    fill_beats(256, UNITY_Q14, data);
    foreach (data[i]) strb.push_back(16'hFFFF);
    env.axi.w_idle_percent = 85;
    fork
      env.axi.write_burst(addr, data, strb, resp, 4'h9);
      begin
        bit [3:0] code;
        wait_aw_accepted(env.axi.aw_cycle);
        env.model.axi_open(env.axi.aw_cycle, TIME_NONE, open_target);
        env.wait_cycles(16);
        expect_reg(REG_AXI_OPEN, open_target, {"AXI_OPEN during the ", what, " burst"});
        if (open_target != 0) begin
          env.commit(open_target, env.commit_time(512), epoch, code);
          dln_report::check_eq(code, CODE_AXI_OPEN, {
                               "commit of the start target of the ", what, " burst"});
        end
        env.commit_ok(free_target, env.commit_time(256), epoch);
      end
    join
    env.axi.w_idle_percent = 0;
    env.model.axi_open_until[$] = longint'(env.axi.b_cycle);
    dln_report::check_eq(resp, expected, {"BRESP of the slow ", what, " burst"});
    expect_reg(REG_AXI_OPEN, 0, {"AXI_OPEN after the slow ", what, " burst"});
  endtask

  // One beat per subband into a row, elements first to first + 3 of a beam's shadow
  task row_beats(int beam, int first, bit [31:0] words[4]);
    bit [127:0] data [$];
    bit [  1:0] resp;
    for (int k = 0; k < N_SUB; k++) begin
      bit [16:0] addr = AXI_USER_BASE + 17'(AXI_REGION_BYTES * beam) + 17'(4 * (32 * k + first));
      data.delete();
      data.push_back({words[3], words[2], words[1], words[0]});
      env.load_burst(addr, data, resp);
    end
  endtask

  virtual task run();
    int last_user = env.n_user - 1;
    bit [16:0] aux_last = AXI_AUX_BASE + 17'(AXI_REGION_BYTES * (env.n_aux - 1));
    bit [1:0] aux_end = (env.n_aux == 8) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    bit [31:0] words[4];
    bit [31:0] cal[MAX_ELEM];
    bit [31:0] value;
    real worst_db;

    dln_report::note("ctl_axi_cross: bring-up");
    run_pass_through(30000);

    // Shadows of beams 0 and 1, and a calibration bank that differs from unity
    load_element(0, 1);
    load_element(1, 2);
    foreach (cal[e]) cal[e] = weight_q14(0.75, (e % 2 == 1) ? 0.25 : -0.25);
    env.load_cal(cal);

    // Bursts that cross a 4 KiB boundary: SLVERR between present regions, DECERR otherwise
    dln_report::note("ctl_axi_cross: bursts across region boundaries");
    crossing_burst("beam 0 into beam 1", AXI_USER_BASE + 17'h10, 256, UNITY_Q14, AXI_RESP_SLVERR);
    crossing_burst("beam 0, last 16 bytes into beam 1", AXI_USER_BASE + 17'hFF0, 2, UNITY_Q14,
                   AXI_RESP_SLVERR);
    crossing_burst("last beam into the gap",
                   AXI_USER_BASE + 17'(AXI_REGION_BYTES * last_user) + 17'h10, 256, UNITY_Q14,
                   AXI_RESP_DECERR);
    crossing_burst("gap into auxiliary beam 0", AXI_AUX_BASE - 17'h100, 32, UNITY_Q14,
                   AXI_RESP_DECERR);
    crossing_burst("last auxiliary beam onwards", aux_last + 17'h10, 256, UNITY_Q14, aux_end);
    crossing_burst("calibration into the gap", AXI_CAL_BASE + 17'h10, 256, 32'h0000_2000,
                   AXI_RESP_DECERR);
    expect_irq(32'(1) << IRQ_AXI_ERR, "bursts across region boundaries");

    // A slow crossing burst holds only the region it starts in
    dln_report::note("ctl_axi_cross: slow bursts across boundaries");
    slow_cross("beam 0 into beam 1", AXI_USER_BASE + 17'h800, 32'h1, 32'h2, AXI_RESP_SLVERR, 8'd2);
    slow_cross("gap into auxiliary beam 0", AXI_AUX_BASE - 17'h800, 32'h0, 32'd1 << TGT_AUX,
               AXI_RESP_DECERR, 8'd3);
    expect_irq(32'(1) << IRQ_AXI_ERR, "slow bursts across boundaries");

    // Single beats inside every row of beam 0, and past the last element of the small build
    dln_report::note("ctl_axi_cross: single beats inside table rows");
    words = '{32'h0, 32'h0000_2000, 32'h0, 32'h0};
    row_beats(0, 4, words);
    words = '{32'h0000_1000, 32'hF000_0000, 32'h0000_1000, 32'h1000_0000};
    row_beats(0, 8, words);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_AXI_ERR], 0, "AXI_ERR after the single beats");

    // Bring beam 0 and the calibration bank live to show that the refused bursts wrote nothing
    env.wait_time(env.time_now() + 800);
    commit_settled(32'h1 | (32'd1 << TGT_CAL), 8'd4);
    env.wait_cycles(1500);
    check_outputs("axi_cross_error_db", worst_db);
    check_epoch_regs("after the crossing bursts");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_axi_cross)
