// Loader refusals leave the shadow tables untouched

class ctl_axi_refuse extends ctl_base;
  // Every word unity, so that any stray write changes the beam output
  function void bad_beats(int count, output bit [127:0] data[$], output bit [15:0] strb[$]);
    data.delete();
    strb.delete();
    for (int i = 0; i < count; i++) begin
      data.push_back({4{UNITY_Q14}});
      strb.push_back(16'hFFFF);
    end
  endfunction

  // A burst the loader must refuse, sent with its own burst type and size
  task refused_raw(string what, bit [16:0] addr, int beats, bit [2:0] size, bit [1:0] burst,
                   bit [1:0] expected);
    bit [127:0] data [$];
    bit [ 15:0] strb [$];
    bit [  1:0] resp;
    bad_beats(beats, data, strb);
    env.axi.write_burst(addr, data, strb, resp, 4'h5, burst, size);
    env.model.axi_open(env.axi.aw_cycle, env.axi.b_cycle, env.model.axi_target(addr));
    dln_report::check_eq(resp, expected, {"BRESP of the ", what, " burst"});
    dln_report::note($sformatf("%s burst to 0x%05h: BRESP %0d", what, addr, resp));
  endtask

  // An INCR burst of 16-byte beats, the model gives the response
  task refused_incr(string what, bit [16:0] addr, int beats, int bad_strobe_beat);
    bit [127:0] data [$];
    bit [ 15:0] strb [$];
    bit [  1:0] resp;
    bad_beats(beats, data, strb);
    if (bad_strobe_beat >= 0) strb[bad_strobe_beat] = 16'hFFF0;
    env.load_burst(addr, data, resp, strb);
    void'(dln_report::check(resp != AXI_RESP_OKAY, {"the ", what, " burst was accepted"}));
    dln_report::note($sformatf("%s burst to 0x%05h: BRESP %0d", what, addr, resp));
  endtask

  virtual task run();
    bit [16:0] beam0 = AXI_USER_BASE;
    bit [16:0] beam1 = AXI_USER_BASE + 17'(AXI_REGION_BYTES);
    longint first_time;
    longint pending_time;
    longint last_time;
    bit [31:0] value;
    real worst_db;

    dln_report::note("ctl_axi_refuse: bring-up with pass-through beams");
    run_pass_through(26000);

    // Load good shadow tables for beams 0 and 1
    load_element(0, 7);
    load_element(1, 11 % env.n_elem);

    // Send a burst to beam 1 while its commit is pending
    dln_report::note("ctl_axi_refuse: burst to a target with a pending commit");
    pending_time = env.commit_time(1600);
    env.commit_ok(32'h2, pending_time, 8'd2);
    refused_incr("pending-target", beam1, 256, -1);

    // Send bursts of the wrong type, size and alignment
    dln_report::note("ctl_axi_refuse: burst type, size and alignment");
    refused_raw("FIXED", beam0, 16, 3'd4, AXI_BURST_FIXED, AXI_RESP_SLVERR);
    refused_raw("WRAP", beam0, 16, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    refused_raw("4-byte", beam0, 64, 3'd2, AXI_BURST_INCR, AXI_RESP_SLVERR);
    refused_incr("misaligned", beam0 + 17'd4, 255, -1);

    // Clear strobes on beat 200 of a full-table burst
    dln_report::note("ctl_axi_refuse: 256-beat burst with a partial strobe on beat 200");
    refused_incr("partial-strobe", beam0, 256, 200);

    // Send bursts outside the present regions, at addresses that alias beam 0 or the calibration bank
    dln_report::note("ctl_axi_refuse: out-of-map bursts");
    if (env.n_user < 8)
      refused_incr("absent-beam", AXI_USER_BASE + 17'(AXI_REGION_BYTES * env.n_user), 256, -1);
    if (env.n_aux < 8)
      refused_incr("absent-aux", AXI_AUX_BASE + 17'(AXI_REGION_BYTES * env.n_aux), 16, -1);
    refused_incr("no-region", AXI_CAL_BASE + 17'(AXI_REGION_BYTES), 16, -1);
    refused_incr("top", 17'h1C000, 16, -1);
    refused_raw("no-region FIXED", 17'h14000, 4, 3'd4, AXI_BURST_FIXED, AXI_RESP_DECERR);

    // Check that no burst is open and that AXI_ERR is set
    expect_reg(REG_AXI_OPEN, 0, "AXI_OPEN after the refused bursts");
    expect_irq(32'(1) << IRQ_AXI_ERR, "refused bursts");

    // Commit beam 0, which must carry element 7 as loaded before the refusals
    dln_report::note("ctl_axi_refuse: commit beam 0 and check both tables by their outputs");
    first_time = env.commit_time(128);
    env.commit_ok(32'h1, first_time, 8'd3);
    last_time = (first_time > pending_time) ? first_time : pending_time;
    env.wait_time(last_time + 16 * 80);
    env.wait_cycles(800);
    check_outputs("axi_refuse_error_db", worst_db);
    check_epoch_regs("after the commits");
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_axi_refuse)
