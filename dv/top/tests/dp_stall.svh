// Random modem stalls: every sample delivered or its block counted as dropped

class dp_stall extends dp_base;
  virtual task run();
    longint switch_time;
    longint horizon;
    longint latency;
    bit [31:0] value;
    int span = 3000;
    int dropped_total = 0;

    dln_report::note("dp_stall: bring-up");
    bring_up(mark_at + span + 3000);
    for (int b = 0; b < env.n_user; b++) selected[b] = (3 * b + 1) % env.n_elem;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);

    // Beam 0 stays ready, beam 1 gets one stall that the skid buffer absorbs
    env.wait_time(switch_time + 400);
    dln_report::note("dp_stall: stalls on");
    env.beams.stall_once(1, 24);
    for (int b = 2; b < env.n_user; b++)
      env.beams.set_stalls(b, (b == 2) ? 90 : 60, (b == 2) ? 0 : 12);
    if (env.n_user == 2) env.beams.set_stalls(1, 85, 6);
    env.wait_cycles(span);

    // Drain with the modems ready
    dln_report::note("dp_stall: stalls off");
    all_ready();
    env.wait_cycles(1000);
    horizon = env.horizon();

    // Per beam: delivered blocks, drops and counters must agree
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      real db;
      int counted;
      env.check_beam(b, horizon, result);
      db = env.error_db(result);
      read_out_drop(b, counted);
      dln_report::note($sformatf(
                       "beam %0d: %0d delivered, %0d dropped in the skid buffer, OUT_DROP %0d, error %0.1f dB",
                       b,
                       result.delivered,
                       result.skid_drops,
                       counted,
                       db
                       ));
      dln_report::check_eq(counted, result.skid_drops + result.end_drops, $sformatf(
                           "OUT_DROP[%0d] against the missing blocks", b));
      void'(dln_report::check(db <= -60.0, $sformatf("beam %0d error %0.1f dB", b, db)));
      if (b == 0 || (b == 1 && env.n_user > 2))
        dln_report::check_eq(counted, 0, $sformatf("OUT_DROP[%0d] without lasting stalls", b));
      dln_report::measure($sformatf("stall_beam%0d_drops", b), real'(counted));
      dropped_total += counted;
      env.read_reg(REG_OUT_DROP + 12'(4 * b), value);
      dln_report::check_eq(value, 0, $sformatf("OUT_DROP[%0d] after the clearing read", b));
    end

    // Drops raise the sticky flag
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_OUT_DROP], dropped_total > 0, "IRQ_STATUS.OUT_DROP");
    void'(dln_report::check(dropped_total > 0, "the stall pattern never overflowed a skid buffer"));
    check_latency(env.model.gen, "stall_latency_cycles", latency, 1);
  endtask
endclass

`DLN_TEST(dp_stall)
