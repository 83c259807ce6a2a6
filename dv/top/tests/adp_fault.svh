// Solver overflow test

class adp_fault extends adp_restart_base;
  localparam longint ENABLE_AFTER = 4096;
  localparam longint BURST_AFTER_ROUNDS = 100;
  localparam longint BURST_ROUNDS = 110;
  localparam longint QUIET_ROUNDS = 40;
  localparam longint RECOVER_ROUNDS = 48;
  localparam longint WINDOW = 8192;
  localparam int BURST_AUX = 0;
  localparam int BURST_SUBBAND = 7;

  // A CW of this magnitude on an auxiliary beam's own direction stays below full scale at
  // every element, beamformer output and snapshot, so no snapshot is skipped. At LAMBDA_SHIFT
  // 12 the beam's R column grows as the magnitude times the square root of the updates, and
  // passes the largest R word (2^18 snapshot LSB) after about 80 updates.
  localparam real BURST_AMPLITUDE = 30000.0;

  virtual function string name();
    return "adp_fault";
  endfunction

  virtual task run();
    longint enable_time = sync_time + ENABLE_AFTER;
    longint burst_start = enable_time + BURST_AFTER_ROUNDS * ROUND;
    longint burst_end = burst_start + BURST_ROUNDS * ROUND;
    longint reset_at = burst_end + QUIET_ROUNDS * ROUND;
    longint end_limit = reset_at + (RECOVER_ROUNDS + 64 + 20) * ROUND;
    longint keep_from = burst_start - 40 * ROUND;
    longint reset_time[MAX_USER];
    longint again_time[MAX_USER];
    longint good[MAX_USER];
    longint last_good;
    int burst;
    int interferer_first;
    bit [31:0] value;

    wall_start = clock_seconds();
    raise_cycle_limit(600000);
    lambda_shift = 12;

    // Place users and interferers, and a CW on auxiliary beam 0's direction at the centre of
    // one subband that sounds only during the burst, with the interferers muted meanwhile
    default_layout();
    shared_layout();
    new_scene(13);
    for (int b = 0; b < env.n_user; b++) void'(add_user(user_u[b], user_v[b], user_offset[b]));
    interferer_first = source_count;
    add_interferers();
    burst = add_cw(aux_u[BURST_AUX], aux_v[BURST_AUX], BURST_AMPLITUDE, BURST_SUBBAND * 14.4e6);
    scene.prepare();
    scene.gate(burst, link_index(burst_start), link_index(burst_end) - 1);
    for (int s = interferer_first; s < burst; s++)
      scene.mute(s, link_index(burst_start), link_index(burst_end) - 1);
    for (int b = 0; b < env.n_user; b++) scene.track(b);
    fill_scene(link_index(end_limit) + 4000, keep_from, end_limit - keep_from);
    dln_report::check_eq(scene.clip_count, 0, "clipped element samples, burst included");

    // Converge with the fault interrupt enabled
    start_block();
    load_weight_set("adp_weights_0.txt", user_u, user_v);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);
    env.write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_SOLVER_FAULT);
    env.wait_time(enable_time);
    begin_selected(reset_time);
    converge_all(enable_time, 0, burst_start - 4 * ROUND, good, last_good);
    watch_until(burst_start - 512);
    check_clean_solver("before the burst");
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high before the burst"));

    // Watch the burst and the quiet rounds after it
    dln_report::note($sformatf("adp_fault: burst from %0d to %0d", burst_start, burst_end));
    clear_totals();
    watch_until(reset_at - 512);
    for (int b = 0; b < env.n_user; b++) check_fault(b, burst_start, reset_at - 512);
    for (int b = 0; b < env.n_user + env.n_aux; b++)
      dln_report::check_eq(comb_sat_total[b], 0, $sformatf("COMB_SAT[%0d] during the burst", b));
    dln_report::check_eq(irq_seen[IRQ_SOLVER_FAULT], 1, "IRQ_STATUS.SOLVER_FAULT after the burst");
    void'(dln_report::check(env.sys.irq === 1'b1, "irq_o low with SOLVER_FAULT enabled and set"));

    // Reset every beam, clear the interrupt and adapt again
    for (int b = 0; b < env.n_user; b++)
      adapt(b, 1, 1, lambda_shift, input_shift, aux_sel[b], again_time[b]);
    watch_until(again_time[env.n_user-1] + 3 * ROUND);
    for (int b = 0; b < env.n_user; b++) begin
      env.read_reg(REG_SOLVER_STATUS + 12'(4 * b), value);
      dln_report::check_eq(value[STATUS_FAULT], 0, $sformatf(
                           "SOLVER_STATUS[%0d].FAULT three rounds after the reset", b));
      meta($sformatf("again_time_b%0d", b), again_time[b]);
    end
    env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_SOLVER_FAULT);
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_SOLVER_FAULT], 0, "IRQ_STATUS.SOLVER_FAULT after clearing it");
    env.wait_cycles(2);
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high after the fault was cleared"));
    clear_totals();
    converge_all(again_time[env.n_user-1], RECOVER_ROUNDS,
                 again_time[env.n_user-1] + (RECOVER_ROUNDS + 64) * ROUND, good, last_good);
    watch_until(last_good + 2048 + 2 * WINDOW);
    env.wait_cycles(800);
    check_clean_solver("after the recovery reset");
    void'(dln_report::check(env.sys.irq === 1'b0, "irq_o high after the recovery"));
    check_delivery(env.horizon());
    report_run_time();

    // Hand the run to the float check
    meta("burst_start", burst_start);
    meta("burst_end", burst_end);
    meta("recover_time", reset_at);
    for (int b = 0; b < env.n_user; b++) meta($sformatf("post_start_b%0d", b), good[b] + 1024);
    dump_all(env.time_now() - 16);
  endtask

  // The burst must fault the beam without a skip or a saturation, and nothing may post after
  // the fault. A status read at time t reflects the state at most one watch step earlier.
  function void check_fault(int beam, longint burst_start, longint last);
    longint fault_seen;
    longint fault_last;
    longint times[$];
    event_span("faulted", beam, burst_start, last, fault_seen, fault_last);
    dln_report::measure($sformatf("adp_fault_faults_b%0d", beam), real'(faults_total[beam]));
    dln_report::measure($sformatf("adp_fault_skips_b%0d", beam), real'(skips_total[beam]));
    dln_report::check_eq(skips_total[beam], 0, $sformatf(
                         "SKIPS[%0d] during a burst that saturates nothing", beam));
    dln_report::check_eq(canc_sat_total[beam], 0, $sformatf("CANC_SAT[%0d] during the burst", beam
                         ));
    void'(dln_report::check(
        faults_total[beam] >= 1 && faults_total[beam] <= N_SUB,
        $sformatf(
            "FAULTS[%0d] counted %0d during the burst", beam, faults_total[beam])
    ));
    void'(dln_report::check(
        fault_seen >= 0, $sformatf("SOLVER_STATUS[%0d].FAULT never set by the burst", beam)
    ));
    if (fault_seen < 0) return;
    dln_report::measure($sformatf("adp_fault_rounds_to_fault_b%0d", beam),
                        real'(fault_seen - burst_start) / ROUND);
    void'(dln_report::check(
        last - fault_last < 1024,
        $sformatf(
            "SOLVER_STATUS[%0d].FAULT cleared at %0d without a reset", beam, fault_last)
    ));
    post_times(beam, fault_seen + 512, times);
    foreach (times[i]) begin
      if (times[i] > last) break;
      dln_report::error(
          $sformatf("beam %0d posted at %0d while faulted since %0d", beam, times[i], fault_seen));
    end
    meta($sformatf("fault_seen_b%0d", beam), fault_seen);
    meta($sformatf("burst_faulted_b%0d", beam), 1);
  endfunction
endclass

`DLN_TEST(adp_fault)
