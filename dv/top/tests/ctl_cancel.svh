// Cancels of multi-target commits, before and after T

class ctl_cancel extends ctl_base;
  // Cancel one target of an entry so that the write completes at T + 4, before frame T can
  // have reached the beamformer. T is reached, so the entry must stay and apply whole.
  task late_cancel(bit [31:0] named, bit [31:0] entry, longint commit_time, string what);
    bit [3:0] code;
    bit [3:0] expected;
    bit slverr;
    longint done_time;
    timed_cancel(named, env.model.cycle_of(commit_time + 4), code, slverr, done_time);
    expected = env.model.cancel(longint'(env.apb.done_cycle), named);
    expect_commit_reg(REG_PENDING, {"PENDING right after the cancel of ", what});
    dln_report::note(
        $sformatf(
        "cancel %s completed at TIME %0d, T = %0d: code %0d", what, done_time, commit_time, code));
    void'(dln_report::check(
        done_time >= commit_time && done_time <= commit_time + 8,
        $sformatf(
            "cancel of %s completed at TIME %0d, outside T to T + 8", what, done_time)
    ));
    dln_report::check_eq(code, expected, {"code of the cancel of ", what, " after T"});
    dln_report::check_eq(slverr, expected != CODE_CANCEL_OK, {
                         "PSLVERR of the cancel of ", what, " after T"});
    dln_report::check_eq(expected, CODE_CANCEL_LATE, {"model code of the cancel of ", what});
    expect_irq(32'(1) << IRQ_CANCEL_ERR, {"cancel of ", what, " after T"});
    check_switch(entry, {"entry after the cancel of ", what});
  endtask

  virtual task run();
    bit [3:0] code;
    bit slverr;
    bit [31:0] value;
    bit [31:0] expected;
    int late_beam = env.n_user / 2;
    int mask_elem = (env.n_elem > 25) ? 25 : env.n_elem - 1;
    bit [31:0] multi = 32'h2 | (32'd1 << TGT_AUX);
    bit [31:0] late_pair = 32'h1 | (32'd1 << TGT_CAL);
    bit [31:0] mask_pair = (32'd1 << late_beam) | (32'd1 << TGT_MASK);
    longint multi_time;
    longint late_time;
    longint mask_time;
    longint done_time;
    ctl_state_t earlier;
    real worst_db;

    dln_report::note("ctl_cancel: bring-up");
    run_pass_through(24000);

    // Load shadows that the cancelled entry would have brought live, with the calibration bank
    // standing in for beam 3 in a build without it
    load_element(1, 13 % env.n_elem);
    if (env.n_user > 3) begin
      load_element(3, 15);
      multi |= 32'h8;
    end else begin
      load_cal_one(3, 32'h0000_2000);
      multi |= 32'd1 << TGT_CAL;
    end
    load_aux_set(4);

    // Cancel the auxiliary set out of the three-target entry, which cancels it whole
    dln_report::note($sformatf("ctl_cancel: cancel the auxiliary set out of 0x%03h", multi));
    read_state(earlier);
    multi_time = env.commit_time(1500);
    env.commit_ok(multi, multi_time, 8'd2);
    expect_reg(REG_PENDING, multi, "PENDING after the three-target commit");
    env.cancel(32'd1 << TGT_AUX, code);
    dln_report::check_eq(code, CODE_CANCEL_OK, "code of the partial cancel");
    expect_state(earlier, "after the partial cancel");

    // Cancel with nothing pending
    dln_report::note("ctl_cancel: cancel with nothing pending");
    env.cancel(32'h1, code);
    dln_report::check_eq(code, CODE_CANCEL_NONE, "code of the cancel with nothing pending");
    expect_irq(32'(1) << IRQ_CANCEL_ERR, "cancel with nothing pending");
    env.wait_time(multi_time + 16 * 40);
    expect_state(earlier, "after the cancelled entry's T");

    // Cancel {cal} of a {0, cal} entry after T
    dln_report::note("ctl_cancel: cancel {cal} after T of {0, cal}");
    load_element(0, env.n_elem / 2);
    load_cal_one(1, 32'h0000_2000);
    late_time = env.commit_time(600);
    env.commit_ok(late_pair, late_time, 8'd3);

    // Measure the CANCEL write on a target with nothing pending, then aim at T + 4
    timed_cancel(32'd1 << late_beam, longint'(env.cycle()) + 4, code, slverr, done_time);
    dln_report::check_eq(code, CODE_CANCEL_NONE, "code of the probe cancel");
    late_cancel(32'd1 << TGT_CAL, late_pair, late_time, "{cal} of {0, cal}");

    // Cancel the beam out of a {beam, mask} entry after T
    dln_report::note($sformatf(
                     "ctl_cancel: cancel {%0d} after T of {%0d, mask}", late_beam, late_beam));
    load_element(late_beam, env.n_elem / 2 + 2);
    env.write_reg(REG_MASK_SHADOW, 32'd1 << mask_elem);
    mask_time = env.commit_time(600);
    env.commit_ok(mask_pair, mask_time, 8'd4);
    late_cancel(32'd1 << late_beam, mask_pair, mask_time, "the beam of {beam, mask}");
    dln_report::measure("cancel_write_cycles", real'(cancel_latency));

    // Check that every target of both entries applied
    env.wait_time(mask_time + 16 * 80);
    env.wait_cycles(800);
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:8], 16'h0403,
                         "mask and calibration epochs after the late cancels");
    expected = 0;
    for (int b = 0; b < env.n_user; b++) expected[8*b+:8] = 8'd1;
    expected[7:0] = 8'd3;
    expected[8*late_beam+:8] = 8'd4;
    expect_reg(REG_EPOCH_USER, expected, "user epochs after the late cancels");
    expect_reg(REG_MASK_ACTIVE, 32'd1 << mask_elem, "MASK_ACTIVE after the late cancel");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
    check_outputs("cancel_error_db", worst_db);
    check_epoch_regs("after the cancels");
  endtask
endclass

`DLN_TEST(ctl_cancel)
