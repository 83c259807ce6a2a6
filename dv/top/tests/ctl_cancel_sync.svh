// Cancels in the cycle of a sync pulse

class ctl_cancel_sync extends ctl_base;
  typedef struct {
    bit [31:0] targets;
    longint offset;
    byte unsigned epoch;
  } entry_t;

  longint cancel_cycles = -1;
  bit [31:0] epoch_user_kept;
  bit [31:0] epoch_other_kept;
  int round_count = 0;

  // Load the shadow of every target that the round's entries name
  task load_shadows(entry_t entries[$]);
    foreach (entries[i]) begin
      int elem = (3 * round_count + 2 * i + 1) % env.n_elem;
      for (int b = 0; b < env.n_user; b++) if (entries[i].targets[b]) load_element(b, elem);
      if (entries[i].targets[TGT_AUX]) load_aux_set(round_count + 1);
      if (entries[i].targets[TGT_CAL]) load_cal_one(elem, 32'h0000_2000 + 32'(round_count));
      if (entries[i].targets[TGT_MASK])
        env.write_reg(REG_MASK_SHADOW, 32'd1 << ((env.n_elem - 1 - round_count) % env.n_elem));
    end
  endtask

  // Start a CANCEL write so that it completes in a given cycle; returns the completion cycle
  task cancel_at(bit [31:0] named, longint done_cycle, output bit slverr, output longint done);
    longint call_cycle;
    if (cancel_cycles < 0) begin
      @(posedge env.sys.clk);
      call_cycle = longint'(env.cycle());
      env.apb.write(REG_CANCEL, named, slverr);
      cancel_cycles = longint'(env.apb.done_cycle) - call_cycle;
      done = longint'(env.apb.done_cycle);
      return;
    end
    void'(dln_report::check(longint'(env.cycle()) < done_cycle - cancel_cycles, $sformatf(
                            "CANCEL to complete in cycle %0d set up too late", done_cycle)));
    while (longint'(env.cycle()) < done_cycle - cancel_cycles) @(posedge env.sys.clk);
    env.apb.write(REG_CANCEL, named, slverr);
    done = longint'(env.apb.done_cycle);
  endtask

  function entry_t entry(bit [31:0] targets, longint offset, byte unsigned epoch);
    entry_t value;
    value.targets = targets;
    value.offset = offset;
    value.epoch = epoch;
    return value;
  endfunction

  // Epochs that the kept entries must leave in EPOCH_USER and EPOCH_OTHER
  function void keep_epochs(entry_t entry);
    for (int b = 0; b < env.n_user; b++) if (entry.targets[b]) epoch_user_kept[8*b+:8] = entry.epoch;
    if (entry.targets[TGT_AUX]) epoch_other_kept[7:0] = entry.epoch;
    if (entry.targets[TGT_CAL]) epoch_other_kept[15:8] = entry.epoch;
    if (entry.targets[TGT_MASK]) epoch_other_kept[23:16] = entry.epoch;
  endfunction

  // Commit the entries around a pulse on frame boundary t_P, then pulse with a CANCEL of the
  // named targets that completes in the pulse cycle. The lanes release mark_delay cycles after
  // the pulse on a timeline that starts at sync_offset from t_P.
  task cancel_on_pulse(string label, entry_t entries[$], bit [31:0] named, longint sync_offset,
                       int mark_delay, bit [3:0] code_expected);
    bit [31:0] kept = 0;
    bit [31:0] value;
    bit [3:0] expected;
    bit slverr;
    longint pulse_time;
    longint pulse_cycle;
    longint done_cycle;
    longint first_show;
    longint settled;
    longint horizon;

    dln_report::note({"ctl_cancel_sync: ", label});
    load_shadows(entries);
    round_count++;

    // Commit the entries, the kept ones at or before t_P
    pulse_time  = env.commit_time(1500);
    pulse_cycle = env.model.cycle_of(pulse_time);
    horizon = pulse_time + sync_offset;
    foreach (entries[i]) begin
      env.commit_ok(entries[i].targets, pulse_time + entries[i].offset, entries[i].epoch);
      if (entries[i].offset <= 0) begin
        kept |= entries[i].targets;
        keep_epochs(entries[i]);
      end else if (pulse_time + entries[i].offset > horizon) begin
        horizon = pulse_time + entries[i].offset;
      end
    end
    expect_commit_reg(REG_PENDING, {label, ": PENDING before the pulse"});

    // Arm the new timeline and the interrupt
    env.set_sync_time(pulse_time + sync_offset);
    env.lanes.mark_all(int'(env.lanes.index_at(0, pulse_cycle + mark_delay)));
    env.write_reg(REG_IRQ_STATUS, 32'h7FF);
    env.model.irq_status = 0;
    env.write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_CANCEL_ERR);
    env.wait_cycles(4);
    dln_report::check_eq(env.sys.irq === 1'b1, 0, {label, ": irq_o before the pulse"});

    // Cancel and pulse in one cycle, the pulse judged first
    fork
      cancel_at(named, pulse_cycle, slverr, done_cycle);
      env.pulse_sync_at(pulse_cycle);
    join
    dln_report::check_eq(done_cycle, pulse_cycle, {label, ": CANCEL completion cycle"});
    dln_report::check_eq(env.model.timelines[$].end_time, pulse_time, {label, ": TIME of the pulse"});
    expected = env.model.cancel(done_cycle, named);
    dln_report::note($sformatf("%s: CANCEL of 0x%03h in pulse cycle %0d, model code %0d", label,
                               named, pulse_cycle, expected));
    dln_report::check_eq(env.model.pending_targets(), kept, {label, ": model PENDING"});

    // Kept entries switch on their old frames, whenever the release comes
    env.model.switch_window(kept, first_show, settled);
    check_switch(kept, {label, ", kept entries"});

    // Codes, PSLVERR and interrupts against the model, and the model against the rule
    dln_report::check_eq(expected, code_expected, {label, ": model CANCEL_CODE"});
    dln_report::check_eq(env.model.sync_code, CODE_SYNC_CANCEL, {label, ": model SYNC_CODE"});
    dln_report::check_eq(slverr, expected != CODE_CANCEL_OK, {label, ": PSLVERR of the CANCEL"});
    expect_reg(REG_COMMIT_STATUS, {
               20'h0, env.model.sync_code, env.model.cancel_code, env.model.commit_code}, {
               label, ": COMMIT_STATUS"});
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value & 32'h7, env.model.irq_status & 32'h7, {label, ": IRQ_STATUS"});
    env.wait_cycles(4);
    dln_report::check_eq(env.sys.irq === 1'b1, env.model.irq_status[IRQ_CANCEL_ERR], {
                         label, ": irq_o with CANCEL_ERR enabled"});
    env.write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_SYNC_CANCEL);
    env.wait_cycles(4);
    dln_report::check_eq(env.sys.irq === 1'b1, env.model.irq_status[IRQ_SYNC_CANCEL], {
                         label, ": irq_o with SYNC_CANCEL enabled"});
    env.write_reg(REG_IRQ_STATUS, 32'h7);
    env.model.irq_status &= ~32'h7;
    env.wait_cycles(4);
    dln_report::check_eq(env.sys.irq === 1'b1, 0, {label, ": irq_o after the clear"});
    env.write_reg(REG_IRQ_ENABLE, 0);

    // Release on the new timeline
    env.wait_running();
    dln_report::note($sformatf("%s: release in cycle %0d, kept entries show from %0d to %0d",
                               label, env.model.timelines[$].release_cycle, first_show, settled));
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value, 32'h5 | (32'(4'(env.model.gen)) << 4), {
                         label, ": STATUS after the release"});

    // Cancelled entries never apply, also where the new timeline passes their T
    env.wait_time(horizon + 64);
    env.wait_cycles(WEIGHT_SHOW + 8);
    expect_commit_regs({label, ": after the new timeline passed every T"});
    expect_reg(REG_PENDING, 0, {label, ": PENDING at the end of the round"});
    expect_reg(REG_EPOCH_USER, epoch_user_kept, {label, ": EPOCH_USER of the kept entries"});
    expect_reg(REG_EPOCH_OTHER, epoch_other_kept, {label, ": EPOCH_OTHER of the kept entries"});
  endtask

  virtual task run();
    bit [31:0] aux = 32'd1 << TGT_AUX;
    bit [31:0] cal = 32'd1 << TGT_CAL;
    bit [31:0] mask = 32'd1 << TGT_MASK;
    bit slverr;
    longint done_cycle;
    entry_t entries[$];
    real worst_db;

    dln_report::note("ctl_cancel_sync: bring-up");
    run_pass_through(24000);
    for (int b = 0; b < env.n_user; b++) epoch_user_kept[8*b+:8] = 8'd1;
    epoch_other_kept = 0;

    // Measure the CANCEL write on a target with nothing pending
    cancel_at(32'h1, 0, slverr, done_cycle);
    dln_report::check_eq(slverr, env.model.cancel(done_cycle, 32'h1) != CODE_CANCEL_OK,
                         "PSLVERR of the probe cancel");
    dln_report::measure("cancel_sync_write_cycles", real'(cancel_cycles));

    // Kept entries before and at t_P, one cancelled entry before the new SYNC_TIME and one
    // after it, and a cancel naming a kept target; the release comes between the kept
    // entries' ingress and weight switches
    entries = {entry(32'h1 | mask, -16, 8'd2), entry(cal, 0, 8'd3), entry(aux, 16, 8'd4),
               entry(32'h2, 4096 + 512, 8'd5)};
    cancel_on_pulse("cancel late", entries, 32'h2 | cal, 4096, 24, CODE_CANCEL_LATE);

    // A re-sync to an earlier time, which passes every entry's T again, with the release
    // after every kept switch and a cancel naming only cancelled entries
    entries = {entry(32'h2, -32, 8'd6), entry(aux | mask, 0, 8'd7), entry(cal, 16, 8'd8),
               entry(32'h1, 2048, 8'd9)};
    cancel_on_pulse("cancel ok", entries, 32'h1 | cal, -2048, 400, CODE_CANCEL_OK);

    // A new SYNC_TIME just after t_P and a cancel naming nothing pending
    entries = {entry(32'h1 | aux, 0, 8'd10), entry(32'h2 | cal, 32, 8'd11)};
    cancel_on_pulse("cancel none", entries, mask, 16, 20, CODE_CANCEL_NONE);

    // Commit on the last timeline, then every block against the model
    dln_report::note("ctl_cancel_sync: commit on the last timeline");
    env.commit_ok(32'h2, env.commit_time(256), 8'd12);
    env.wait_cycles(16 * 80 + 1200);
    check_outputs("cancel_sync_error_db", worst_db);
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
    expect_commit_regs("at the end");
  endtask
endclass

`DLN_TEST(ctl_cancel_sync)
