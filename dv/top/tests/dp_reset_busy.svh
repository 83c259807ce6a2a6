// Reset with every port busy: closed ports through reset and the sweep, a transfer on each
// port in the first open cycle, then the same behaviour as after power-up

class dp_reset_busy extends ctl_map;
  localparam int PORT_APB = 0;
  localparam int PORT_AW = 1;
  localparam int PORT_W = 2;
  localparam int PORT_AR = 3;
  localparam int PORT_LANE = 4;
  localparam int PORTS = 5;
  localparam int OPEN_AFTER_RELEASE = 34;

  string port_name[PORTS] = '{"APB", "AXI AW", "AXI W", "AXI AR", "lane"};
  longint first_take[PORTS];
  longint first_ready[PORTS];
  longint first_beam_valid;
  longint first_irq;
  int closed_errors = 0;
  int closed_checks = 0;
  bit watching;
  bit armed;
  longint latency_seen = -1;

  virtual function string name();
    return "dp_reset_busy";
  endfunction

  // Record the first handshake and the first ready of every port while watching
  task watch_ports();
    forever begin
      bit [PORTS-1:0] ready;
      bit [PORTS-1:0] valid;
      @(posedge env.sys.clk);
      if (!watching) continue;

      // Count from the first edge in reset, so that transfers before it do not count
      if (env.sys.rst_n === 1'b0) armed = 1;
      if (!armed) continue;
      ready[PORT_APB] = env.apb.vif.pready === 1'b1;
      valid[PORT_APB] = env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b1;
      ready[PORT_AW] = env.axi.vif.awready === 1'b1;
      valid[PORT_AW] = env.axi.vif.awvalid === 1'b1;
      ready[PORT_W] = env.axi.vif.wready === 1'b1;
      valid[PORT_W] = env.axi.vif.wvalid === 1'b1;
      ready[PORT_AR] = env.axi.vif.arready === 1'b1;
      valid[PORT_AR] = env.axi.vif.arvalid === 1'b1;
      ready[PORT_LANE] = (|(env.lanes.vif.tready & elem_bits())) === 1'b1;
      valid[PORT_LANE] = (|(env.lanes.vif.tvalid & env.lanes.vif.tready & elem_bits())) === 1'b1;
      for (int p = 0; p < PORTS; p++) begin
        if (ready[p] && first_ready[p] < 0) first_ready[p] = longint'(env.cycle());
        if (ready[p] && valid[p] && first_take[p] < 0) first_take[p] = longint'(env.cycle());
      end
      if (env.sys.irq !== 1'b0 && first_irq < 0) first_irq = longint'(env.cycle());

      // Response and sideband outputs hold their reset values until INIT_DONE
      if (env.sys.rst_n === 1'b0 ||
          longint'(env.cycle()) < env.reset_release_cycle + OPEN_AFTER_RELEASE)
        check_closed_values();
      if ((|env.beams.vif.tvalid) === 1'b1 && first_beam_valid < 0)
        first_beam_valid = longint'(env.cycle());
    end
  endtask

  function void check_closed_values();
    bit ok;
    ok = env.apb.vif.pslverr === 1'b0 && env.apb.vif.prdata === 32'h0 &&
        env.axi.vif.bid === 4'h0 && env.axi.vif.bresp === 2'b00 && env.axi.vif.rid === 4'h0 &&
        env.axi.vif.rdata === 128'h0 && env.axi.vif.rresp === AXI_RESP_SLVERR &&
        env.axi.vif.rlast === 1'b1 && (|env.beams.vif.tlast) === 1'b0 &&
        (|env.beams.vif.tuser) === 1'b0;
    if (!ok && closed_errors++ < 4)
      dln_report::error($sformatf(
                        "cycle %0d in reset or the sweep: pslverr %b prdata %h bid %h bresp %b rid %h rresp %b rlast %b tlast %b tuser zero %b",
                        env.cycle(),
                        env.apb.vif.pslverr,
                        env.apb.vif.prdata,
                        env.axi.vif.bid,
                        env.axi.vif.bresp,
                        env.axi.vif.rid,
                        env.axi.vif.rresp,
                        env.axi.vif.rlast,
                        env.beams.vif.tlast,
                        (|env.beams.vif.tuser) === 1'b0
                        ));
    closed_checks++;
  endfunction

  function void start_watch();
    for (int p = 0; p < PORTS; p++) begin
      first_take[p]  = -1;
      first_ready[p] = -1;
    end
    first_beam_valid = -1;
    first_irq = -1;
    armed = 0;
    watching = 1;
  endfunction

  // Every port opens in the first cycle after the sweep and not before
  function void check_open(string label);
    longint open_cycle = env.reset_release_cycle + OPEN_AFTER_RELEASE;
    watching = 0;
    for (int p = 0; p < PORTS; p++) begin
      dln_report::note($sformatf(
                       "%s: %s first ready in cycle %0d, first transfer in %0d (reset released in %0d)",
                       label,
                       port_name[p],
                       first_ready[p],
                       first_take[p],
                       env.reset_release_cycle
                       ));
      void'(dln_report::check(
          first_ready[p] < 0 || first_ready[p] >= open_cycle,
          $sformatf(
              "%s: %s ready in cycle %0d, %0d cycles after the release, before the sweep ended",
              label,
              port_name[p],
              first_ready[p],
              first_ready[p] - env.reset_release_cycle)
      ));
      if (p == PORT_W) begin
        void'(dln_report::check(
            first_take[p] >= first_take[PORT_AW] && first_take[p] <= first_take[PORT_AW] + 2,
            $sformatf(
                "%s: first W beat taken in cycle %0d, write address in %0d",
                label,
                first_take[p],
                first_take[PORT_AW])
        ));
      end else begin
        void'(dln_report::check(
            first_take[p] == open_cycle,
            $sformatf(
                "%s: %s first transfer in cycle %0d, %0d cycles after the release, expected %0d",
                label,
                port_name[p],
                first_take[p],
                first_take[p] - env.reset_release_cycle,
                OPEN_AFTER_RELEASE)
        ));
      end
    end
    void'(dln_report::check(
        first_irq < 0,
        $sformatf(
            "%s: irq_o not low in cycle %0d, reset released in %0d",
            label,
            first_irq,
            env.reset_release_cycle)
    ));
    void'(dln_report::check(closed_checks > OPEN_AFTER_RELEASE, $sformatf(
                            "%s: outputs checked in only %0d cycles of reset and sweep", label,
                            closed_checks)));
    closed_checks = 0;
    dln_report::measure($sformatf("%s_open_cycles", label), real'(first_take[PORT_LANE] -
                                                                 env.reset_release_cycle));
  endfunction

  // A sync pulse during the sweep, with marked beats behind it, must be ignored
  task stray_sync();
    env.lanes.mark_all(int'(env.lanes.link_time) + 24);
    env.wait_cycles(10);
    env.sys.sync <= 1'b1;
    @(posedge env.sys.clk);
    env.sys.sync <= 1'b0;
    dln_report::note($sformatf("sync pulse %0d cycles after the reset release, ignored",
                               longint'(env.cycle()) - env.reset_release_cycle));
  endtask

  // Pass-through beam 0 burst, a read burst and the APB access, all waiting on the reset
  task requests_through_reset(string label, bit apb_write, int reset_cycles);
    bit [1:0] read_resp[$];
    bit [127:0] read_data[$];
    bit [31:0] value;
    bit slverr;
    fork
      begin
        if (apb_write) begin
          env.apb.write(REG_IRQ_ENABLE, 32'h155, slverr);
          dln_report::check_eq(slverr, 0, {label, ": PSLVERR of the write held over the reset"});
        end else begin
          env.apb.read(REG_STATUS, value, slverr);
          dln_report::check_eq(slverr, 0, {label, ": PSLVERR of the read held over the reset"});
          dln_report::check_eq(value, 32'h1, {label, ": STATUS read in the first open cycle"});
        end
      end
      begin
        // Reset in the access phase: the setup phase is on the bus, penable rises at the edge
        wait (env.apb.vif.psel === 1'b1 && env.apb.vif.penable === 1'b0);
        env.axi.abort = 1;
        start_watch();
        env.reset(reset_cycles);
        env.axi.abort = 0;
        env.axi.idle();
        env.beams.clear();
        for (int b = 0; b < env.n_user; b++) env.beams.set_stalls(b, 100);
        fork
          env.load_pass_through(0, selected[0]);
          env.axi.read_burst(AXI_USER_BASE, 4, read_resp, read_data);
          if (apb_write) stray_sync();
        join
        dln_report::check_eq(read_resp.size(), 4, {label, ": beats of the read burst"});
        foreach (read_resp[i])
          dln_report::check_eq(read_resp[i], AXI_RESP_SLVERR, {label, ": RRESP of a read beat"});
      end
    join
    env.wait_cycles(4);
    check_open(label);
  endtask

  // Align on fresh marks, commit pass-through, steered and untouched beams, and check them
  task traffic(string label, longint new_sync_time, byte unsigned epoch);
    longint switch_time;
    longint latency;
    real worst_db;
    int last_beam = env.n_user - 1;
    env.set_sync_time(new_sync_time);
    for (int b = 1; b < last_beam; b++) load_combination(b);
    env.lanes.mark_all(int'(env.lanes.link_time) + 60);
    env.pulse_sync();
    env.wait_running();
    void'(dln_report::check(
        first_beam_valid < 0, $sformatf("%s: a beam was valid before alignment", label)
    ));
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets() | (32'(1) << TGT_CAL) | (32'(1) << TGT_MASK), switch_time,
                  epoch);
    env.wait_time(switch_time + 1200);

    // The last beam's cleared table gave zeros, now it is steered too
    load_combination(last_beam);
    switch_time = env.commit_time(128);
    env.commit_ok(32'(1) << last_beam, switch_time, epoch + 8'd1);
    env.wait_time(switch_time + 1200);
    env.wait_cycles(800);
    check_outputs($sformatf("%s_error_db", label), worst_db);
    check_latency(env.model.gen, $sformatf("%s_latency_cycles", label), latency);
    if (latency_seen < 0) latency_seen = latency;
    else dln_report::check_eq(latency, latency_seen, $sformatf("%s: latency after the reset", label));
  endtask

  virtual task run();
    bit [127:0] data[$];
    bit [15:0] strobes[$];
    bit [1:0] resp;
    bit [31:0] value;
    longint reset_time[MAX_USER];
    longint adapt_cycle;
    longint started = longint'(env.cycle());

    for (int b = 0; b < env.n_user; b++) selected[b] = (3 * b + 1) % env.n_elem;
    env.lanes.resize(40000);
    env.lanes.fill_all_noise(8230.0, env.rng);
    for (int b = 0; b < env.n_user; b++) env.beams.set_stalls(b, 100);
    fork
      watch_ports();
    join_none
    build_map();

    // Reset with a register read, a burst, a read burst and the lanes all waiting
    dln_report::note("dp_reset_busy: reset with a read waiting");
    env.lanes.start();
    env.wait_cycles(20);
    requests_through_reset("first", 0, 6);
    check_map_reset("after the first reset");
    traffic("first", 64'h0000_0001_FFFF_F000, 8'd5);

    // Start adaptation, a pending commit, a long burst and a modem stall
    dln_report::note("dp_reset_busy: busy block");
    load_aux_set(env.n_user);
    commit_settled(32'(1) << TGT_AUX, 8'd6);

    // Non-unity calibration in both banks and a full mask shadow, which the reset must clear
    load_cal_one(selected[0], 32'h0000_2000);
    commit_settled(32'(1) << TGT_CAL, 8'd8);
    load_cal_one(selected[0], 32'h0000_1000);
    env.write_reg(REG_MASK_SHADOW, elem_bits());
    for (int b = 0; b < env.n_user; b++) adapt(b, 1, 1, 8, 0, all_aux(), reset_time[b]);
    adapt_cycle = longint'(env.cycle());
    env.commit_ok(32'(1), env.commit_time(8000), 8'd7);
    env.wait_cycles(3 * ROUND + int'(env.rng.below(ROUND)));
    for (int b = 0; b < env.n_user; b++) env.beams.set_stalls(b, 0);
    for (int i = 0; i < 256; i++) begin
      data.push_back({4{32'h2345_6789 + 32'(i)}});
      strobes.push_back(16'hFFFF);
    end
    env.axi.w_idle_percent = 30;
    fork
      env.axi.write_burst(AXI_USER_BASE + 17'(AXI_REGION_BYTES * (env.n_user - 1)), data, strobes,
                          resp, 4'h7);
    join_none
    env.write_reg(REG_IRQ_ENABLE, (32'd1 << IRQ_BITS) - 1);
    env.wait_cycles(120);
    void'(dln_report::check(env.sys.irq === 1'b1, "irq_o low before the reset with a stalled modem"));
    env.read_reg(REG_PENDING, value);
    dln_report::check_eq(value, 1, "PENDING before the reset");
    env.read_reg(REG_AXI_OPEN, value);
    dln_report::check_eq(value, 32'(1) << (env.n_user - 1), "AXI_OPEN before the reset");
    dln_report::note($sformatf("dp_reset_busy: reset %0d cycles into the solver's round",
                               (longint'(env.cycle()) - adapt_cycle) % ROUND));

    // Reset in the access phase of a register write, with everything else running
    requests_through_reset("second", 1, 5);
    env.axi.w_idle_percent = 0;
    expect_reg(REG_IRQ_ENABLE, 32'h155, "IRQ_ENABLE written by the access held over the reset");
    env.write_reg(REG_IRQ_ENABLE, 0);
    check_map_reset("after the second reset");

    // The aborted burst wrote nothing and got no response (its AWID differs from the new one's),
    // so the last beam is zero after its commit
    traffic("second", 64'h0000_0000_4000_0000, 8'd9);
    dln_report::measure("reset_busy_cycles", real'(longint'(env.cycle()) - started));
  endtask
endclass

`DLN_TEST(dp_reset_busy)
