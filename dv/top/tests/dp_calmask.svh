// Calibration and mask commits on the element samples

class dp_calmask extends dp_base;
  virtual task run();
    bit [31:0] cal[MAX_ELEM];
    bit [31:0] value;
    longint cal_time;
    longint mask_time;
    real worst_db;
    int masked_elem = 5;
    int span = 1500;

    dln_report::note("dp_calmask: bring-up");
    bring_up(mark_at + 3 * span + 2500);

    // Random gain and phase per element, one large enough to clip the peaks
    foreach (cal[e]) begin
      real gain = 0.5 + env.rng.uniform();
      real phase = 2.0 * 3.141592653589793 * env.rng.uniform();
      if (e == 1) gain = 1.99;
      cal[e] = weight_q14(gain * $cos(phase), gain * $sin(phase));
    end
    env.load_cal(cal);

    // Beams: element 1, a mix, the element that will be masked, another mix
    selected[0] = 1;
    selected[1] = 0;
    if (env.n_user > 2) selected[2] = masked_elem;
    load_pass_through();
    load_combination(1);
    if (env.n_user > 3) load_combination(3);
    align();
    env.commit_ok(env.all_user_targets(), env.commit_time(128), 8'd1);

    // Switch the calibration bank in the middle of a frame's worth of traffic
    env.wait_cycles(span);
    cal_time = env.commit_time(128);
    env.commit_ok(32'd1 << TGT_CAL, cal_time, 8'd3);
    check_switch(32'd1 << TGT_CAL, "calibration commit");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[15:8], 3, "EPOCH_OTHER calibration epoch");

    // Mask one element through the shadow register
    env.wait_cycles(span);
    env.write_reg(REG_MASK_SHADOW, 32'd1 << masked_elem);
    mask_time = env.commit_time(128);
    env.commit_ok(32'd1 << TGT_MASK, mask_time, 8'd4);
    env.write_reg(REG_MASK_SHADOW, 32'h0);
    check_switch(32'd1 << TGT_MASK, "mask commit");
    env.read_reg(REG_MASK_ACTIVE, value);
    dln_report::check_eq(value, 32'd1 << masked_elem, "MASK_ACTIVE");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:16], 4, "EPOCH_OTHER mask epoch");
    env.read_reg(REG_EPOCH_USER, value);
    dln_report::check_eq(value[7:0], 1, "EPOCH_USER unchanged by calibration and mask");

    env.wait_cycles(span);
    env.wait_cycles(800);
    check_outputs("calmask_error_db", worst_db);
  endtask
endclass

`DLN_TEST(dp_calmask)
