// Modem stalls at the skid buffer's limit of 48 cycles

class dp_skid extends dp_base;
  // Latency of one delivered beat against the lane that released last
  function longint beat_latency(dln_block_t block, int s);
    dln_timeline_t timeline = env.model.timelines[env.model.timeline_index(env.model.gen)];
    int lane = timeline.last_lane;
    longint link = timeline.mark_index[lane] + (block.tag + s - timeline.sync_time);
    return longint'(block.present_cycle[s]) - longint'(env.lanes.present_cycle(lane, link));
  endfunction

  // Latency of every beat of a beam presented between two cycles
  function void latency_range(int beam, longint from_cycle, longint to_cycle, output longint lowest,
                              output longint highest);
    lowest  = 64'sh7FFF_FFFF_FFFF_FFFF;
    highest = -1;
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      for (int s = 0; s < BLOCK_LEN; s++) begin
        longint latency;
        if (longint'(block.present_cycle[s]) < from_cycle) continue;
        if (longint'(block.present_cycle[s]) > to_cycle) continue;
        latency = beat_latency(block, s);
        if (latency < lowest) lowest = latency;
        if (latency > highest) highest = latency;
      end
    end
  endfunction

  // Stall some beams for a number of cycles each, all starting in one cycle, and let the drops
  // settle
  task stall(int cycles[MAX_USER], string label, output longint started);
    dln_report::note($sformatf("dp_skid: %s", label));
    started = longint'(env.cycle()) + 1;
    for (int b = 0; b < env.n_user; b++) if (cycles[b] > 0) env.beams.stall_once(b, cycles[b]);
    env.wait_cycles(1000);
  endtask

  // Drops and latency after a stall: one block lost once a beam's stalls since its last drop
  // pass 48 cycles, and every other stall cycle kept as latency
  task expect_after(string label, longint started, int dropped[MAX_USER],
                    longint expected[MAX_USER]);
    for (int b = 0; b < env.n_user; b++) begin
      int counted;
      longint lowest;
      longint highest;
      read_out_drop(b, counted);
      dln_report::check_eq(counted, dropped[b], $sformatf("%s: OUT_DROP[%0d]", label, b));
      latency_range(b, started + 200, longint'(env.cycle()), lowest, highest);
      dln_report::note($sformatf(
                       "%s: beam %0d lost %0d blocks, latency %0d to %0d, expected %0d",
                       label,
                       b,
                       counted,
                       lowest,
                       highest,
                       expected[b]
                       ));
      dln_report::check_eq(lowest, expected[b], $sformatf("%s: lowest latency of beam %0d", label, b
                           ));
      dln_report::check_eq(highest, expected[b], $sformatf(
                           "%s: highest latency of beam %0d", label, b));
    end
  endtask

  virtual task run();
    int first[MAX_USER] = '{48, 49, 24, 30};
    int second[MAX_USER] = '{1, 0, 24, 19};
    int dropped[MAX_USER];
    longint expected[MAX_USER];
    int lost[MAX_USER];
    longint base;
    longint highest;
    longint started;
    longint switch_time;
    real worst_db;

    dln_report::note("dp_skid: bring-up");
    bring_up(mark_at + 6000);
    for (int b = 0; b < env.n_user; b++) selected[b] = (2 * b + 1) % env.n_elem;
    load_pass_through();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets(), switch_time, 8'd1);
    env.wait_cycles(1200);

    // Latency before any stall
    latency_range(0, 0, longint'(env.cycle()), base, highest);
    dln_report::check_eq(highest, base, "latency of beam 0 before the stalls");
    dln_report::measure("skid_latency_cycles", real'(base));

    // Stall 48 cycles on beam 0 and 49 on beam 1, then 24 and 30 on beams 2 and 3
    stall(first, "first stalls", started);
    for (int b = 0; b < env.n_user; b++) begin
      dropped[b] = (first[b] > 48) ? 1 : 0;
      lost[b] = dropped[b];
      expected[b] = base + first[b] - 16 * dropped[b];
    end
    expect_after("after the first stalls", started, dropped, expected);

    // One more cycle on beam 0 and 19 on beam 3 take them past 48 cycles since their last drop
    stall(second, "second stalls", started);
    for (int b = 0; b < env.n_user; b++) begin
      dropped[b] = (dropped[b] == 0 && first[b] + second[b] > 48) ? 1 : 0;
      lost[b] += dropped[b];
      expected[b] += second[b] - 16 * dropped[b];
    end
    expect_after("after the second stalls", started, dropped, expected);

    // Every delivered block against the model, and the lost ones counted
    env.wait_cycles(200);
    check_outputs("skid_error_db", worst_db);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      env.check_beam(b, env.horizon(), result);
      dln_report::check_eq(result.skid_drops, lost[b], $sformatf("blocks of beam %0d lost", b));
    end
  endtask
endclass

`DLN_TEST(dp_skid)
