// First blocks of every timeline, and every valid sample delivered or counted

class dp_timeline_start extends dp_base;
  localparam longint SECOND_SYNC = 75110960;
  localparam longint THIRD_SYNC = 136594832;
  localparam int START_SAMPLES = 240;
  localparam int RUN_CYCLES = 4000;

  int elem;
  longint latency = -1;
  longint drop_cycles[$];
  int timed_drops[MAX_USER];

  // Element sample as the lane sent it, zero before SYNC_TIME and from the pulse on
  function bit [31:0] input_sample(int generation, longint sample_time);
    int index = env.model.timeline_index(generation);
    dln_timeline_t timeline = env.model.timelines[index];
    longint link = timeline.mark_index[elem] + (sample_time - timeline.sync_time);
    if (sample_time < timeline.sync_time || sample_time >= timeline.end_time) return 0;
    if (!env.lanes.accepted(elem, link)) return 0;
    return env.lanes.samples[elem][link];
  endfunction

  // Last sample time of a timeline's valid frames; up to the horizon for the running one
  function longint valid_end(int index, longint horizon);
    dln_timeline_t timeline = env.model.timelines[index];
    if (timeline.end_time == TIME_NONE) return horizon | 15;
    return (timeline.end_time | 15);
  endfunction

  // Realign on marks a given number of cycles after the pulse
  task realign(longint new_sync_time, int mark_delay, int phase);
    bit [31:0] status;
    env.set_sync_time(new_sync_time);
    env.lanes.mark_all(int'(env.lanes.link_time) + mark_delay);
    env.pulse_sync(phase);
    env.wait_running();
    env.wait_cycles(4);
    env.read_reg(REG_STATUS, status);
    dln_report::check_eq(status[STATUS_RUNNING], 1, "STATUS.RUNNING after the release");
    dln_report::check_eq(status[7:4], 4'(env.model.gen), "STATUS.GEN after the release");
    check_time();
  endtask

  // Start a read of OUT_DROP[0] so that it completes in a given cycle
  task read_drop_at(longint done_cycle, string what, output int count);
    bit [31:0] value;
    while (longint'(env.cycle()) < done_cycle - read_latency) @(posedge env.sys.clk);
    env.read_reg(REG_OUT_DROP, value);
    count = int'(value);
    timed_drops[0] += count;
    dln_report::check_eq(env.apb.done_cycle, done_cycle, $sformatf(
                         "%s: cycle of the OUT_DROP read", what));
  endtask

  // The blocks dropped at the end of the timeline that the last pulse closed count in the cycle
  // before the first beat of each would have been presented. That beat follows slot 0 of the
  // block's newest frame, the 15th after it in arrival order. Frames after the pulse keep the
  // closed timeline's grid until the release cuts the frame in progress, and then run on the
  // new timeline's grid. A newest frame cut after n samples moves the count 15 - n cycles
  // earlier.
  task time_end_drops();
    dln_expected_block_t expected[$];
    int index = env.model.timelines.size() - 2;
    dln_timeline_t timeline = env.model.timelines[index];
    int lane = timeline.last_lane;
    dln_timeline_t next;
    longint next_start;
    longint old_frames;
    longint lowest;
    longint highest;
    longint call_cycle;
    bit [31:0] value;
    int count;

    env.beam_latency(0, timeline.gen, lowest, highest);
    dln_report::check_eq(lowest, highest, "latency of beam 0 before the pulse");
    latency = highest;
    env.model.expected_blocks(env.horizon(), expected);
    next = env.model.timelines[index+1];
    next_start = longint'(env.lanes.present_cycle(next.last_lane, next.mark_index[next.last_lane]));
    drop_cycles.delete();
    foreach (expected[i]) begin
      longint start;
      longint newest;
      longint cut;
      if (expected[i].gen != timeline.gen || expected[i].kind != BLOCK_END_DROP) continue;
      start = longint'(env.lanes.present_cycle(
                       lane, timeline.mark_index[lane] + (expected[i].tag - timeline.sync_time)));

      // Count the closed grid's frames that start before the release, the last one cut short
      old_frames = (next_start - start + 15) / 16 - 1;
      cut = next_start - (start + 16 * old_frames);
      if (old_frames > 15 || (old_frames == 15 && cut == 16)) begin
        newest = start + 240;
        drop_cycles.push_back(newest - 240 + latency - 1);
      end else if (old_frames == 15) begin
        newest = start + 240;
        drop_cycles.push_back(newest - 240 + latency - 1 - (15 - cut));
      end else begin
        newest = next_start + 16 * (14 - old_frames);
        drop_cycles.push_back(newest - 240 + latency - 1);
      end
    end
    dln_report::note($sformatf(
                     "dp_timeline_start: %0d end drops, latency %0d, from cycle %0d",
                     drop_cycles.size(),
                     latency,
                     drop_cycles.size() > 0 ? drop_cycles[0] : -1
                     ));
    if (!dln_report::check(drop_cycles.size() > 0, "the short realignment drops no block")) return;

    // Measure the read latency, then bracket every count with a read that must not see it and
    // one three cycles later that must. Reads complete at least three cycles apart, so the pair
    // moves by one cycle from drop to drop and three drops in a row pin the cycle exactly.
    call_cycle = longint'(env.cycle());
    env.read_reg(REG_OUT_DROP, value);
    read_latency = longint'(env.apb.done_cycle) - call_cycle;
    timed_drops[0] += int'(value);
    void'(dln_report::check(
        longint'(env.cycle()) + read_latency + 2 < drop_cycles[0],
        $sformatf(
            "first end drop in cycle %0d, too close to time", drop_cycles[0])
    ));
    foreach (drop_cycles[k]) begin
      longint read_cycle = drop_cycles[k] - k % 3;
      string what = $sformatf(
          "end drop %0d of %0d, due in cycle %0d", k + 1, drop_cycles.size(), drop_cycles[k]
      );
      read_drop_at(read_cycle, what, count);
      dln_report::check_eq(count, 0, $sformatf("%s: OUT_DROP[0] read in cycle %0d", what, read_cycle
                           ));
      read_drop_at(read_cycle + 3, what, count);
      dln_report::check_eq(count, 1, $sformatf(
                           "%s: OUT_DROP[0] read in cycle %0d", what, read_cycle + 3));
    end
  endtask

  // Per beam, delivered samples are those of the valid frames less 16 for every counted drop,
  // the drops are the last blocks of a timeline, and the first block of each has DISC
  task check_counts();
    longint horizon = env.horizon();
    for (int b = 0; b < env.n_user; b++) begin
      longint valid_samples = 0;
      longint delivered = 0;
      int counted;
      read_out_drop(b, counted);
      counted += timed_drops[b];
      for (int i = 0; i < env.model.timelines.size(); i++) begin
        dln_timeline_t timeline = env.model.timelines[i];
        longint first = timeline.sync_time;
        longint last = valid_end(i, horizon);
        longint expected_tag = first;
        int blocks = 0;
        int disc = 0;
        valid_samples += last + 1 - first;
        foreach (env.beams.blocks[b][j]) begin
          dln_block_t block = env.beams.blocks[b][j];
          if (longint'(block.tag) < first || longint'(block.tag) > last) continue;
          if (longint'(block.tag) != expected_tag)
            dln_report::error($sformatf(
                              "beam %0d timeline %0d: block %0d follows %0d",
                              b,
                              timeline.gen,
                              block.tag,
                              expected_tag - 16
                              ));
          expected_tag = block.tag + 16;
          blocks++;
          disc += block.disc;
          if (block.disc && block.tag != first)
            dln_report::error($sformatf(
                              "beam %0d block %0d has DISC inside its timeline", b, block.tag));
        end
        delivered += 16 * blocks;
        dln_report::note($sformatf(
                         "beam %0d timeline %0d: tags %0d to %0d, %0d blocks, first %0s, last %0d",
                         b,
                         timeline.gen,
                         first,
                         last,
                         blocks,
                         (blocks > 0 && expected_tag - 16 * blocks == first) ? "at SYNC_TIME" :
                                                                                 "later",
                         expected_tag - 16
                         ));
        dln_report::check_eq(disc, 1, $sformatf(
                             "beam %0d timeline %0d: blocks with DISC", b, timeline.gen));
        void'(dln_report::check(
            (last + 1 - expected_tag) / 16 <= 15,
            $sformatf(
                "beam %0d timeline %0d: %0d blocks missing at the end",
                b,
                timeline.gen,
                (last + 1 - expected_tag) / 16)
        ));
        if (i < env.model.timelines.size() - 1) continue;
        dln_report::check_eq(expected_tag, last + 1, $sformatf(
                             "beam %0d: next tag of the running timeline", b));
      end
      dln_report::note($sformatf(
                       "beam %0d: %0d valid samples, %0d delivered, OUT_DROP %0d",
                       b,
                       valid_samples,
                       delivered,
                       counted
                       ));
      dln_report::check_eq(valid_samples - delivered, 16 * counted, $sformatf(
                           "beam %0d: missing samples against 16 x OUT_DROP", b));
    end
  endtask

  // Beam 0 against the element input over the first 240 samples of a timeline and over the
  // whole timeline up to the pulse
  task check_accuracy(int index, longint from_time, string label, bit with_start = 1);
    dln_timeline_t timeline = env.model.timelines[index];
    longint last = (timeline.end_time == TIME_NONE) ? (env.horizon() | 15) : timeline.end_time - 2;
    real error_power[2] = '{0.0, 0.0};
    real signal_power[2] = '{0.0, 0.0};
    int samples[2] = '{0, 0};
    foreach (env.beams.blocks[0][i]) begin
      dln_block_t block = env.beams.blocks[0][i];
      for (int s = 0; s < BLOCK_LEN; s++) begin
        longint sample_time = longint'(block.tag) + s;
        bit [31:0] x;
        real error;
        int part;
        if (sample_time < from_time || sample_time > last) continue;
        x = input_sample(timeline.gen, sample_time);
        error = real'(cpx_re(block.data[s]) - cpx_re(x)) ** 2 +
            real'(cpx_im(block.data[s]) - cpx_im(x)) ** 2;
        for (part = 0; part < 2; part++) begin
          if (part == 0 && sample_time >= timeline.sync_time + START_SAMPLES) continue;
          error_power[part] += error;
          signal_power[part] += real'(cpx_re(x)) ** 2 + real'(cpx_im(x)) ** 2;
          samples[part]++;
        end
      end
    end
    for (int part = 0; part < 2; part++) begin
      string span = part == 0 ? "first 240 samples" : "whole timeline";
      real db = (signal_power[part] > 0.0) ? 10.0 * $log10(
          (error_power[part] + 1.0e-9) / signal_power[part]
      ) : 0.0;
      if (part == 0 && !with_start) continue;
      dln_report::note(
          $sformatf("%s: beam 0 %s, %0d samples, error %0.1f dB", label, span, samples[part], db));
      if (part == 0)
        dln_report::check_eq(samples[part], START_SAMPLES, $sformatf(
                             "%s: beam 0 samples compared over the %s", label, span));
      else
        void'(dln_report::check(
            samples[part] >= 1000,
            $sformatf(
                "%s: beam 0 compared only %0d samples", label, samples[part])
        ));
      void'(dln_report::check(
          signal_power[part] > 0.0 && db <= -60.0,
          $sformatf(
              "%s: beam 0 error %0.1f dB over the %s", label, db, span)
      ));
      if (part == 0) dln_report::measure($sformatf("%s_start_error_db", label), db);
    end
  endtask

  // Zero samples from beam 0 before its first commit
  function void check_zero_start(longint last);
    int samples = 0;
    int nonzero = 0;
    foreach (env.beams.blocks[0][i]) begin
      dln_block_t block = env.beams.blocks[0][i];
      if (block.tag < sync_time || block.tag + 15 > last) continue;
      for (int s = 0; s < BLOCK_LEN; s++) begin
        samples++;
        if (block.data[s] != 0) nonzero++;
      end
    end
    dln_report::check_eq(samples, last + 1 - sync_time, "beam 0 samples before the first commit");
    dln_report::check_eq(nonzero, 0, "non-zero samples of beam 0 before the first commit");
  endfunction

  virtual task run();
    longint switch_time;
    real worst_db;
    longint latencies[3];

    dln_report::note("dp_timeline_start: bring-up at SYNC_TIME 4703488");
    elem = 5 % env.n_elem;
    sync_time = 4703488;
    bring_up(3 * RUN_CYCLES + 6000);
    env.load_pass_through(0, elem);
    all_ready();
    align();
    switch_time = env.commit_time(512);
    env.commit_ok(32'h1, switch_time, 8'd1);

    // Re-sync with a long realignment, whose fill frames complete every block
    env.wait_cycles(RUN_CYCLES);
    dln_report::note("dp_timeline_start: re-sync to 75110960");
    realign(SECOND_SYNC, 400, 8);

    // Re-sync with a short realignment, which drops the last blocks of the second timeline
    env.wait_cycles(RUN_CYCLES);
    dln_report::note("dp_timeline_start: re-sync to 136594832");
    realign(THIRD_SYNC, 40, 0);
    time_end_drops();
    env.wait_cycles(RUN_CYCLES);
    env.wait_cycles(800);

    // Every block against the model, with no loss the modem could cause
    dln_report::note("dp_timeline_start: blocks against the model");
    check_outputs("timeline_start_error_db", worst_db);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      env.check_beam(b, env.horizon(), result);
      dln_report::check_eq(result.skid_drops, 0, $sformatf("skid drops of beam %0d", b));
      if (b == 0) dln_report::check_eq(result.end_drops, drop_cycles.size(), "end drops of beam 0");
    end

    // Counts, DISC and data from the lane stimulus
    dln_report::note("dp_timeline_start: counts and data against the stimulus");
    check_counts();
    check_zero_start(switch_time - 240 - 1);
    check_accuracy(0, switch_time, "timeline1", 1'b0);
    check_accuracy(1, SECOND_SYNC, "timeline2");
    check_accuracy(2, THIRD_SYNC, "timeline3");
    for (int g = 1; g <= 3; g++)
      check_latency(g, $sformatf("timeline_start_latency_gen%0d", g), latencies[g-1]);
    dln_report::check_eq(latencies[1], latencies[0], "latency of the second timeline");
    dln_report::check_eq(latencies[2], latencies[0], "latency of the third timeline");
    check_clean_lanes();
  endtask
endclass

`DLN_TEST(dp_timeline_start)
