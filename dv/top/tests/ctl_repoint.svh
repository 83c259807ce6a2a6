// Re-point beam 2 and the auxiliary set while beams 0, 1 and 3 run

class ctl_repoint extends ctl_base;
  virtual task run();
    bit [31:0] value;
    bit [31:0] adapt;
    bit found;
    longint seen_time;
    longint switch_time;
    int trans_blocks = 0;
    int new_blocks = 0;
    real worst_db;

    if (env.n_user < 4) begin
      dln_report::error("ctl_repoint needs four user beams (large build)");
      return;
    end

    // Pass elements 0 to 3, auxiliary beam a passes element a + 8
    dln_report::note("ctl_repoint: bring-up");
    bring_up(24000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    load_aux_set(8);
    align();
    env.commit_ok(env.all_user_targets() | (32'd1 << TGT_AUX), env.commit_time(128), 8'd1);
    env.wait_cycles(1200);

    // Load beam 2 and the auxiliary set
    dln_report::note("ctl_repoint: load beam 2 and the auxiliary set");
    load_element(2, 20);
    load_aux_set(16);

    // Commit {2, aux} at T with epoch 7
    switch_time = env.commit_time(512);
    env.commit_ok(32'h4 | (32'd1 << TGT_AUX), switch_time, 8'd7);
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 32'h4 | (32'd1 << TGT_AUX), "PENDING after the re-point commit");

    // Set lambda = 1 - 2^-9 for beam 2, the canceller weights stay zero in this release
    adapt = 32'h1 | (32'd9 << 4) | (((32'd1 << env.n_aux) - 1) << 16);
    env.write_reg(REG_ADAPT_CTRL + 12'd8, adapt);
    expect_reg(REG_ADAPT_CTRL + 12'd8, adapt, "ADAPT_CTRL[2]");

    // Poll until beam 2's epoch reads 7, never before T
    poll_reg(REG_EPOCH_USER, 32'h00FF_0000, 32'h0007_0000, 400, found, seen_time, value);
    void'(dln_report::check(found, "EPOCH_USER never showed epoch 7 for beam 2"));
    void'(dln_report::check(
        seen_time >= switch_time,
        $sformatf(
            "beam 2 epoch read 7 at TIME %0d, before T = %0d", seen_time, switch_time)
    ));
    dln_report::check_eq(value, 32'h0107_0101, "EPOCH_USER when beam 2 switched");
    if (found) dln_report::measure("repoint_epoch_read_after_t", real'(seen_time - switch_time));
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[7:0], 7, "EPOCH_OTHER auxiliary epoch after the re-point");
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 0, "PENDING after the re-point");

    // Check every beam, and beam 2's blocks around the switch
    env.wait_time(switch_time + 16 * 96);
    env.wait_cycles(800);
    check_outputs("repoint_error_db", worst_db);
    foreach (env.beams.blocks[2][i]) begin
      dln_block_t block = env.beams.blocks[2][i];
      if (block.tag >= switch_time - 240 && block.tag < switch_time) begin
        trans_blocks++;
        void'(dln_report::check(
            block.trans && block.epoch == 1,
            $sformatf(
                "beam 2 block %0d before the switch has EPOCH %0d TRANS %0b",
                block.tag,
                block.epoch,
                block.trans)
        ));
      end else if (block.tag >= switch_time) begin
        new_blocks++;
        void'(dln_report::check(
            !block.trans && block.epoch == 7,
            $sformatf(
                "beam 2 block %0d after the switch has EPOCH %0d TRANS %0b",
                block.tag,
                block.epoch,
                block.trans)
        ));
      end
    end
    dln_report::check_eq(trans_blocks, 15, "beam 2 blocks delivered with TRANS");
    void'(dln_report::check(new_blocks > 0, "beam 2 delivered no block of epoch 7"));
    check_epoch_regs("after the re-point");
  endtask
endclass

`DLN_TEST(ctl_repoint)
