// Data-path scenario shared by the dp tests

virtual class dp_base extends dln_test;
  real noise_rms = 8230.0;
  longint sync_time = 64'h0000_0001_FFFF_F000;
  int mark_at = 64;
  int selected[MAX_USER];

  // Reset, fill the lanes with noise and mark one beat on every lane; the margin keeps the
  // link running through the drain and the counter reads at the end
  task bring_up(int samples);
    env.lanes.resize(samples + 6000);
    env.lanes.fill_all_noise(noise_rms, env.rng);
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    check_identity();
    env.set_sync_time(sync_time);
  endtask

  task check_identity();
    bit [31:0] value;
    env.read_reg(REG_ID, value);
    dln_report::check_eq(value, ID_VALUE, "ID");
    env.read_reg(REG_BUILD, value);
    dln_report::check_eq(value, {8'd32, 8'(env.n_aux), 8'(env.n_user), 8'(env.n_elem)}, "BUILD");
  endtask

  // Arm alignment, then start the link so that every marked beat follows the pulse
  task align();
    bit [31:0] status;
    env.pulse_sync();
    env.lanes.start();
    env.wait_running();
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status[STATUS_RUNNING], 1, "STATUS.RUNNING after release");
    dln_report::check_eq(status[7:4], 4'(env.model.gen), "STATUS.GEN after release");
    check_time();
  endtask

  // TIME_LO must read a time of the access, TIME_HI the latched high word
  task check_time();
    bit [31:0] low;
    bit [31:0] high;
    longint first;
    longint last;
    longint seen;
    env.read_reg(REG_TIME_LO, low);
    first = env.model.time_at(env.apb.setup_cycle);
    last  = env.model.time_at(env.apb.done_cycle);
    env.read_reg(REG_TIME_HI, high);
    seen = {high, low};
    void'(dln_report::check(
        seen >= first && seen <= last,
        $sformatf(
            "TIME read %0d, expected %0d to %0d", seen, first, last)
    ));
  endtask

  // Beam u takes element selected[u] with unity weight in every subband
  task load_pass_through();
    for (int b = 0; b < env.n_user; b++) env.load_pass_through(b, selected[b]);
  endtask

  // Weights of norm one half on every element, the same in every subband, so that the sum
  // of noise at the test level rarely clips
  task load_combination(int beam);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    real scale = 0.5 / $sqrt(real'(env.n_elem));
    foreach (vector[e]) begin
      real phase = 2.0 * 3.141592653589793 * env.rng.uniform();
      vector[e] = (e < env.n_elem) ? weight_q14(scale * $cos(phase), scale * $sin(phase)) : 0;
    end
    dln_env::flat_table(vector, words);
    env.load_user(beam, words);
  endtask

  task all_ready();
    for (int b = 0; b < env.n_user; b++) env.beams.set_stalls(b, 100);
  endtask

  // Check every beam's blocks and report the reconstruction error
  task check_outputs(string label, output real worst_db);
    longint horizon = env.horizon();
    worst_db = -300.0;
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      real db;
      env.check_beam(b, horizon, result);
      db = env.error_db(result);
      dln_report::note($sformatf(
                       "beam %0d: %0d blocks, %0d checked, %0d zero, skid drops %0d, end drops %0d, error %0.1f dB, worst block %0d at %0.1f dB",
                       b,
                       result.delivered,
                       result.data_blocks,
                       result.zero_blocks,
                       result.skid_drops,
                       result.end_drops,
                       db,
                       result.worst_block_tag,
                       result.worst_block_db
                       ));
      void'(dln_report::check(result.delivered > 0, $sformatf("beam %0d delivered nothing", b)));
      if (result.data_blocks > 0) begin
        void'(dln_report::check(
            db <= -60.0, $sformatf("beam %0d error %0.1f dB above -60 dB", b, db)
        ));
        if (result.worst_block_db > -50.0) env.dump_block(b, env.model.gen, result.worst_block_tag);
        void'(dln_report::check(
            result.worst_block_db <= -50.0,
            $sformatf(
                "beam %0d block %0d error %0.1f dB",
                b,
                result.worst_block_tag,
                result.worst_block_db)
        ));
        if (db > worst_db) worst_db = db;
      end
    end
    if (worst_db > -300.0) dln_report::measure(label, worst_db);
  endtask

  // Latency of every always-ready beam in one generation; all must agree
  task check_latency(int generation, string label, output longint latency,
                     input bit [MAX_USER-1:0] beam_mask = '1);
    latency = -1;
    for (int b = 0; b < env.n_user; b++) begin
      longint lowest;
      longint highest;
      if (env.beams.ready_percent[b] < 100 || !beam_mask[b]) continue;
      env.beam_latency(b, generation, lowest, highest);
      if (highest < 0) continue;
      void'(dln_report::check(
          lowest == highest,
          $sformatf(
              "beam %0d latency varies from %0d to %0d cycles", b, lowest, highest)
      ));
      void'(dln_report::check(
          highest <= 512, $sformatf("beam %0d latency %0d cycles", b, highest)
      ));
      if (latency < 0) latency = highest;
      else
        void'(dln_report::check(
            latency == highest,
            $sformatf(
                "beam %0d latency %0d differs from %0d", b, highest, latency)
        ));
    end
    void'(dln_report::check(latency >= 0, "no latency measured"));
    if (latency >= 0) dln_report::measure(label, real'(latency));
  endtask

  // No lane counted an error and every beat was taken
  task check_clean_lanes(bit gaps_allowed = 0);
    bit [31:0] value;
    for (int e = 0; e < env.n_elem; e++) begin
      env.read_reg(env.lane_reg(REG_UNDERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("UNDERRUNS[%0d]", e));
      env.read_reg(env.lane_reg(REG_OVERRUNS, e), value);
      dln_report::check_eq(value, 0, $sformatf("OVERRUNS[%0d]", e));
      if (!gaps_allowed) begin
        env.read_reg(env.lane_reg(REG_GAPS, e), value);
        dln_report::check_eq(value, 0, $sformatf("GAPS[%0d]", e));
      end
    end
    dln_report::check_eq(env.lanes.refused_total(), 0, "beats refused by the lanes");
  endtask

  // Beats refused by each lane against the model's alignment search, then clear both counts
  task check_refused(string label);
    for (int e = 0; e < env.n_elem; e++) begin
      dln_report::check_eq(env.lanes.refused[e], env.model.refused_beats[e], $sformatf(
                           "%s: beats refused by lane %0d", label, e));
      env.model.refused_beats[e] = 0;
    end
    env.lanes.clear_refused();
  endtask

  // Read a commit register and compare it with the model in the cycle the read completes
  task expect_commit_reg(bit [11:0] addr, string what);
    bit [31:0] value;
    env.read_reg(addr, value);
    dln_report::check_eq(value, env.model.register_view(addr, longint'(env.apb.done_cycle)), what);
  endtask

  task expect_commit_regs(string what);
    expect_commit_reg(REG_PENDING, {what, ": PENDING"});
    expect_commit_reg(REG_EPOCH_USER, {what, ": EPOCH_USER"});
    expect_commit_reg(REG_EPOCH_OTHER, {what, ": EPOCH_OTHER"});
    expect_commit_reg(REG_MASK_ACTIVE, {what, ": MASK_ACTIVE"});
  endtask

  // Cycles from the call of a register read to its completion, and the number of switch
  // checks so far, which picks the edge that the next one reads on the exact cycle
  longint read_latency = -1;
  int switch_checks = 0;

  // Start a read of a commit register so that it completes in a given cycle, or as early after
  // it as the port allows, and check it against the model; returns the completion cycle
  task expect_commit_reg_at(bit [11:0] addr, longint done_cycle, string what,
                            output longint done);
    longint call_cycle;
    bit [31:0] value;
    while (longint'(env.cycle()) < done_cycle - read_latency) @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    env.read_reg(addr, value);
    done = longint'(env.apb.done_cycle);
    read_latency = done - call_cycle;
    dln_report::check_eq(value, env.model.register_view(addr, done), $sformatf(
                         "%s: 0x%03h read in cycle %0d", what, addr, done));
  endtask

  task wait_until_cycle(longint target);
    while (longint'(env.cycle()) < target) @(posedge env.sys.clk);
  endtask

  // Wait until every entry that names one of the targets has retired
  task wait_settled(bit [31:0] targets);
    longint first;
    longint settled;
    env.model.switch_window(targets, first, settled);
    wait_until_cycle(settled);
  endtask

  // Check the commit registers before the switch of the entries naming the targets, then read
  // every register that the switch changes from the cycle it must show the change, and all of
  // them once the entries have retired. One edge per call, in turn, is read on the exact cycle:
  // in the cycle before it on odd calls and in its first cycle on even calls.
  task check_switch(bit [31:0] targets, string what);
    bit [11:0] addrs[$];
    longint cycles[$];
    longint first;
    longint settled;
    longint done;
    int probe = -1;
    bit probe_before;
    env.model.switch_edges(targets, addrs, cycles);
    env.model.switch_window(targets, first, settled);
    if (!dln_report::check(
            first != TIME_NONE, $sformatf("%s: no entry pending for targets 0x%03h", what, targets)
        ))
      return;
    if (read_latency < 0) expect_commit_reg_at(REG_PENDING, 0, {what, ", first read"}, done);
    if (longint'(env.cycle()) <= first - 24) begin
      wait_until_cycle(first - 24);
      expect_commit_regs({what, ", before the switch"});
    end

    // Pick the edge for the exact read among those still ahead
    probe_before = switch_checks % 2;
    for (int n = 0; n < addrs.size() && probe < 0; n++) begin
      int i = (switch_checks / 2 + n) % addrs.size();
      if (cycles[i] - probe_before > longint'(env.cycle()) + read_latency) probe = i;
    end
    switch_checks++;
    if (probe >= 0) begin
      longint target = cycles[probe] - probe_before;
      string side = probe_before ? "the cycle before the switch" : "the first cycle of the switch";
      expect_commit_reg_at(addrs[probe], target, {what, ", ", side}, done);
      void'(dln_report::check(
          done == target, $sformatf(
          "%s: read of 0x%03h completed in cycle %0d, not %0d", what, addrs[probe], done, target)
      ));
      dln_report::note($sformatf(
                       "%s: 0x%03h read in cycle %0d, %s in %0d", what, addrs[probe], done, side,
                       cycles[probe]));
    end else begin
      dln_report::note($sformatf("%s: every switch edge already passed", what));
    end

    // Read every changed register from its edge on
    for (int i = 0; i < addrs.size(); i++) begin
      if (i == probe) continue;
      expect_commit_reg_at(addrs[i], cycles[i], {what, ", on the switch"}, done);
    end
    wait_until_cycle(settled);
    expect_commit_regs({what, ", after the switch"});
    dln_report::note($sformatf("%s: switch shows from cycle %0d to %0d", what, first, settled));
  endtask

  task read_out_drop(int beam, output int count);
    bit [31:0] value;
    env.read_reg(REG_OUT_DROP + 12'(4 * beam), value);
    count = int'(value);
  endtask
endclass
