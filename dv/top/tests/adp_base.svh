// Adaptive cancellation test helpers

// Array scene with gated sources and kept float parts
class adp_scene extends dln_scene_pkg::dln_scene;
  longint gate_first[];
  longint gate_last[];
  longint mute_first[];
  longint mute_last[];
  int track_slot[];
  int tracked_count = 0;
  real part_scale = 16.0;
  longint part_clips = 0;
  logic [31:0] part_words[$];

  function new(int unsigned n_elem, longint unsigned seed);
    super.new(n_elem, seed);
  endfunction

  // Fix the interpolators, open every gate and track nothing
  function void prepare();
    build();
    gate_first = new[sources.size()];
    gate_last  = new[sources.size()];
    mute_first = new[sources.size()];
    mute_last  = new[sources.size()];
    track_slot = new[sources.size()];
    foreach (gate_first[s]) begin
      gate_first[s] = 0;
      gate_last[s]  = 64'sh7FFF_FFFF_FFFF_FFFF;
      mute_first[s] = 1;
      mute_last[s]  = 0;
      track_slot[s] = -1;
    end
  endfunction

  // Let source s sound only at sample indices first to last
  function void gate(int s, longint first, longint last);
    gate_first[s] = first;
    gate_last[s]  = last;
  endfunction

  // Silence source s at sample indices first to last
  function void mute(int s, longint first, longint last);
    mute_first[s] = first;
    mute_last[s]  = last;
  endfunction

  function void track(int s);
    track_slot[s] = tracked_count++;
  endfunction

  // Produce the next sample of every element and keep the tracked parts when asked
  function void step_parts(ref logic [31:0] samples[], input bit keep);
    real total_re[] = new[n_elem];
    real total_im[] = new[n_elem];
    dln_scene_pkg::cplx_t parts[][];
    parts = new[tracked_count];
    foreach (parts[p]) begin
      parts[p] = new[n_elem];
      foreach (parts[p][e]) parts[p][e] = dln_scene_pkg::cplx(0.0, 0.0);
    end
    foreach (total_re[e]) begin
      dln_scene_pkg::cplx_t noise = rng.cgauss(noise_rms);
      total_re[e] = noise.re;
      total_im[e] = noise.im;
    end

    // Add every live source, delayed and rotated per element
    foreach (sources[s]) begin
      dln_scene_pkg::dln_scene_source source = sources[s];
      real past_re[2*dln_scene_pkg::HISTORY];
      real past_im[2*dln_scene_pkg::HISTORY];
      int unsigned head;
      bit live = longint'(time_now) >= gate_first[s] && longint'(time_now) <= gate_last[s] &&
          !(longint'(time_now) >= mute_first[s] && longint'(time_now) <= mute_last[s]);
      source.step();
      if (!live) continue;
      past_re = source.history_re;
      past_im = source.history_im;
      head = source.head;
      for (int unsigned e = 0; e < n_elem; e++) begin
        dln_scene_pkg::cplx_t delayed = dln_scene_pkg::cplx(0.0, 0.0);
        if (source.kind == dln_scene_pkg::SOURCE_CW) begin
          real delay = dln_scene_pkg::BULK_DELAY + dln_scene_pkg::arrival_delay(
              elem_site[e], source.u, source.v
          ) + delay_error[e];
          delayed = dln_scene_pkg::cexpj(2.0 * dln_scene_pkg::PI * source.offset_hz * (real'(time_now) - delay) /
                                         dln_scene_pkg::SAMPLE_RATE);
          delayed.re *= source.amplitude;
          delayed.im *= source.amplitude;
        end else begin
          int unsigned first = head + tap_start[s][e];
          int unsigned base_tap = (s * n_elem + e) * dln_scene_pkg::INTERP_TAPS;
          for (int unsigned i = 0; i < dln_scene_pkg::INTERP_TAPS; i++) begin
            delayed.re += taps[base_tap+i] * past_re[first+i];
            delayed.im += taps[base_tap+i] * past_im[first+i];
          end
        end
        delayed = dln_scene_pkg::cmul(delayed, carrier[s][e]);
        total_re[e] += delayed.re;
        total_im[e] += delayed.im;
        if (track_slot[s] >= 0) parts[track_slot[s]][e] = delayed;
      end
    end

    // Quantize the element samples, and the kept parts on a finer scale
    samples = new[n_elem];
    foreach (samples[e]) begin
      if (total_re[e] > 32767.0 || total_re[e] < -32768.0 || total_im[e] > 32767.0
          || total_im[e] < -32768.0)
        clip_count++;
      samples[e] = dln_scene_pkg::pack_cplx(dln_scene_pkg::cplx(total_re[e], total_im[e]));
    end
    if (keep) begin
      foreach (parts[p]) begin
        for (int unsigned e = 0; e < n_elem; e++) begin
          real re = parts[p][e].re * part_scale;
          real im = parts[p][e].im * part_scale;
          if (re > 32767.0 || re < -32768.0 || im > 32767.0 || im < -32768.0) part_clips++;
          part_words.push_back(dln_scene_pkg::pack_cplx(dln_scene_pkg::cplx(re, im)));
        end
      end
    end
    time_now++;
  endfunction
endclass

// Non-zero counter read
typedef struct {
  string name;
  int beam;
  longint time_at;
  longint count;
} adp_event_t;

virtual class adp_base extends ctl_base;
  // Registers of the adaptive canceller
  localparam bit [11:0] REG_DELTA = 12'h0A0;
  localparam bit [11:0] REG_R_FLOOR = 12'h0A4;
  localparam bit [11:0] REG_SOLVER_STATUS = 12'h0B0;
  localparam bit [11:0] REG_SKIPS = 12'h160;
  localparam bit [11:0] REG_FAULTS = 12'h170;
  localparam bit [11:0] REG_HELD = 12'h180;
  localparam bit [11:0] REG_POSTS = 12'h190;
  localparam int unsigned IRQ_SOLVER_FAULT = 10;
  localparam int unsigned STATUS_FAULT = 0;
  localparam int unsigned STATUS_WAITING = 1;
  localparam bit [31:0] DELTA_RESET = 32'h400;
  localparam bit [31:0] R_FLOOR_RESET = 32'h800;
  localparam bit [31:0] R_FLOOR_ALL = 32'h3FF_FFFF;

  // ADAPT_CTRL fields
  localparam int unsigned ADAPT_ENABLE = 0;
  localparam int unsigned ADAPT_RESET = 1;
  localparam int unsigned ADAPT_LAMBDA_LSB = 4;
  localparam int unsigned ADAPT_SHIFT_LSB = 8;
  localparam int unsigned ADAPT_AUX_LSB = 16;

  // Solver timing
  localparam longint ROUND = 1024;
  localparam longint POST_PERIOD = 64 * ROUND;
  localparam longint WINDOW_ROUNDS = 16;

  // Scene levels: interferers 30 dB above the per-element noise power, users weak enough
  // (about 11 dB in band at the beam) that a solver with a memory of a few hundred updates can
  // come close to the optimum
  real noise_rms = 128.0;
  real user_rms = 64.0;
  real interferer_rms = 128.0 * $sqrt(2000.0);
  real cw_freq = 2.0 * 14.4e6 + 1.3e6;
  real wideband_offset = 0.0;
  real wideband_width = 300.0e6;
  real part_scale = 16.0;

  // Directions (u, v)
  real user_u[$];
  real user_v[$];
  real user_offset[$];
  real cw_u;
  real cw_v;
  real wideband_u;
  real wideband_v;
  real aux_u[$];
  real aux_v[$];

  // Adaptation settings
  int lambda_shift = 8;
  int input_shift = 0;

  // Scene and solver bookkeeping
  adp_scene scene;
  dln_scene_pkg::dln_host host;
  int source_count = 0;
  longint part_first = 0;
  longint part_count = 0;
  adp_event_t events[$];
  longint posts_total[MAX_USER];
  longint skips_total[MAX_USER];
  longint faults_total[MAX_USER];
  longint held_total[MAX_USER];
  int watch_tick = 0;
  bit [31:0] solver_status_seen[MAX_USER];
  bit [31:0] irq_seen;
  longint comb_sat_total[MAX_USER+MAX_AUX];
  longint canc_sat_total[MAX_USER];
  string meta_lines[$];

  // Put the users below the horizon on each other's first nulls and the interferers well
  // above it, at least two beamwidths off every look direction and on user beam sidelobes
  function void default_layout();
    user_u.delete();
    user_v.delete();
    user_offset.delete();
    aux_u.delete();
    aux_v.delete();
    if (env.n_elem == 32) begin
      user_u = '{-0.38, -0.127, 0.127, 0.38};
      user_v = '{-0.55, -0.55, -0.55, -0.55};
      user_offset = '{-60.0e6, 40.0e6, 0.0, 70.0e6};
      cw_u = 0.24;
      cw_v = 0.83;
      wideband_u = -0.27;
      wideband_v = 0.67;
      aux_u = '{-0.7, -0.25, 0.25, 0.7, -0.5, 0.0, 0.5, 0.0};
      aux_v = '{0.0, 0.0, 0.0, 0.0, 0.6, 0.6, 0.6, -0.95};
    end else begin
      // The small build is one row of eight, so only u separates directions
      user_u = '{-0.25, 0.256};
      user_v = '{0.0, 0.0};
      user_offset = '{-40.0e6, 50.0e6};
      cw_u = -0.87;
      cw_v = 0.0;
      wideband_u = 0.9;
      wideband_v = 0.0;
      aux_u = '{-0.75, 0.0, 0.6, 0.9};
      aux_v = '{0.0, 0.0, 0.0, 0.0};
    end
  endfunction

  // Scene ------------------------------------------------------------------------------------

  // Start a scene; tests add users first, then any extra users, then the interferers
  function void new_scene(int seed_salt);
    scene = new(env.n_elem, 64'(env.seed) * 7919 + 64'(seed_salt));
    scene.noise_rms = noise_rms;
    scene.part_scale = part_scale;
    scene.draw_errors(0.3, 3.0, 0.02);
    source_count = 0;
  endfunction

  function int add_user(real u, real v, real offset);
    void'(scene.add_qam(u, v, user_rms, offset, 4, 0.25));
    return source_count++;
  endfunction

  function int add_cw(real u, real v, real amplitude, real freq);
    void'(scene.add_cw(u, v, amplitude, freq));
    return source_count++;
  endfunction

  function int add_wideband(real u, real v, real amplitude, real offset, real width);
    void'(scene.add_noise(u, v, amplitude, offset, width));
    return source_count++;
  endfunction

  virtual function void add_interferers();
    void'(add_cw(cw_u, cw_v, interferer_rms, cw_freq));
    void'(add_wideband(wideband_u, wideband_v, interferer_rms, wideband_offset, wideband_width));
  endfunction

  // Map a sample time to its link index
  function longint link_index(longint sample_time);
    return sample_time - sync_time + mark_at;
  endfunction

  // Fill every lane from the scene, keeping the tracked parts from a sample time on
  task fill_scene(longint samples, longint first_time, longint count);
    logic [31:0] words[];
    longint first = link_index(first_time);
    part_first = first_time;
    part_count = count;
    dln_report::note($sformatf("%s: generating %0d samples per element", name(), samples));
    env.lanes.resize(int'(samples));
    for (longint n = 0; n < samples; n++) begin
      scene.step_parts(words, n >= first && n < first + count);
      for (int e = 0; e < env.n_elem; e++) env.lanes.samples[e][n] = words[e];
    end
    dln_report::note($sformatf(
                     "%s: scene done, %0d clipped element samples, %0d clipped parts",
                     name(),
                     scene.clip_count,
                     scene.part_clips
                     ));
    dln_report::check_eq(scene.part_clips, 0, "clipped samples in the kept parts");
  endtask

  pure virtual function string name();

  // Bring-up --------------------------------------------------------------------------------

  task start_block();
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    check_identity();
    env.set_sync_time(sync_time);
    expect_reg(REG_DELTA, DELTA_RESET, "DELTA after reset");
    expect_reg(REG_R_FLOOR, R_FLOOR_RESET, "R_FLOOR after reset");
    host = new(env.n_elem);
  endtask

  // Load quiescent weights of a user beam towards (u, v) and write them to a file
  task load_steered(int beam, real u, real v, int fd);
    logic [31:0] region[dln_scene_pkg::REGION_WORDS];
    bit [31:0] words[N_SUB][MAX_ELEM];
    host.quiescent(u, v, region);
    for (int k = 0; k < N_SUB; k++) begin
      for (int e = 0; e < MAX_ELEM; e++) begin
        words[k][e] = region[32*k+e];
        if (fd != 0) $fwrite(fd, "%h\n", words[k][e]);
      end
    end
    env.load_user(beam, words);
  endtask

  // Load an auxiliary beam with nulls on the given look directions and write it to a file
  task load_blocking(int aux, real u, real v, real null_u[$], real null_v[$], int fd);
    logic [31:0] region[dln_scene_pkg::REGION_WORDS];
    bit [31:0] words[N_SUB][MAX_ELEM];
    host.blocking(u, v, null_u, null_v, region);
    for (int k = 0; k < N_SUB; k++) begin
      for (int e = 0; e < MAX_ELEM; e++) begin
        words[k][e] = region[32*k+e];
        if (fd != 0) $fwrite(fd, "%h\n", words[k][e]);
      end
    end
    env.load_aux(aux, words);
  endtask

  // Load every user beam and every auxiliary beam, user tables first in the file
  task load_weight_set(string file, real look_u[$], real look_v[$]);
    int fd = $fopen(file, "w");
    for (int b = 0; b < env.n_user; b++) load_steered(b, look_u[b], look_v[b], fd);
    for (int a = 0; a < env.n_aux; a++) load_blocking(a, aux_u[a], aux_v[a], look_u, look_v, fd);
    $fclose(fd);
  endtask

  // Adaptation control ------------------------------------------------------------------------

  function bit [31:0] all_aux();
    return (32'd1 << env.n_aux) - 1;
  endfunction

  function bit [31:0] adapt_word(bit enable, bit reset, int lambda, int shift, bit [31:0] aux_sel);
    return (32'(enable) << ADAPT_ENABLE) | (32'(reset) << ADAPT_RESET) |
        (32'(lambda & 15) << ADAPT_LAMBDA_LSB) | (32'(shift & 15) << ADAPT_SHIFT_LSB) |
        ((aux_sel & all_aux()) << ADAPT_AUX_LSB);
  endfunction

  // Write ADAPT_CTRL and return the sample time at which the write completed
  task adapt(int beam, bit enable, bit reset, int lambda, int shift, bit [31:0] aux_sel,
             output longint done_time);
    bit [31:0] word = adapt_word(enable, reset, lambda, shift, aux_sel);
    env.write_reg(REG_ADAPT_CTRL + 12'(4 * beam), word);
    done_time = env.model.time_at(env.apb.done_cycle);
    dln_report::note($sformatf("ADAPT_CTRL[%0d] = 0x%08h at TIME %0d", beam, word, done_time));
  endtask

  // Enable and reset every user beam, then read the settings back
  task start_adaptation(output longint reset_time[MAX_USER]);
    for (int b = 0; b < env.n_user; b++) begin
      adapt(b, 1, 1, lambda_shift, input_shift, all_aux(), reset_time[b]);
      meta($sformatf("reset_time_b%0d", b), reset_time[b]);
    end
    for (int b = 0; b < env.n_user; b++)
      expect_reg(REG_ADAPT_CTRL + 12'(4 * b), adapt_word(1, 0, lambda_shift, input_shift, all_aux()
                 ), $sformatf("ADAPT_CTRL[%0d] reads back without RESET", b));
  endtask

  // Drop the bring-up counts, then enable and reset every beam
  task begin_adaptation(output longint reset_time[MAX_USER]);
    sample_counters(0);
    clear_totals();
    events.delete();
    start_adaptation(reset_time);
    watch_until(reset_time[env.n_user-1] + 3 * ROUND);
  endtask

  // Counters ---------------------------------------------------------------------------------

  local task read_counter(string what, bit [11:0] addr, int beam, ref longint total);
    bit [31:0] value;
    env.read_reg(addr, value);
    if (value != 0) begin
      adp_event_t event_now;
      event_now.name = what;
      event_now.beam = beam;
      event_now.time_at = env.model.time_at(env.apb.done_cycle);
      event_now.count = longint'(value);
      events.push_back(event_now);
      total += longint'(value);
    end
  endtask

  // Read the solver counters of every beam once
  task sample_counters(bit posts_only);
    bit [31:0] value;
    for (int b = 0; b < env.n_user; b++) begin
      read_counter("post", REG_POSTS + 12'(4 * b), b, posts_total[b]);
      read_counter("skip", REG_SKIPS + 12'(4 * b), b, skips_total[b]);
    end
    if (posts_only) return;
    for (int b = 0; b < env.n_user; b++) begin
      read_counter("fault", REG_FAULTS + 12'(4 * b), b, faults_total[b]);
      read_counter("held", REG_HELD + 12'(4 * b), b, held_total[b]);
      read_counter("canc_sat", REG_CANC_SAT + 12'(4 * b), b, canc_sat_total[b]);
      env.read_reg(REG_SOLVER_STATUS + 12'(4 * b), value);
      solver_status_seen[b] |= value & (32'd1 << STATUS_FAULT);
    end
    for (int b = 0; b < env.n_user + env.n_aux; b++)
      read_counter("comb_sat", REG_COMB_SAT + 12'(4 * b), b, comb_sat_total[b]);
    env.read_reg(REG_IRQ_STATUS, value);
    irq_seen |= value;
  endtask

  function void clear_totals();
    for (int b = 0; b < MAX_USER; b++) begin
      posts_total[b] = 0;
      skips_total[b] = 0;
      faults_total[b] = 0;
      held_total[b] = 0;
      canc_sat_total[b] = 0;
      solver_status_seen[b] = 0;
    end
    foreach (comb_sat_total[b]) comb_sat_total[b] = 0;
    irq_seen = 0;
  endfunction

  // Read POSTS and SKIPS every 256 cycles and the rest every 4096
  virtual task watch_step();
    sample_counters(watch_tick % 16 != 0);
    watch_tick++;
    env.wait_cycles(256);
  endtask

  task watch_until(longint until_time);
    while (env.time_now() < until_time) watch_step();
    sample_counters(0);
  endtask

  // Find the first post at least a number of rounds after a sample time, or -1
  function longint good_post(int beam, longint since, longint rounds);
    foreach (events[i])
    if (events[i].name == "post" && events[i].beam == beam && events[i].time_at - since >= rounds * ROUND)
      return events[i].time_at;
    return -1;
  endfunction

  // Watch until every beam has posted at least a number of rounds after a sample time
  task wait_good_posts(longint since, longint rounds, longint limit, output longint good[MAX_USER]);
    forever begin
      bit all_found = 1;
      for (int b = 0; b < env.n_user; b++) begin
        good[b] = good_post(b, since, rounds);
        if (good[b] < 0) all_found = 0;
      end
      if (all_found) break;
      if (env.time_now() >= limit) begin
        dln_report::error($sformatf(
                          "not every beam posted between %0d and %0d rounds after %0d",
                          rounds,
                          (limit - since) / ROUND,
                          since
                          ));
        break;
      end
      watch_step();
    end
    sample_counters(0);
  endtask

  // Collect the post times of one beam after a sample time
  function void post_times(int beam, longint after, ref longint times[$]);
    times.delete();
    foreach (events[i])
    if (events[i].name == "post" && events[i].beam == beam && events[i].time_at > after)
      times.push_back(events[i].time_at);
  endfunction

  // Count one kind of event of a beam between two sample times
  function longint event_count(string what, int beam, longint first, longint last);
    longint total = 0;
    foreach (events[i])
    if (events[i].name == what && events[i].beam == beam && events[i].time_at > first &&
        events[i].time_at <= last)
      total += events[i].count;
    return total;
  endfunction

  // Check that each beam posts every 64 rounds (a reset can drop some), 16 rounds after
  // the beam before it
  function void check_post_rhythm(longint after, longint slack = 1024);
    longint first_post[MAX_USER];
    for (int b = 0; b < env.n_user; b++) begin
      longint times[$];
      post_times(b, after, times);
      first_post[b] = times.size() > 0 ? times[0] : -1;
      for (int i = 1; i < times.size(); i++) begin
        longint gap = times[i] - times[i-1];
        longint phase = (gap + slack) % POST_PERIOD;
        void'(dln_report::check(
            gap >= POST_PERIOD - slack && phase <= 2 * slack,
            $sformatf(
                "beam %0d posts %0d samples apart (at %0d and %0d), not a multiple of %0d",
                b,
                gap,
                times[i-1],
                times[i],
                POST_PERIOD)
        ));
      end
    end
    for (int b = 1; b < env.n_user; b++) begin
      longint offset;
      if (first_post[b] < 0 || first_post[0] < 0) continue;
      offset = (first_post[b] - first_post[0]) % POST_PERIOD;
      if (offset < 0) offset += POST_PERIOD;
      void'(dln_report::check(
          offset >= 16 * ROUND * b - slack && offset <= 16 * ROUND * b + slack,
          $sformatf(
              "beam %0d posts %0d samples after beam 0 in the 64-round cycle, expected %0d",
              b,
              offset,
              16 * ROUND * b)
      ));
      dln_report::measure($sformatf("adp_post_offset_b%0d", b), real'(offset));
    end
  endfunction

  // Check that nothing is held once a beam's windows start 32 rounds after its reset. With
  // INPUT_SHIFT 0 the auxiliary noise alone then puts every selected diagonal at about three
  // times R_FLOOR.
  function void check_no_holds(int beam, longint reset_at,
                               longint last_time = 64'sh7FFF_FFFF_FFFF_FFFF);
    longint held = event_count("held", beam, reset_at + 52 * ROUND, last_time);
    void'(dln_report::check(
        held == 0,
        $sformatf(
            "beam %0d held %0d subbands from 52 rounds after its reset at %0d",
            beam,
            held,
            reset_at)
    ));
  endfunction

  // Check for no fault, no skip and no saturation
  function void check_clean_solver(string when);
    for (int b = 0; b < env.n_user; b++) begin
      dln_report::check_eq(skips_total[b], 0, $sformatf("SKIPS[%0d] %s", b, when));
      dln_report::check_eq(faults_total[b], 0, $sformatf("FAULTS[%0d] %s", b, when));
      dln_report::check_eq(solver_status_seen[b], 0, $sformatf("SOLVER_STATUS[%0d] %s", b, when));
      dln_report::check_eq(canc_sat_total[b], 0, $sformatf("CANC_SAT[%0d] %s", b, when));
    end
    for (int b = 0; b < env.n_user + env.n_aux; b++)
    dln_report::check_eq(comb_sat_total[b], 0, $sformatf("COMB_SAT[%0d] %s", b, when));
    dln_report::check_eq(irq_seen[IRQ_SOLVER_FAULT], 0, $sformatf("IRQ_STATUS.SOLVER_FAULT %s", when
                         ));
  endfunction

  // Output checks ---------------------------------------------------------------------------

  // Measure one beam's blocks from tag first to last against the flat-weight model
  function real range_error_db(int beam, longint first, longint last, output int blocks);
    real error_power = 0.0;
    real signal_power = 0.0;
    blocks = 0;
    foreach (env.beams.blocks[beam][i]) begin
      dln_block_t block = env.beams.blocks[beam][i];
      if (block.tag < first || block.tag > last) continue;
      blocks++;
      for (int s = 0; s < BLOCK_LEN; s++) begin
        bit usable;
        bit exact_zero;
        dln_cplx_t y = env.model.beam_sample(
            beam, env.model.gen, block.tag + s, usable, exact_zero
        );
        error_power += (cpx_re(block.data[s]) - y.re) ** 2 + (cpx_im(block.data[s]) - y.im) ** 2;
        signal_power += y.re ** 2 + y.im ** 2;
      end
    end
    if (signal_power <= 0.0) return 0.0;
    return 10.0 * $log10((error_power + 1.0e-9) / signal_power);
  endfunction

  // Check delivery, EPOCH and DISC of every beam up to a horizon
  task check_delivery(longint horizon);
    for (int b = 0; b < env.n_user; b++) begin
      dln_beam_result_t result;
      env.check_beam(b, horizon, result);
      void'(dln_report::check(result.delivered > 0, $sformatf("beam %0d delivered nothing", b)));
      dln_report::note($sformatf(
                       "beam %0d: %0d blocks delivered, %0d skid drops, %0d end drops",
                       b,
                       result.delivered,
                       result.skid_drops,
                       result.end_drops
                       ));
      dln_report::check_eq(result.skid_drops + result.end_drops, 0, $sformatf(
                           "beam %0d blocks dropped", b));
    end
  endtask

  // Files for the Python check ----------------------------------------------------------------

  function void meta(string key, longint value);
    meta_lines.push_back($sformatf("%s %0d", key, value));
  endfunction

  function void meta_real(string key, real value);
    meta_lines.push_back($sformatf("%s %0.6e", key, value));
  endfunction

  // Record the scene and the settings
  function void meta_scene();
    meta("n_elem", env.n_elem);
    meta("n_user", env.n_user);
    meta("n_aux", env.n_aux);
    meta("sync_time", sync_time);
    meta("lambda_shift", lambda_shift);
    meta("input_shift", input_shift);
    meta("delta", DELTA_RESET);
    meta("part_first", part_first);
    meta("part_count", part_count);
    meta_real("part_scale", part_scale);
    meta_real("noise_rms", noise_rms);
    meta_real("user_rms", user_rms);
    meta_real("interferer_rms", interferer_rms);
    meta("element_clips", scene.clip_count);
    for (int b = 0; b < user_offset.size(); b++)
    meta_real($sformatf("user_offset_b%0d", b), user_offset[b]);
  endfunction

  // Write the element samples as the ingress delivers them, one word per element and time
  task dump_elements(longint first, longint last);
    int fd = $fopen("adp_elements.bin", "wb");
    dln_report::note($sformatf("%s: writing element samples %0d to %0d", name(), first, last));
    for (longint t = first; t < last; t++) begin
      for (int e = 0; e < env.n_elem; e++)
      $fwrite(fd, "%u", env.model.element_sample(e, env.model.gen, t));
    end
    $fclose(fd);
    meta("element_first", first);
    meta("element_count", last - first);
  endtask

  // Write the tracked parts from sample time first to last, by time, source and element
  task dump_parts(longint first, longint last);
    int fd = $fopen("adp_parts.bin", "wb");
    longint stride = longint'(scene.tracked_count) * env.n_elem;
    if (first < part_first) first = part_first;
    if (last > part_first + part_count) last = part_first + part_count;
    for (longint i = (first - part_first) * stride; i < (last - part_first) * stride; i++)
      $fwrite(fd, "%u", scene.part_words[i]);
    $fclose(fd);
    meta("part_dump_first", first);
    meta("part_sources", scene.tracked_count);
  endtask

  // Write every delivered block as 20 words: beam, tag, flags and 16 samples
  task dump_blocks();
    int fd = $fopen("adp_blocks.bin", "wb");
    for (int b = 0; b < env.n_user; b++) begin
      foreach (env.beams.blocks[b][i]) begin
        dln_block_t block = env.beams.blocks[b][i];
        bit [31:0] flags = 32'(block.epoch) | (32'(block.trans) << 8) | (32'(block.disc) << 9);
        $fwrite(fd, "%u%u%u%u", 32'(b), block.tag[31:0], block.tag[63:32], flags);
        foreach (block.data[s]) $fwrite(fd, "%u", block.data[s]);
      end
    end
    $fclose(fd);
  endtask

  task dump_events();
    int fd = $fopen("adp_events.txt", "w");
    foreach (events[i])
      $fwrite(
          fd, "%s %0d %0d %0d\n", events[i].name, events[i].beam, events[i].time_at, events[i].count
      );
    $fclose(fd);
  endtask

  task dump_meta();
    int fd = $fopen("adp_meta.txt", "w");
    foreach (meta_lines[i]) $fwrite(fd, "%s\n", meta_lines[i]);
    $fclose(fd);
  endtask

  // Write everything the Python check reads
  task dump_all(longint last_time, longint parts_from = 0, longint parts_to = 0);
    meta_scene();
    dump_elements(sync_time, last_time);
    if (parts_to > parts_from) dump_parts(parts_from, parts_to);
    else dump_parts(part_first, part_first + part_count);
    dump_blocks();
    dump_events();
    dump_meta();
    dln_report::note($sformatf("%s: float comparison follows in check_%s.py", name(), name()));
  endtask
endclass
