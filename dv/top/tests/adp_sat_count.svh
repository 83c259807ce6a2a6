// Saturation and solver counters against counts from the specification

class adp_sat_count extends adp_base;
  localparam bit [11:0] REG_POWER_MAIN = 12'h1A0;
  localparam bit [11:0] REG_POWER_CANC = 12'h1A4;
  localparam int MAIN_ELEMS = 4;
  localparam int FLIP_FRAMES = 256;
  localparam int CLIP_FRAMES = 512;
  localparam int INPUT_SHIFT = 3;
  localparam int LAMBDA = 6;
  localparam real CLIP_GAIN = 1.9;

  // Keep every part this far from the clip level, so that the filter bank's error and the
  // solver's exact weight cannot change a verdict
  localparam real MARGIN = 512.0;

  // Canceller weights that every verdict must hold for. The power meter bounds the real ones.
  localparam real WEIGHT_LOW = 0.5;
  localparam real WEIGHT_HIGH = 1.5;

  // Every element carries the same tones, each on the centre of its subband, with phases in
  // units of pi
  int tone_subband[4] = '{0, 16, 5, 9};
  real tone_amplitude[4] = '{6000.0, 6000.0, 6000.0, 3000.0};
  real tone_phase[4] = '{0.0, 0.5, 1.0, 0.25};
  real proto_sum;
  int beam;

  virtual function string name();
    return "adp_sat_count";
  endfunction

  function int slot_of(int k);
    bit [3:0] low = 4'(k % 16);
    return int'({low[0], low[1], low[2], low[3]});
  endfunction

  // Subband value of MAIN_ELEMS identical elements under a flat weight gain
  function void tone_beam(int j, real gain, output real re, output real im);
    real angle = 3.141592653589793 * tone_phase[j];
    real scale = gain * MAIN_ELEMS * tone_amplitude[j] * proto_sum;
    re = scale * $cos(angle);
    im = scale * $sin(angle);
  endfunction

  static function real clip_part(real value);
    return (value > 32767.0) ? 32767.0 : ((value < -32768.0) ? -32768.0 : value);
  endfunction

  // 1 if a part clips, 0 if none does, -1 if the larger part lies inside the margin
  static function int clip_verdict(real re, real im);
    real top = (re < 0.0 ? -re : re) > (im < 0.0 ? -im : im) ? (re < 0.0 ? -re : re) :
        (im < 0.0 ? -im : im);
    if (top > 32767.0 + MARGIN) return 1;
    if (top < 32767.0 - MARGIN) return 0;
    return -1;
  endfunction

  // Cycles per frame in which either lane of the beam clips, at the beamformer or at the
  // canceller. Every other subband of the beam is zero.
  function int clip_cycles(real main_gain, bit canceller);
    bit [15:0] slots = '0;
    foreach (tone_subband[j]) begin
      int verdict[2];
      real weights[2] = '{WEIGHT_LOW, WEIGHT_HIGH};
      foreach (weights[w]) begin
        real main_re;
        real main_im;
        real aux_re;
        real aux_im;
        tone_beam(j, main_gain, main_re, main_im);
        tone_beam(j, 1.0, aux_re, aux_im);
        if (canceller)
          verdict[w] = clip_verdict(clip_part(main_re) - weights[w] * aux_re,
                                    clip_part(main_im) - weights[w] * aux_im);
        else verdict[w] = clip_verdict(main_re, main_im);
      end
      if (verdict[0] < 0 || verdict[1] < 0 || verdict[0] != verdict[1])
        dln_report::error($sformatf("tone in subband %0d lies inside the clip margin",
                                    tone_subband[j]));
      if (verdict[0] == 1) slots[slot_of(tone_subband[j])] = 1'b1;
    end
    return $countones(slots);
  endfunction

  // Fill every lane with the tones
  task fill_tones(int samples);
    dln_report::note($sformatf("%s: %0d tone samples per lane", name(), samples));
    env.lanes.resize(samples);
    for (int n = 0; n < samples; n++) begin
      real re = 0.0;
      real im = 0.0;
      foreach (tone_subband[j]) begin
        real angle = 2.0 * 3.141592653589793 * (real'(tone_subband[j] * (n % 32)) / 32.0 +
                                                 0.5 * tone_phase[j]);
        re += tone_amplitude[j] * $cos(angle);
        im += tone_amplitude[j] * $sin(angle);
      end
      for (int e = 0; e < env.n_elem; e++)
        env.lanes.samples[e][n] = cpx_pack(round_to_int(re), round_to_int(im));
    end
  endtask

  // Flat weight on a run of elements, zero elsewhere
  task load_run(bit user, int index, int first, real gain);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e >= first && e < first + MAIN_ELEMS) ? weight_q14(gain, 0.0) : 0;
    dln_env::flat_table(vector, words);
    if (user) env.load_user(index, words);
    else env.load_aux(index, words);
  endtask

  // Auxiliary beam 1 on elements 0 to 3 in subbands 0 and 16 only, which share a cycle
  task load_aux_clip(bit on);
    bit [31:0] words[N_SUB][MAX_ELEM];
    for (int k = 0; k < N_SUB; k++)
    for (int e = 0; e < MAX_ELEM; e++)
    words[k][e] = (on && k % 16 == 0 && e < MAIN_ELEMS) ? weight_q14(CLIP_GAIN, 0.0) : 0;
    env.load_aux(1, words);
  endtask

  // Clipping cycles per frame of auxiliary beam 1 under load_aux_clip
  function int aux_clip_cycles();
    bit [15:0] slots = '0;
    foreach (tone_subband[j]) begin
      real re;
      real im;
      int verdict;
      tone_beam(j, CLIP_GAIN, re, im);
      verdict = (tone_subband[j] % 16 == 0) ? clip_verdict(re, im) : 0;
      if (verdict < 0) dln_report::error("auxiliary tone inside the clip margin");
      if (verdict == 1) slots[slot_of(tone_subband[j])] = 1'b1;
    end
    return $countones(slots);
  endfunction

  task load_zero_user(int index);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = 0;
    dln_env::flat_table(vector, words);
    env.load_user(index, words);
  endtask

  // Switch the beam's weights at a frame (the first one far enough ahead for a negative
  // time) and wait until the commit has retired
  task switch_gain(real gain, inout longint switch_time, input byte unsigned epoch,
                   input int aux_clip = -1);
    bit [31:0] targets = 32'(1) << beam;
    load_run(1, beam, 0, gain);

    // Change only auxiliary beam 1, which the beam does not select, so that nothing restarts
    if (aux_clip >= 0) begin
      load_run(0, 0, MAIN_ELEMS, 1.0);
      load_aux_clip(aux_clip != 0);
      env.write_reg(REG_AUX_CHANGED, 32'h2);
      targets |= 32'd1 << TGT_AUX;
    end
    if (switch_time < 0) switch_time = env.commit_time(256);
    env.commit_ok(targets, switch_time, epoch);
    check_switch(targets, "gain switch");
  endtask

  task read_all(bit [11:0] base, int count, string what, bit [31:0] expected);
    for (int b = 0; b < count; b++)
      expect_reg(base + 12'(4 * b), expected, $sformatf("%s[%0d]", what, b));
  endtask

  task expect_irq_bits(bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value & mask, expected, {"IRQ_STATUS ", what});
  endtask

  virtual task run();
    longint reset_time;
    longint flip_time;
    longint clip_time;
    longint restore_time;
    longint first_read;
    bit [31:0] value;
    bit [31:0] main_power;
    bit [31:0] canc_power;
    bit [31:0] sat_bits = (32'd1 << IRQ_COMB_SAT) | (32'd1 << IRQ_CANC_SAT);
    int flip_cycles;
    int comb_cycles;
    int aux_cycles;
    int aux_sat;
    int quiet_cycles;
    real expected_power = 0.0;
    int waited;

    dln_report::note($sformatf("%s: CANC_SAT, COMB_SAT, SKIPS, POSTS and HELD counts", name()));
    if (!$test$plusargs("MAX_CYCLES=")) dln_report::cycle_limit = 520000;
    beam = env.n_user - 1;

    // The prototype is normalized to a sum of one
    proto_sum = 1.0;

    // Work out the counts the specification gives for each phase
    flip_cycles = clip_cycles(-1.0, 1);
    comb_cycles = clip_cycles(CLIP_GAIN, 0);
    aux_cycles = aux_clip_cycles();
    quiet_cycles = clip_cycles(1.0, 1) + clip_cycles(1.0, 0) + clip_cycles(CLIP_GAIN, 1) +
        clip_cycles(-1.0, 0);
    dln_report::note($sformatf(
                     "%s: beam %0d, clipping cycles per frame: canceller %0d with the main beam negated, beamformer %0d at gain %0.1f, %0d otherwise",
                     name(),
                     beam,
                     flip_cycles,
                     comb_cycles,
                     CLIP_GAIN,
                     quiet_cycles
                     ));
    dln_report::check_eq(flip_cycles, 2, "canceller clip cycles per frame of the stimulus");
    dln_report::check_eq(comb_cycles, 2, "beamformer clip cycles per frame of the stimulus");
    dln_report::check_eq(aux_cycles, 1, "auxiliary clip cycles per frame of the stimulus");
    dln_report::check_eq(quiet_cycles, 0, "clip cycles of the quiet settings");

    // Bring up with the main beam on elements 0 to 3 and auxiliary beam 0 on elements 4 to 7
    fill_tones(430000);
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    check_identity();
    env.set_sync_time(sync_time);
    for (int b = 0; b < env.n_user; b++) begin
      if (b == beam) load_run(1, b, 0, 1.0);
      else load_zero_user(b);
    end
    load_run(0, 0, MAIN_ELEMS, 1.0);
    align();
    commit_settled(env.all_user_targets() | (32'd1 << TGT_AUX), 8'd1);

    // Adapt on auxiliary beam 0 alone with a floor far above an empty subband's diagonal
    env.write_reg(REG_R_FLOOR, 200 * 256);
    adapt(beam, 1, 1, LAMBDA, INPUT_SHIFT, 32'h1, reset_time);
    env.wait_time(reset_time + 116 * ROUND);
    env.read_reg(REG_POSTS + 12'(4 * beam), value);
    env.read_reg(REG_HELD + 12'(4 * beam), value);
    waited = 0;
    value = 0;
    while (value == 0 && waited < 70) begin
      env.wait_cycles(ROUND);
      env.read_reg(REG_POSTS + 12'(4 * beam), value);
      waited++;
    end
    dln_report::check_eq(value, 1, "POSTS at the first post after the settling rounds");

    // The read before the wait may have fallen inside this post's window, so its HELD is partial
    env.read_reg(REG_HELD + 12'(4 * beam), value);
    dln_report::note($sformatf("%s: beam %0d posted at TIME %0d, %0d rounds after its reset, HELD %0d",
                               name(), beam, env.time_now(), (env.time_now() - reset_time) / ROUND,
                               value));

    // Clear every counter 16 rounds after the post, away from the post instants
    env.wait_cycles(16 * ROUND);
    first_read = longint'(env.cycle());
    expect_reg(REG_POSTS + 12'(4 * beam), 0, "POSTS 16 rounds after a post");
    expect_reg(REG_HELD + 12'(4 * beam), 0, "HELD 16 rounds after a post");
    for (int b = 0; b < env.n_user; b++) begin
      env.read_reg(REG_SKIPS + 12'(4 * b), value);
      env.read_reg(REG_CANC_SAT + 12'(4 * b), value);
    end
    for (int b = 0; b < env.n_user + env.n_aux; b++) env.read_reg(REG_COMB_SAT + 12'(4 * b), value);
    env.write_reg(REG_IRQ_STATUS, 32'h7FF);

    // Two post periods without saturation: two posts, the empty subbands held each time
    dln_report::note($sformatf("%s: two post periods without saturation", name()));
    while (longint'(env.cycle()) < first_read + 2 * POST_PERIOD) @(posedge env.sys.clk);
    expect_reg(REG_POSTS + 12'(4 * beam), 2, "POSTS over two post periods");
    expect_reg(REG_HELD + 12'(4 * beam), 2 * (N_SUB - $size(tone_subband)),
               "HELD over two post periods");
    read_all(REG_SKIPS, env.n_user, "SKIPS over two post periods", 0);
    read_all(REG_CANC_SAT, env.n_user, "CANC_SAT without saturation", 0);
    read_all(REG_COMB_SAT, env.n_user + env.n_aux, "COMB_SAT without saturation", 0);
    expect_reg(REG_FAULTS + 12'(4 * beam), 0, "FAULTS over two post periods");
    expect_irq_bits(sat_bits | (32'd1 << IRQ_SOLVER_FAULT), 0, "without saturation");

    // The power meter bounds the canceller weight, which the verdicts assume
    for (int j = 0; j < $size(tone_subband); j++) begin
      real re;
      real im;
      tone_beam(j, 1.0, re, im);
      expected_power += (re * re + im * im) / N_SUB;
    end
    env.read_reg(REG_POWER_MAIN + 12'(8 * beam), main_power);
    env.read_reg(REG_POWER_CANC + 12'(8 * beam), canc_power);
    dln_report::note($sformatf("%s: POWER_MAIN %0d (expected %0.0f), POWER_CANC %0d", name(),
                               main_power, expected_power, canc_power));
    void'(dln_report::check(
        real'(main_power) > 0.99 * expected_power && real'(main_power) < 1.01 * expected_power,
        $sformatf("POWER_MAIN[%0d] %0d, expected %0.0f", beam, main_power, expected_power)));
    void'(dln_report::check(
        real'(canc_power) < 0.01 * expected_power,
        $sformatf("POWER_CANC[%0d] %0d: the canceller weight is not near one", beam, canc_power)));
    dln_report::measure("sat_count_canc_power_db",
                        10.0 * $log10((real'(canc_power) + 1.0) / real'(main_power)));

    // Negate the main beam for FLIP_FRAMES frames: the canceller output doubles
    dln_report::note($sformatf("%s: main beam negated for %0d frames", name(), FLIP_FRAMES));
    flip_time = -1;
    switch_gain(-1.0, flip_time, 8'd2);
    restore_time = flip_time + 16 * FLIP_FRAMES;
    switch_gain(1.0, restore_time, 8'd3);
    env.wait_cycles(1500);
    expect_reg(REG_CANC_SAT + 12'(4 * beam), flip_cycles * FLIP_FRAMES, "CANC_SAT of the negated frames");
    expect_reg(REG_CANC_SAT + 12'(4 * beam), 0, "CANC_SAT second read");
    read_all(REG_CANC_SAT, beam, "CANC_SAT of the other beams", 0);
    read_all(REG_COMB_SAT, env.n_user + env.n_aux, "COMB_SAT with the main beam negated", 0);
    expect_irq_bits(sat_bits, 32'd1 << IRQ_CANC_SAT, "after the canceller saturated");

    // Masking and clearing of CANC_SAT
    env.write_reg(REG_IRQ_ENABLE, 32'h7FF & ~(32'd1 << IRQ_CANC_SAT));
    env.read_reg(REG_IRQ_STATUS, value);
    env.wait_cycles(2);
    dln_report::check_eq(env.sys.irq === 1'b1, (value & 32'h7FF & ~(32'd1 << IRQ_CANC_SAT)) != 0,
                         "irq_o with every bit but CANC_SAT enabled");
    env.write_reg(REG_IRQ_ENABLE, 32'd1 << IRQ_CANC_SAT);
    env.wait_cycles(2);
    dln_report::check_eq(env.sys.irq === 1'b1, 1, "irq_o with CANC_SAT enabled");
    env.write_reg(REG_IRQ_STATUS, 32'h7FF & ~(32'd1 << IRQ_CANC_SAT));
    expect_irq_bits(32'd1 << IRQ_CANC_SAT, 32'd1 << IRQ_CANC_SAT, "after clearing the other bits");
    env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_CANC_SAT);
    expect_irq_bits(32'd1 << IRQ_CANC_SAT, 0, "after clearing CANC_SAT");
    env.wait_cycles(2);
    dln_report::check_eq(env.sys.irq === 1'b1, 0, "irq_o after clearing CANC_SAT");

    // Drive the main beam past full scale for CLIP_FRAMES frames
    dln_report::note($sformatf("%s: main beam at gain %0.1f for %0d frames", name(), CLIP_GAIN,
                               CLIP_FRAMES));
    for (int b = 0; b < env.n_user; b++) env.read_reg(REG_SKIPS + 12'(4 * b), value);
    clip_time = -1;
    switch_gain(CLIP_GAIN, clip_time, 8'd4, 1);
    env.wait_cycles(2 * ROUND);
    env.read_reg(REG_SOLVER_STATUS + 12'(4 * beam), value);
    dln_report::check_eq(value, 0, "SOLVER_STATUS after an auxiliary switch outside the selection");
    restore_time = clip_time + 16 * CLIP_FRAMES;
    switch_gain(1.0, restore_time, 8'd5, 0);
    env.wait_time(restore_time + 4 * ROUND);
    aux_sat = env.n_user + 1;
    for (int b = 0; b < env.n_user + env.n_aux; b++)
      expect_reg(REG_COMB_SAT + 12'(4 * b), (b == beam) ? comb_cycles * CLIP_FRAMES :
                 (b == aux_sat) ? aux_cycles * CLIP_FRAMES : 0,
                 $sformatf("COMB_SAT[%0d] of the clipped frames", b));
    expect_reg(REG_COMB_SAT + 12'(4 * beam), 0, "COMB_SAT second read");
    read_all(REG_CANC_SAT, env.n_user, "CANC_SAT with the main beam clipped", 0);

    // Each round of clipped frames skips the snapshots of the three clipped subbands
    env.read_reg(REG_SKIPS + 12'(4 * beam), value);
    dln_report::note($sformatf("%s: SKIPS[%0d] %0d over %0d clipped rounds", name(), beam, value,
                               CLIP_FRAMES / 64));
    void'(dln_report::check(
        value >= 3 * (CLIP_FRAMES / 64 - 1) && value <= 3 * (CLIP_FRAMES / 64 + 1),
        $sformatf("SKIPS[%0d] %0d, expected %0d to %0d", beam, value, 3 * (CLIP_FRAMES / 64 - 1),
                  3 * (CLIP_FRAMES / 64 + 1))));
    read_all(REG_SKIPS, beam, "SKIPS of the other beams", 0);
    expect_irq_bits(sat_bits, 32'd1 << IRQ_COMB_SAT, "after the beamformer saturated");
    env.write_reg(REG_IRQ_STATUS, 32'd1 << IRQ_COMB_SAT);
    expect_irq_bits(sat_bits, 0, "after clearing COMB_SAT");
    env.write_reg(REG_IRQ_ENABLE, 0);

    check_delivery(env.horizon());
    dln_report::measure("sat_count_cycles", real'(env.cycle()));
  endtask
endclass

`DLN_TEST(adp_sat_count)
