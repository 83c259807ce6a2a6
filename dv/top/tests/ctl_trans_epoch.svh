// TRANS on switches that keep the epoch number

class ctl_trans_epoch extends ctl_base;
  localparam longint SECOND_SWITCH = 64'h1530;
  localparam longint HISTORY = 240;
  localparam byte unsigned EPOCH = 8'd7;

  // EPOCH and TRANS of beam 0's blocks in a tag range against fixed values
  function void expect_flags(longint first, longint last, byte unsigned epoch, bit trans,
                             string label);
    int blocks = 0;
    int wrong = 0;
    foreach (env.beams.blocks[0][i]) begin
      dln_block_t block = env.beams.blocks[0][i];
      if (block.tag < first || block.tag > last) continue;
      blocks++;
      if (block.epoch != epoch || block.trans != trans) begin
        wrong++;
        if (wrong <= 4)
          dln_report::error($sformatf(
                            "%s: beam 0 block %0d has EPOCH %0d TRANS %0b, expected %0d %0b",
                            label,
                            block.tag,
                            block.epoch,
                            block.trans,
                            epoch,
                            trans
                            ));
      end
    end
    dln_report::note($sformatf("%s: tags %0d to %0d, %0d blocks, %0d wrong", label, first, last,
                               blocks, wrong));
    dln_report::check_eq(blocks, (last - first) / 16 + 1, $sformatf(
                         "%s: blocks of beam 0 from %0d to %0d", label, first, last));
  endfunction

  // Count beam 0's TRANS blocks in a tag range
  function int trans_blocks(longint first, longint last);
    int count = 0;
    foreach (env.beams.blocks[0][i])
    if (env.beams.blocks[0][i].tag >= first && env.beams.blocks[0][i].tag <= last &&
        env.beams.blocks[0][i].trans)
      count++;
    return count;
  endfunction

  // Commit two targets apart by a number of samples, both with the test's epoch
  task commit_pair(bit [31:0] first_target, bit [31:0] second_target, longint spacing,
                   output longint first_time);
    first_time = env.commit_time(256);
    env.commit_ok(first_target, first_time, EPOCH);
    env.commit_ok(second_target, first_time + spacing, EPOCH);
    expect_reg(REG_PENDING, first_target | second_target, "PENDING with both entries");
    wait_settled(first_target | second_target);
    check_epoch_regs("after both switches");
  endtask

  virtual task run();
    bit [31:0] aux_target = 32'd1 << TGT_AUX;
    longint first_switch;
    longint aux_first;
    longint beam_first;
    longint joint;
    longint end_time;
    real worst_db;

    // Reset, SYNC_TIME 0x1000, release with the modem ready
    dln_report::note("ctl_trans_epoch: bring-up");
    sync_time = 64'h1000;
    bring_up(9000);
    all_ready();
    align();

    // Beam 0 passes element 0 under epoch 7
    dln_report::note("ctl_trans_epoch: beam 0 passes element 0 under epoch 7");
    load_element(0, 0);
    first_switch = env.commit_time(100);
    env.commit_ok(32'h1, first_switch, EPOCH);
    wait_settled(32'h1);
    check_epoch_regs("after the first switch");

    // Switch beam 0 to element 1 at half gain at 0x1530, again under epoch 7
    dln_report::note("ctl_trans_epoch: beam 0 switches to epoch 7 again at 0x1530");
    load_element(0, 1, 32'h0000_2000);
    void'(dln_report::check(
        env.time_now() + COMMIT_MIN_LEAD <= SECOND_SWITCH,
        $sformatf("TIME %0d too late for the commit at %0d", env.time_now(), SECOND_SWITCH)
    ));
    env.commit_ok(32'h1, SECOND_SWITCH, EPOCH);
    wait_settled(32'h1);
    check_epoch_regs("after the second switch");

    // Auxiliary set then beam 0, 128 samples apart
    dln_report::note("ctl_trans_epoch: auxiliary set, then beam 0 128 samples later");
    load_element(0, 2 % env.n_elem);
    commit_pair(aux_target, 32'h1, 128, aux_first);

    // Beam 0 then the auxiliary set, 64 samples apart
    dln_report::note("ctl_trans_epoch: beam 0, then the auxiliary set 64 samples later");
    load_element(0, 3 % env.n_elem, 32'h0000_C000);
    commit_pair(32'h1, aux_target, 64, beam_first);

    // Beam 0 and the auxiliary set in one entry, which is one switch
    dln_report::note("ctl_trans_epoch: beam 0 and the auxiliary set on one frame");
    load_element(0, 1);
    joint = env.commit_time(256);
    env.commit_ok(32'h1 | aux_target, joint, EPOCH);
    wait_settled(32'h1 | aux_target);
    end_time = joint + 16 * 40;
    env.wait_time(end_time + 720);
    env.wait_cycles(200);

    // Every block of every beam against the model, its EPOCH and TRANS among it
    dln_report::note("ctl_trans_epoch: every block against the model");
    check_outputs("trans_epoch_error_db", worst_db);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      env.check_beam(b, env.horizon(), result);
      dln_report::check_eq(result.skid_drops + result.end_drops, 0, $sformatf(
                           "blocks of beam %0d missing with the modem ready", b));
    end

    // Beam 0 from the timeline's start to the second round, from the rules alone
    expect_flags(sync_time, first_switch - HISTORY - 16, 8'd0, 1'b0, "before the first switch");
    expect_flags(first_switch - HISTORY, first_switch - 16, 8'd0, 1'b1,
                 "ahead of the first switch");
    expect_flags(first_switch, SECOND_SWITCH - HISTORY - 16, EPOCH, 1'b0, "after the first switch");
    expect_flags(SECOND_SWITCH - HISTORY, SECOND_SWITCH - 16, EPOCH, 1'b1,
                 "ahead of the second switch");
    expect_flags(SECOND_SWITCH, aux_first - HISTORY - 16, EPOCH, 1'b0, "after the second switch");

    // TRANS blocks of the later rounds: 15 before the first switch of a pair to the second one,
    // and 15 before the joint switch
    dln_report::check_eq(trans_blocks(aux_first - HISTORY, aux_first + 128 - 16), 15 + 8,
                         "TRANS blocks of beam 0 around the auxiliary switch then the beam's");
    dln_report::check_eq(trans_blocks(beam_first - HISTORY, beam_first + 64 - 16), 15 + 4,
                         "TRANS blocks of beam 0 around the beam's switch then the auxiliary one");
    dln_report::check_eq(trans_blocks(beam_first + 64, joint - HISTORY - 16), 0,
                         "TRANS blocks of beam 0 between the second pair and the joint switch");
    dln_report::check_eq(trans_blocks(joint - HISTORY, end_time), 15,
                         "TRANS blocks of beam 0 around the joint switch");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_trans_epoch)
