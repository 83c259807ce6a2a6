// Reset at power-on and in mid-traffic, with an access on every port right after INIT_DONE

class dp_reset extends dp_base;
  // First cycle, at or after a given one, in which lane 0 took a beat
  function longint first_accept(longint from_cycle);
    for (longint n = 0; n < env.lanes.length; n++)
    if (env.lanes.accepted(0, n) && env.lanes.present_cycle(0, n) >= from_cycle)
      return longint'(env.lanes.present_cycle(0, n));
    return -1;
  endfunction

  // Hold a request on every port from the release of reset and see when each is taken
  task reset_with_requests(string label, int beam, int elem);
    bit [31:0] id;
    bit slverr;
    longint release_cycle;
    longint apb_cycle;
    longint axi_cycle;
    longint lane_cycle;

    fork
      begin
        env.reset(6);
        env.axi.abort = 0;
        env.axi.idle();
        env.load_pass_through(beam, elem);
        axi_cycle = env.axi.aw_cycle;
      end
      begin
        // Start the read with the reset so that it waits through the sweep
        env.apb.read(REG_ID, id, slverr);
        apb_cycle = env.apb.done_cycle;
      end
    join
    release_cycle = env.reset_release_cycle;
    lane_cycle = first_accept(release_cycle);

    dln_report::check_eq(id, ID_VALUE, $sformatf("%s: ID read across the reset", label));
    dln_report::check_eq(slverr, 0, $sformatf("%s: PSLVERR of that read", label));
    dln_report::note($sformatf(
                     "%s: reset released in cycle %0d, APB done %0d, AW taken %0d, first lane beat %0d",
                     label,
                     release_cycle,
                     apb_cycle,
                     axi_cycle,
                     lane_cycle
                     ));
    check_open(label, "APB", apb_cycle, release_cycle);
    check_open(label, "AXI", axi_cycle, release_cycle);
    check_open(label, "lane", lane_cycle, release_cycle);
    dln_report::measure($sformatf("%s_init_cycles", label), real'(lane_cycle - release_cycle));
  endtask

  // Ports open after the two synchronizer flops and the 32-cycle sweep, and promptly
  function void check_open(string label, string port, longint seen, longint release_cycle);
    void'(dln_report::check(
        seen >= release_cycle + 33 && seen <= release_cycle + 48,
        $sformatf(
            "%s: %s first transfer in cycle %0d, %0d cycles after the reset release",
            label,
            port,
            seen,
            seen - release_cycle)
    ));
  endfunction

  task check_reset_values(string label);
    bit [31:0] value;
    env.read_reg(REG_STATUS, value);
    dln_report::check_eq(value, 32'h1, $sformatf("%s: STATUS", label));
    env.read_reg(REG_LANE_EN, value);
    dln_report::check_eq(value & env.model.elem_mask(), env.model.elem_mask(), $sformatf(
                         "%s: LANE_EN", label));
    env.read_reg(REG_LINK_DROP_CYCLES, value);
    dln_report::check_eq(value, 64, $sformatf("%s: LINK_DROP_CYCLES", label));
    env.read_reg(REG_SYNC_TIME_LO, value);
    dln_report::check_eq(value, 0, $sformatf("%s: SYNC_TIME_LO", label));
    env.read_reg(REG_SYNC_TIME_HI, value);
    dln_report::check_eq(value, 0, $sformatf("%s: SYNC_TIME_HI", label));
    env.read_reg(REG_EPOCH_USER, value);
    dln_report::check_eq(value, 0, $sformatf("%s: EPOCH_USER", label));
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 0, $sformatf("%s: PENDING", label));
    env.read_reg(REG_IRQ_ENABLE, value);
    dln_report::check_eq(value, 0, $sformatf("%s: IRQ_ENABLE", label));
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value, 0, $sformatf("%s: IRQ_STATUS", label));
    for (int b = 0; b < env.n_user; b++) begin
      env.read_reg(REG_OUT_DROP + 12'(4 * b), value);
      dln_report::check_eq(value, 0, $sformatf("%s: OUT_DROP[%0d]", label, b));
    end
  endtask

  // Align on a fresh marked beat and commit pass-through weights
  task run_traffic(string label, byte unsigned epoch, int cycles);
    longint switch_time;
    real worst_db;
    longint latency;
    env.set_sync_time(sync_time);
    env.write_reg(REG_LINK_DROP_CYCLES, 100);
    env.write_reg(REG_IRQ_ENABLE, 32'h3FF);
    for (int b = 0; b < env.n_user; b++) env.load_pass_through(b, selected[b]);
    env.lanes.mark_all(int'(env.lanes.link_time) + 40);
    env.pulse_sync();
    env.wait_running();

    // Zeros under the cleared weights, then the committed ones
    env.wait_cycles(600);
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, epoch);
    env.wait_time(switch_time + cycles);
    env.wait_cycles(800);
    check_outputs($sformatf("%s_error_db", label), worst_db);
    check_latency(env.model.gen, $sformatf("%s_latency_cycles", label), latency);
  endtask

  virtual task run();
    bit [31:0] words[N_SUB][MAX_ELEM];
    bit [127:0] data[$];
    bit [15:0] strobes[$];
    bit [1:0] resp;
    bit [31:0] id;
    bit slverr;

    dln_report::note("dp_reset: power-on with requests waiting");
    env.lanes.resize(20000);
    env.lanes.fill_all_noise(noise_rms, env.rng);
    for (int b = 0; b < env.n_user; b++) selected[b] = (b + 2) % env.n_elem;
    env.lanes.start();
    reset_with_requests("poweron", 0, selected[0]);
    check_reset_values("poweron");
    run_traffic("poweron", 8'd4, 1200);

    // Reset while a burst, a register read and every stream are busy
    dln_report::note("dp_reset: reset in mid-traffic");
    for (int i = 0; i < 256; i++) begin
      data.push_back({4{32'h1234_5678}});
      strobes.push_back(16'hFFFF);
    end
    fork
      env.axi.write_burst(AXI_USER_BASE + 17'(AXI_REGION_BYTES * (env.n_user - 1)), data, strobes,
                          resp);
      begin
        env.wait_cycles(100);
        env.axi.abort = 1;
        reset_with_requests("midtraffic", 0, selected[0]);
      end
    join
    check_reset_values("midtraffic");

    // Traffic again on the cleared tables
    run_traffic("midtraffic", 8'd9, 1200);
    env.apb.read(REG_ID, id, slverr);
    dln_report::check_eq(id, ID_VALUE, "ID after the second reset");
  endtask
endclass

`DLN_TEST(dp_reset)
