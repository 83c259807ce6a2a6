// Re-sync whose release overtakes a commit already at T

class ctl_resync_fast extends ctl_base;
  virtual task run();
    bit [31:0] value;
    longint reached_time;
    longint cancelled_time;
    longint pulse_time;
    longint new_time;
    longint first_show;
    longint settled;
    longint next_sync = 64'h0000_0005_0000_0000;
    real worst_db;

    dln_report::note("ctl_resync_fast: bring-up");
    run_pass_through(30000);
    load_element(0, env.n_elem / 2);
    load_element(1, env.n_elem / 2 + 1);

    // Commit {0, mask of element 3}, reached at the pulse, and {1}, cancelled by it
    env.write_reg(REG_MASK_SHADOW, 32'h8);
    reached_time = env.commit_time(400);
    env.commit_ok(32'h1 | (32'd1 << TGT_MASK), reached_time, 8'd2);
    cancelled_time = reached_time + 2048;
    env.commit_ok(32'h2, cancelled_time, 8'd3);

    // Set the next SYNC_TIME and mark beats just after the pulse frame, so the release comes
    // before frame T of the old timeline reaches the beamformer
    env.set_sync_time(next_sync);
    env.lanes.mark_all(int'(env.lanes.link_time + (reached_time - env.time_now()) + 20));

    // Pulse in the cycle of sample T of the first entry, which keeps the entry
    dln_report::note("ctl_resync_fast: sync pulse on the first entry's T");
    env.wait_time(reached_time - 8);
    env.pulse_sync(0);
    expect_commit_reg(REG_PENDING, "PENDING right after the pulse, the reached entry kept");
    pulse_time = env.model.timelines[$].end_time;
    dln_report::check_eq(pulse_time, reached_time, "TIME of the pulse cycle");
    expect_reg(REG_COMMIT_STATUS, {
               20'h0, 4'(CODE_SYNC_CANCEL), env.model.cancel_code, env.model.commit_code},
               "COMMIT_STATUS after the pulse");
    expect_irq(32'(1) << IRQ_SYNC_CANCEL, "sync pulse");

    // The release comes before frame T of the old timeline enters the beamformer, and the entry
    // still applies whole
    env.model.switch_window(32'h1, first_show, settled);
    env.wait_running();
    dln_report::note($sformatf(
                     "ctl_resync_fast: release in cycle %0d, entry's switch window %0d to %0d",
                     env.model.timelines[$].release_cycle,
                     first_show,
                     settled
                     ));
    void'(dln_report::check(
        env.model.timelines[$].release_cycle < settled - WEIGHT_SHOW + BEAMFORMER_START,
        "the release came after frame T had entered the beamformer"
    ));
    wait_settled(32'h1 | (32'd1 << TGT_MASK));
    expect_commit_regs("after the release, once the reached entry has retired");
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value[7:4], 4'(env.model.gen), "STATUS.GEN after the second release");
    dln_report::check_eq(value[STATUS_RUNNING], 1, "STATUS.RUNNING after the second release");
    env.read_reg(REG_EPOCH_USER, value);
    dln_report::check_eq(value[15:0], 16'h0102, "EPOCH_USER of beams 0 and 1 after the re-sync");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:16], 2, "mask epoch after the re-sync");
    expect_reg(REG_MASK_ACTIVE, 32'h8, "MASK_ACTIVE after the re-sync");

    // Commit on the new timeline
    dln_report::note("ctl_resync_fast: commit on the new timeline");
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

`DLN_TEST(ctl_resync_fast)
