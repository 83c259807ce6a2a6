// Commits at the minimum lead and one sample inside it

class ctl_commit_lead extends ctl_base;
  // Place a COMMIT write so that T - TIME equals lead; retry when the write lands elsewhere
  task commit_at_lead(bit [31:0] targets, int lead, byte unsigned epoch, output bit hit);
    bit [3:0] code;
    longint done_time;
    longint commit_time;
    hit = 0;
    for (int attempt = 0; attempt < 8 && !hit; attempt++) begin
      commit_time = env.commit_time(400);
      timed_commit(targets, commit_time, epoch, env.model.cycle_of(commit_time - lead), code,
                   done_time);
      if (commit_time - done_time == lead) begin
        hit = 1;
      end else if (code == CODE_OK) begin
        dln_report::note(
            "ctl_commit_lead: write missed the lead and was accepted, waiting for it to apply");
        env.wait_time(commit_time + 400);
      end
    end
  endtask

  virtual task run();
    int refused_beam = (env.n_user > 2) ? 2 : 0;
    bit [31:0] probe = 32'd1 << (env.n_user - 1);
    bit [3:0] code;
    bit hit;
    bit [31:0] value;
    longint done_time;
    real worst_db;

    dln_report::note("ctl_commit_lead: bring-up");
    run_pass_through(20000);
    load_element(1, env.n_elem / 4 + 1);
    load_element(refused_beam, env.n_elem / 4 + 2);

    // Measure the COMMIT write with a refused request
    timed_commit(probe, env.time_now() & ~64'hF, 8'd9, longint'(env.cycle()) + 8, code, done_time);
    dln_report::check_eq(code, CODE_LATE, "code of the probe commit");
    expect_irq(32'(1) << IRQ_COMMIT_ERR, "probe commit");
    dln_report::measure("commit_write_cycles", real'(commit_latency));

    // Commit with T = TIME + 64, accepted and applied at T
    dln_report::note("ctl_commit_lead: T = TIME + 64");
    commit_at_lead(32'h2, COMMIT_MIN_LEAD, 8'd2, hit);
    void'(dln_report::check(hit, "no COMMIT write completed with T = TIME + 64"));
    if (hit) check_switch(32'h2, "commit at T = TIME + 64");

    // Commit with T = TIME + 63, refused
    dln_report::note("ctl_commit_lead: T = TIME + 63");
    commit_at_lead(32'd1 << refused_beam, COMMIT_MIN_LEAD - 1, 8'd3, hit);
    void'(dln_report::check(hit, "no COMMIT write completed with T = TIME + 63"));

    // Check that beam 1 switched at its T and the refused beam never did
    env.wait_time(env.time_now() + 16 * 80);
    env.wait_cycles(800);
    check_outputs("commit_lead_error_db", worst_db);
    check_epoch_regs("after the lead commits");
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_commit_lead)
