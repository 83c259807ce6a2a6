// Cycle in which SOLVER_STATUS.FAULT clears after each kind of restart

class adp_fault_clear extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint BURST_ROUNDS = 110;
  localparam longint QUIET_ROUNDS = 8;
  localparam longint FIRST_BURST_ROUND = 8;
  localparam longint SECOND_BURST_ROUND = 142;
  localparam longint RESET_CLEAR_CYCLES = 2;
  localparam longint HISTORY = 240;
  localparam int BURST_AUX = 0;
  localparam int BURST_SUBBAND = 7;

  // Below full scale on every element, beamformer output and snapshot (see adp_fault), and
  // past the largest R word after about 80 updates at LAMBDA_SHIFT 12
  localparam real BURST_AMPLITUDE = 30000.0;

  // One status read: beam, setup and completion cycles, value
  typedef struct {
    int beam;
    longint setup_cycle;
    longint done_cycle;
    bit [31:0] value;
  } status_read_t;

  status_read_t reads[$];
  longint enable_time;

  virtual function string name();
    return "adp_fault_clear";
  endfunction

  // Read SOLVER_STATUS of a beam and keep the read
  task read_solver(int beam, output bit [31:0] value);
    status_read_t entry;
    env.read_reg(REG_SOLVER_STATUS + 12'(4 * beam), value);
    entry.beam = beam;
    entry.setup_cycle = longint'(env.apb.setup_cycle);
    entry.done_cycle = longint'(env.apb.done_cycle);
    entry.value = value;
    reads.push_back(entry);
  endtask

  // Read every beam's status back to back until a cycle
  task poll_all(longint until_cycle);
    bit [31:0] value;
    while (longint'(env.cycle()) < until_cycle)
      for (int b = 0; b < env.n_user; b++) read_solver(b, value);
  endtask

  // Cycle in which a beam presented the beat of a sample time, -1 if it has not
  function longint present_of(int beam, longint sample_time);
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      if (sample_time >= block.tag && sample_time < block.tag + BLOCK_LEN)
        return longint'(block.present_cycle[sample_time-block.tag]);
    end
    return -1;
  endfunction

  // Every beam must show FAULT now
  task expect_faults(string when, bit [31:0] beams);
    bit [31:0] value;
    for (int b = 0; b < env.n_user; b++) begin
      if (!beams[b]) continue;
      read_solver(b, value);
      dln_report::check_eq(value[STATUS_FAULT], 1, $sformatf("SOLVER_STATUS[%0d].FAULT %s", b, when
                           ));
    end
  endtask

  // Check a beam's FAULT reads against a window: set in every read that completed by
  // set_until, clear in every read set up from clear_from on, and cleared once only
  function void check_clear(string what, int beam, longint first_cycle, longint set_until,
                            longint clear_from, longint last_cycle, longint origin);
    longint cleared = -1;
    int seen = 0;
    foreach (reads[i]) begin
      status_read_t entry = reads[i];
      if (entry.beam != beam || entry.done_cycle < first_cycle || entry.done_cycle > last_cycle)
        continue;
      seen++;
      if (entry.done_cycle <= set_until && !entry.value[STATUS_FAULT])
        dln_report::error($sformatf(
                          "%s: SOLVER_STATUS[%0d].FAULT clear in the read done in cycle %0d, %0d cycles after the origin, before its window",
                          what,
                          beam,
                          entry.done_cycle,
                          entry.done_cycle - origin
                          ));
      if (entry.setup_cycle >= clear_from && entry.value[STATUS_FAULT])
        dln_report::error($sformatf(
                          "%s: SOLVER_STATUS[%0d].FAULT still set in the read set up in cycle %0d, %0d cycles after the origin",
                          what,
                          beam,
                          entry.setup_cycle,
                          entry.setup_cycle - origin
                          ));
      if (!entry.value[STATUS_FAULT] && cleared < 0) cleared = entry.done_cycle;
      if (entry.value[STATUS_FAULT] && cleared >= 0)
        dln_report::error($sformatf(
                          "%s: SOLVER_STATUS[%0d].FAULT set again in cycle %0d after it cleared in %0d",
                          what,
                          beam,
                          entry.done_cycle,
                          cleared
                          ));
      dln_report::checks++;
    end
    void'(dln_report::check(
        seen > 10, $sformatf("%s: only %0d reads of beam %0d", what, seen, beam)
    ));
    void'(dln_report::check(
        cleared >= 0, $sformatf("%s: SOLVER_STATUS[%0d].FAULT never cleared", what, beam)
    ));
    dln_report::note($sformatf(
                     "%s: beam %0d FAULT first read clear %0d cycles after the origin, window %0d to %0d",
                     what,
                     beam,
                     cleared - origin,
                     set_until - origin,
                     clear_from - origin
                     ));
    if (cleared >= 0)
      dln_report::measure($sformatf("%s_clear_cycles_b%0d", what, beam), real'(cleared - origin));
  endfunction

  // A beam that no request restarted keeps its FAULT value over a span of reads
  function void check_steady(string what, int beam, bit fault, longint first_cycle,
                             longint last_cycle);
    int seen = 0;
    foreach (reads[i]) begin
      status_read_t entry = reads[i];
      if (entry.beam != beam || entry.done_cycle < first_cycle || entry.done_cycle > last_cycle)
        continue;
      seen++;
      dln_report::check_eq(
          entry.value[STATUS_FAULT], fault, $sformatf(
          "%s: SOLVER_STATUS[%0d].FAULT in the read done in cycle %0d", what, beam, entry.done_cycle
          ));
    end
    void'(dln_report::check(seen > 0, $sformatf("%s: no read of beam %0d", what, beam)));
  endfunction

  // Adapt reset of beam 0: FAULT clear in the first read after the write, and it stays clear
  task clear_by_reset();
    bit [31:0] value;
    longint done_time;
    longint write_done;
    longint origin;
    read_solver(0, value);
    dln_report::check_eq(value[STATUS_FAULT], 1, "SOLVER_STATUS[0].FAULT before the adapt reset");
    adapt(0, 1, 1, lambda_shift, input_shift, aux_sel[0], done_time);
    write_done = longint'(env.apb.done_cycle);
    read_solver(0, value);
    dln_report::note($sformatf(
                     "adapt reset: ADAPT_CTRL write done in cycle %0d, status read set up %0d cycles later",
                     write_done,
                     longint'(env.apb.setup_cycle) - write_done
                     ));
    void'(dln_report::check(
        longint'(env.apb.setup_cycle) <= write_done + RESET_CLEAR_CYCLES,
        $sformatf(
            "adapt reset: status read set up %0d cycles after the write",
            longint'(env.apb.setup_cycle) - write_done)
    ));
    dln_report::check_eq(value[STATUS_FAULT], 0, $sformatf(
                         "SOLVER_STATUS[0].FAULT in the read set up %0d cycles after the adapt reset",
                         longint'(env.apb.setup_cycle) - write_done
                         ));
    dln_report::check_eq(value[STATUS_WAITING], 1,
                         "SOLVER_STATUS[0].WAITING right after the adapt reset");

    // Nothing sounds, so no update can fault the beam again
    origin = write_done;
    poll_all(write_done + 4 * ROUND);
    check_clear("adapt_reset", 0, origin - 64, origin, origin + RESET_CLEAR_CYCLES,
                longint'(env.cycle()), origin);
    for (int b = 1; b < env.n_user; b++)
      check_steady("adapt reset of beam 0", b, 1, origin, longint'(env.cycle()));
  endtask

  // Auxiliary commit whose AUX_CHANGED meets only beam 1's selection: FAULT clears when the
  // switching frame leaves the beamformer, which is before beat T + 15 leaves the block by
  // the 15 frames of synthesis history, and not before frame T has entered
  task clear_by_aux_switch(output longint switch_time);
    bit [31:0] value;
    longint origin;
    longint set_until;
    longint clear_from;
    longint first_cycle;
    longint present;
    for (int a = 0; a < env.n_aux; a++) load_blocking(a, aux_u[a], aux_v[a], user_u, user_v, 0);
    read_solver(1, value);
    dln_report::check_eq(value[STATUS_FAULT], 1,
                         "SOLVER_STATUS[1].FAULT before the auxiliary switch");
    first_cycle = longint'(env.cycle());
    switch_time = env.commit_time(1024);
    commit_changed(32'd1 << TGT_AUX, 32'd1 << 2, switch_time, 8'd2);
    poll_all(env.model.cycle_of(switch_time) + 1200);
    env.wait_time(switch_time + 720);
    origin  = env.model.cycle_of(switch_time);
    present = present_of(1, switch_time + 15);
    void'(dln_report::check(present >= 0, "beam 1 never presented beat T + 15 of the switch"));
    set_until  = env.model.cycle_of(switch_time + 15);
    clear_from = present - HISTORY;
    dln_report::note($sformatf(
                     "auxiliary switch at %0d: beat T + 15 presented %0d cycles after T was popped",
                     switch_time,
                     present - origin
                     ));
    check_clear("aux_switch", 1, first_cycle, set_until, clear_from, longint'(env.cycle()), origin);
    check_steady("auxiliary switch", 0, 0, first_cycle, longint'(env.cycle()));
    for (int b = 2; b < env.n_user; b++)
      check_steady("auxiliary switch", b, 1, first_cycle, longint'(env.cycle()));
    expect_reg(REG_SOLVER_STATUS + 12'(4), 32'd1 << STATUS_WAITING,
               "SOLVER_STATUS[1] after the auxiliary switch");
  endtask

  // Calibration commit: every beam restarts between one and three rounds after the restart
  // frame (tag T + 240) has left the beamformer, and FAULT clears then
  task clear_by_calibration();
    longint cal_time;
    longint origin;
    longint first_cycle = longint'(env.cycle());
    cal_time = env.commit_time(1024);
    env.commit_ok(32'd1 << TGT_CAL, cal_time, 8'd3);
    origin = env.model.cycle_of(cal_time + HISTORY);
    poll_all(origin + 4 * ROUND + 600);
    env.wait_time(cal_time + HISTORY + 720);
    for (int b = 0; b < env.n_user; b++) begin
      longint present = present_of(b, cal_time + HISTORY + 15);
      void'(dln_report::check(
          present >= 0, $sformatf("beam %0d never presented the last beat of the restart frame", b)
      ));
      check_clear("calibration", b, first_cycle, env.model.cycle_of(cal_time + HISTORY + 15
                  ) + ROUND, present - HISTORY + 3 * ROUND, longint'(env.cycle()), origin);
      expect_reg(REG_SOLVER_STATUS + 12'(4 * b), 32'd1 << STATUS_WAITING, $sformatf(
                 "SOLVER_STATUS[%0d] after the calibration restart", b));
    end
  endtask

  virtual task run();
    longint first_burst = sync_time + ENABLE_AFTER + FIRST_BURST_ROUND * ROUND;
    longint second_burst = sync_time + ENABLE_AFTER + SECOND_BURST_ROUND * ROUND;
    longint end_limit = second_burst + (BURST_ROUNDS + QUIET_ROUNDS + 16) * ROUND;
    longint reset_time[MAX_USER];
    longint switch_time;
    int burst;

    wall_start = clock_seconds();
    raise_cycle_limit(longint'(end_limit - sync_time) + 40000);
    lambda_shift = 12;
    enable_time  = sync_time + ENABLE_AFTER;

    // Each beam selects auxiliary beam 0, on whose direction the burst sounds, and one of its own
    default_layout();
    for (int b = 0; b < env.n_user; b++) aux_sel[b] = 32'h1 | (32'd1 << (b + 1));

    // Users, then a CW at the centre of one subband on auxiliary beam 0's direction in two bursts
    new_scene(29);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    burst = add_cw(aux_u[BURST_AUX], aux_v[BURST_AUX], BURST_AMPLITUDE, BURST_SUBBAND * 14.4e6);
    void'(add_cw(aux_u[BURST_AUX], aux_v[BURST_AUX], BURST_AMPLITUDE, BURST_SUBBAND * 14.4e6));
    scene.prepare();
    scene.gate(burst, link_index(first_burst), link_index(first_burst + BURST_ROUNDS * ROUND) - 1);
    scene.gate(burst + 1, link_index(second_burst), link_index(second_burst + BURST_ROUNDS * ROUND
               ) - 1);
    fill_scene(link_index(end_limit) + 4000, enable_time, 0);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples, bursts included");

    // Adapt every beam on its own selection through the first burst
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);
    env.wait_time(enable_time);
    begin_selected(reset_time);
    watch_until(first_burst + (BURST_ROUNDS + QUIET_ROUNDS) * ROUND);
    expect_faults("after the first burst", env.all_user_targets());

    // Clear beam 0 by an adapt reset and beam 1 by an auxiliary switch
    dln_report::note("adp_fault_clear: adapt reset of beam 0");
    clear_by_reset();
    dln_report::note("adp_fault_clear: auxiliary switch restarting beam 1");
    clear_by_aux_switch(switch_time);
    void'(dln_report::check(
        env.time_now() < second_burst - 2 * ROUND,
        $sformatf(
            "the auxiliary switch ran into the second burst at %0d", second_burst)
    ));

    // Fault beams 0 and 1 again, then clear every beam by a calibration commit
    watch_until(second_burst + (BURST_ROUNDS + QUIET_ROUNDS) * ROUND);
    expect_faults("after the second burst", env.all_user_targets());
    dln_report::note("adp_fault_clear: calibration commit restarting every beam");
    clear_by_calibration();
    check_delivery(env.horizon());
    report_run_time();
  endtask
endclass

`DLN_TEST(adp_fault_clear)
