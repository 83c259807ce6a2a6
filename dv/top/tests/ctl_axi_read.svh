// Loader reads answer SLVERR beats

class ctl_axi_read extends ctl_base;
  int beats_total;

  // One read burst with random RREADY stalls, every beat checked
  task read_check(bit [16:0] addr, int beats, bit [1:0] burst, bit [2:0] size, bit [3:0] id,
                  int ready_percent);
    virtual dln_axi_if vif = env.axi.vif;
    int count = 0;
    int waited = 0;
    bit address_done = 0;
    bit done = 0;
    env.axi.read_lock.get();

    // Present the read address and a first RREADY
    @(posedge vif.clk);
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= 8'(beats - 1);
    vif.arsize <= size;
    vif.arburst <= burst;
    vif.arvalid <= 1'b1;
    vif.rready <= env.rng.chance(ready_percent);

    // Collect beats until RLAST
    while (!done) begin
      @(posedge vif.clk);
      if (!address_done && vif.arready === 1'b1) begin
        address_done = 1;
        vif.arvalid <= 1'b0;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
        count++;
        if (!address_done) dln_report::error("R beat before the read address was accepted");
        dln_report::check_eq(vif.rresp, AXI_RESP_SLVERR, $sformatf("RRESP of beat %0d", count));
        dln_report::check_eq(vif.rid, id, "RID");
        void'(dln_report::check(vif.rdata == '0, $sformatf("RDATA of beat %0d not zero", count)));
        dln_report::check_eq(vif.rlast, count == beats, $sformatf(
                             "RLAST of beat %0d of %0d", count, beats));
        if (vif.rlast === 1'b1 || count > beats) done = 1;
      end
      vif.rready <= env.rng.chance(ready_percent);
      if (++waited > 20000 + 8 * beats) begin
        dln_report::error(
            $sformatf("read of %0d beats at 0x%05h stopped after %0d beats", beats, addr, count));
        done = 1;
      end
    end
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    env.axi.read_lock.put();
    dln_report::check_eq(count, beats, $sformatf(
                         "beats returned for ARLEN %0d at 0x%05h", beats - 1, addr));
    beats_total += count;
  endtask

  virtual task run();
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    dln_report::note("ctl_axi_read: bring-up");
    bring_up(4000);

    // Read several lengths and targets, always ready
    dln_report::note("ctl_axi_read: single reads of several lengths");
    read_check(AXI_USER_BASE, 1, AXI_BURST_INCR, 3'd4, 4'h3, 100);
    read_check(AXI_USER_BASE + 17'h10, 2, AXI_BURST_INCR, 3'd4, 4'h4, 100);
    read_check(AXI_AUX_BASE, 16, AXI_BURST_INCR, 3'd4, 4'h5, 100);
    read_check(AXI_CAL_BASE, 8, AXI_BURST_INCR, 3'd4, 4'h6, 100);
    read_check(AXI_USER_BASE, 256, AXI_BURST_INCR, 3'd4, 4'h7, 100);

    // Read with other burst types, sizes and addresses outside the map
    dln_report::note("ctl_axi_read: FIXED, WRAP, narrow and out-of-map reads");
    read_check(AXI_USER_BASE, 4, AXI_BURST_FIXED, 3'd4, 4'h8, 100);
    read_check(AXI_USER_BASE, 8, AXI_BURST_WRAP, 3'd4, 4'h9, 100);
    read_check(AXI_USER_BASE + 17'h4, 3, AXI_BURST_INCR, 3'd2, 4'hA, 100);
    read_check(17'h1F000, 5, AXI_BURST_INCR, 3'd4, 4'hB, 100);

    // Stall RREADY
    dln_report::note("ctl_axi_read: reads under RREADY stalls");
    read_check(AXI_USER_BASE, 64, AXI_BURST_INCR, 3'd4, 4'hC, 40);
    read_check(AXI_AUX_BASE, 256, AXI_BURST_INCR, 3'd4, 4'hD, 70);

    // Read beside a write burst
    dln_report::note("ctl_axi_read: read beside a write burst");
    foreach (vector[e]) vector[e] = (e == 1) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    fork
      env.load_user(0, words);
      read_check(AXI_USER_BASE + 17'h1000, 32, AXI_BURST_INCR, 3'd4, 4'hE, 60);
    join
    expect_reg(REG_AXI_OPEN, 0, "AXI_OPEN after the write");
    dln_report::measure("axi_read_beats", real'(beats_total));
  endtask
endclass

`DLN_TEST(ctl_axi_read)
