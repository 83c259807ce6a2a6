// Commits and frames across a re-sync

class ctl_resync extends ctl_base;
  virtual task run();
    bit [3:0] code;
    bit [31:0] value;
    longint reached_time;
    longint cancelled_time;
    longint pulse_time;
    longint new_time;
    longint next_sync = 64'h0000_0005_0000_0000;
    real worst_db;

    dln_report::note("ctl_resync: bring-up");
    run_pass_through(30000);
    load_element(0, env.n_elem / 2);
    load_element(1, env.n_elem / 2 + 1);

    // Commit {0, mask of element 3}, reached at the pulse, and {1}, cancelled by it
    env.write_reg(REG_MASK_SHADOW, 32'h8);
    reached_time = env.commit_time(400);
    env.commit_ok(32'h1 | (32'd1 << TGT_MASK), reached_time, 8'd2);
    cancelled_time = reached_time + 2048;
    env.commit_ok(32'h2, cancelled_time, 8'd3);

    // Set the next SYNC_TIME and mark beats well after the pulse
    env.set_sync_time(next_sync);
    env.lanes.mark_all(int'(env.lanes.link_time + (reached_time - env.time_now()) + 400));

    // Pulse a few samples after T of the first entry
    dln_report::note("ctl_resync: sync pulse just after the first entry's T");
    env.wait_time(reached_time + 2);
    env.pulse_sync();
    expect_commit_reg(REG_PENDING, "PENDING right after the pulse, the reached entry kept");
    pulse_time = env.model.timelines[$].end_time;
    void'(dln_report::check(
        pulse_time >= reached_time && pulse_time <= reached_time + 15,
        $sformatf(
            "pulse at TIME %0d, not within T = %0d to T + 15", pulse_time, reached_time)
    ));
    expect_reg(REG_COMMIT_STATUS, {
               20'h0, 4'(CODE_SYNC_CANCEL), env.model.cancel_code, env.model.commit_code},
               "COMMIT_STATUS after the pulse");
    expect_irq(32'(1) << IRQ_SYNC_CANCEL, "sync pulse");

    // Commit during realignment
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value[STATUS_ALIGNING], 1, "STATUS.ALIGNING after the pulse");
    dln_report::check_eq(value[STATUS_RUNNING], 0, "STATUS.RUNNING after the pulse");
    env.commit(32'h2, next_sync + 1024, 8'd9, code);
    dln_report::check_eq(code, CODE_NO_TIME, "commit during realignment");
    env.read_reg(REG_COMMIT_STATUS, value);
    dln_report::check_eq(value[11:8], 0, "SYNC_CODE after the next commit request");
    expect_irq(32'(1) << IRQ_COMMIT_ERR, "commit during realignment");

    // Check that the reached entry applied whole on the old frames
    wait_settled(32'h1 | (32'd1 << TGT_MASK));
    expect_commit_regs("during realignment, once the reached entry has retired");
    void'(dln_report::check(!env.model.running, "the lanes released before the entry retired"));
    env.wait_running();
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value[7:4], 4'(env.model.gen), "STATUS.GEN after the second release");
    dln_report::check_eq(value[STATUS_RUNNING], 1, "STATUS.RUNNING after the second release");
    env.read_reg(REG_EPOCH_USER, value);
    dln_report::check_eq(value[15:0], 16'h0102, "EPOCH_USER of beams 0 and 1 after the re-sync");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:16], 2, "mask epoch after the re-sync");
    expect_reg(REG_MASK_ACTIVE, 32'h8, "MASK_ACTIVE after the re-sync");

    // Commit on the new timeline
    dln_report::note("ctl_resync: commit on the new timeline");
    new_time = env.commit_time(256);
    env.commit_ok(32'h2, new_time, 8'd4);
    env.wait_time(new_time + 16 * 80);
    env.wait_cycles(800);

    // Check the blocks of both timelines
    check_outputs("resync_error_db", worst_db);
    check_epoch_regs("after the re-sync");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_resync)
