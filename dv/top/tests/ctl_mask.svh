// Element masks, including a shadow rewritten after the commit

class ctl_mask extends ctl_base;
  virtual task run();
    int drop_elem = (env.n_elem > 19) ? 19 : env.n_elem - 1;
    int other_elem = 5;
    int spare_elem = (env.n_elem > 20) ? 20 : env.n_elem - 2;
    bit [31:0] first_mask = 32'd1 << drop_elem;
    bit [31:0] second_mask = first_mask | (32'd1 << other_elem);
    bit [31:0] late_write = 32'd1 << spare_elem;
    bit [31:0] value;
    longint first_time;
    longint second_time;
    longint third_time;
    real worst_db;

    // Pass the element to drop, the other element, a spare and the sum of all
    dln_report::note("ctl_mask: bring-up");
    bring_up(24000);
    selected[0] = drop_elem;
    selected[1] = other_elem;
    for (int b = 2; b < env.n_user; b++) selected[b] = spare_elem;
    load_pass_through();
    if (env.n_user > 3) load_combination(3);
    align();
    env.commit_ok(env.all_user_targets(), env.commit_time(128), 8'd1);
    env.wait_cycles(800);

    // Mask element 19 at T2
    dln_report::note($sformatf("ctl_mask: mask element %0d", drop_elem));
    env.write_reg(REG_MASK_SHADOW, first_mask);
    first_time = env.commit_time(512);
    env.commit_ok(32'd1 << TGT_MASK, first_time, 8'd3);
    expect_reg(REG_MASK_ACTIVE, 0, "MASK_ACTIVE before T2");
    check_switch(32'd1 << TGT_MASK, "first mask commit");
    expect_reg(REG_MASK_ACTIVE, first_mask, "MASK_ACTIVE after T2");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:16], 3, "mask epoch after T2");

    // Rewrite the shadow right after the commit is accepted
    dln_report::note("ctl_mask: shadow rewritten after acceptance");
    env.write_reg(REG_MASK_SHADOW, second_mask);
    second_time = env.commit_time(512);
    env.commit_ok(32'd1 << TGT_MASK, second_time, 8'd4);
    env.write_reg(REG_MASK_SHADOW, late_write);
    expect_reg(REG_MASK_SHADOW, late_write, "MASK_SHADOW after the rewrite");
    check_switch(32'd1 << TGT_MASK, "second mask commit");
    expect_reg(REG_MASK_ACTIVE, second_mask, "MASK_ACTIVE takes the captured copy");
    env.read_reg(REG_EPOCH_OTHER, value);
    dln_report::check_eq(value[23:16], 4, "mask epoch after the second commit");

    // Unmask every element
    dln_report::note("ctl_mask: unmask");
    env.write_reg(REG_MASK_SHADOW, 0);
    third_time = env.commit_time(512);
    env.commit_ok(32'd1 << TGT_MASK, third_time, 8'd5);
    check_switch(32'd1 << TGT_MASK, "unmasking commit");
    env.wait_time(third_time + 16 * 80);
    env.wait_cycles(800);
    expect_reg(REG_MASK_ACTIVE, 0, "MASK_ACTIVE after unmasking");

    // Compare every beam with the model, masked samples are zero from T on
    check_outputs("mask_error_db", worst_db);
    check_epoch_regs("after the masks");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
  endtask
endclass

`DLN_TEST(ctl_mask)
