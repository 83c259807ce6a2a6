// Re-point one beam and the auxiliary set while the other beams run

class ctl_repoint extends ctl_base;
  virtual task run();
    int beam = (env.n_user > 2) ? 2 : 1;
    bit [31:0] beam_target = 32'd1 << beam;
    bit [31:0] expected;
    bit [31:0] value;
    bit [31:0] adapt;
    longint switch_time;
    int trans_blocks = 0;
    int new_blocks = 0;
    real worst_db;

    // Beam b passes element b, auxiliary beam a passes element a + N_ELEM / 4
    dln_report::note("ctl_repoint: bring-up");
    bring_up(24000);
    for (int b = 0; b < env.n_user; b++) selected[b] = b;
    load_pass_through();
    load_aux_set(env.n_elem / 4);
    align();
    env.commit_ok(env.all_user_targets() | (32'd1 << TGT_AUX), env.commit_time(128), 8'd1);
    env.wait_cycles(1200);

    // Load the re-pointed beam and the auxiliary set
    dln_report::note($sformatf("ctl_repoint: load beam %0d and the auxiliary set", beam));
    load_element(beam, 20 % env.n_elem);
    load_aux_set(env.n_elem / 2);

    // Commit {beam, aux} at T with epoch 7
    switch_time = env.commit_time(512);
    env.commit_ok(beam_target | (32'd1 << TGT_AUX), switch_time, 8'd7);
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, beam_target | (32'd1 << TGT_AUX),
                         "PENDING after the re-point commit");

    // Set lambda = 1 - 2^-9 for the beam, the canceller weights stay zero in this release
    adapt = 32'h1 | (32'd9 << 4) | (((32'd1 << env.n_aux) - 1) << 16);
    env.write_reg(REG_ADAPT_CTRL + 12'(4 * beam), adapt);
    expect_reg(REG_ADAPT_CTRL + 12'(4 * beam), adapt, $sformatf("ADAPT_CTRL[%0d]", beam));

    // Check the registers on both sides of the switch, then the values it must leave
    check_switch(beam_target | (32'd1 << TGT_AUX), "re-point commit");
    env.read_reg(REG_EPOCH_USER, value);
    expected = 0;
    for (int b = 0; b < env.n_user; b++) expected[8*b+:8] = (b == beam) ? 8'd7 : 8'd1;
    dln_report::check_eq(value, expected, "EPOCH_USER when the beam switched");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[7:0], 7, "EPOCH_OTHER auxiliary epoch after the re-point");
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 0, "PENDING after the re-point");

    // Check every beam, and the re-pointed beam's blocks around the switch
    env.wait_time(switch_time + 16 * 96);
    env.wait_cycles(800);
    check_outputs("repoint_error_db", worst_db);
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      if (block.tag >= switch_time - 240 && block.tag < switch_time) begin
        trans_blocks++;
        void'(dln_report::check(
            block.trans && block.epoch == 1,
            $sformatf(
                "beam %0d block %0d before the switch has EPOCH %0d TRANS %0b",
                beam,
                block.tag,
                block.epoch,
                block.trans)
        ));
      end else if (block.tag >= switch_time) begin
        new_blocks++;
        void'(dln_report::check(
            !block.trans && block.epoch == 7,
            $sformatf(
                "beam %0d block %0d after the switch has EPOCH %0d TRANS %0b",
                beam,
                block.tag,
                block.epoch,
                block.trans)
        ));
      end
    end
    dln_report::check_eq(trans_blocks, 15, "re-pointed beam's blocks delivered with TRANS");
    void'(dln_report::check(new_blocks > 0, "re-pointed beam delivered no block of epoch 7"));
    check_epoch_regs("after the re-point");
  endtask
endclass

`DLN_TEST(ctl_repoint)
