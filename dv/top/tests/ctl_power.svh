// Power meter test

class ctl_power extends ctl_map;
  // Tapped powers of one frame at the canceller input and output
  typedef struct {
    bit [15:0] main_slots;
    bit [15:0] canc_slots;
    int repeats;
    longint unsigned main_sum[MAX_USER];
    longint unsigned canc_sum[MAX_USER];
  } frame_power_t;

  // Length-change rule: its reports, writes and the reads checked against it
  typedef struct {
    longint tag;
    int frames_log2;
    longint show_time;
  } rule_report_t;

  typedef struct {
    longint write_time;
    int frames_log2;
  } rule_write_t;

  typedef struct {
    longint read_time;
    bit [11:0] addr;
    bit [31:0] value;
    string label;
  } rule_read_t;

  typedef struct {
    longint unsigned main_mean[MAX_USER];
    longint unsigned canc_mean[MAX_USER];
  } rule_values_t;

  int signal_lane;
  int interferer_lane;
  int half_lane;
  int reports_fd;
  int windows_fd;
  int reports = 0;
  bit [31:0] last_tag = 0;
  bit [MAX_USER-1:0] enabled = '0;
  longint converged_from = 64'sh7FFF_FFFF_FFFF_FFFF;
  frame_power_t frame_power[longint];
  int exact_compared = 0;
  int exact_mismatches = 0;
  int d_start;
  int d_report;
  rule_report_t rule_start;
  rule_write_t rule_writes[$];
  rule_read_t rule_reads[$];
  bit [11:0] rule_pending[$];
  bit [31:0] rule_tag_seen;
  longint call_latency = -1;
  int rule_fd;

  virtual function string name();
    return "ctl_power";
  endfunction

  // Read POWER_TAG until it shows the expected tag; check the report time and the set read
  task wait_report(string label, int frames_log2, longint expected_tag, bit log_values = 1);
    longint last_time = expected_tag + 16 * (longint'(1) << frames_log2) - 1;
    longint first_seen = -1;
    longint previous_read = -1;
    bit [31:0] tag;
    bit [31:0] again;
    bit [31:0] main_power[MAX_USER];
    bit [31:0] canc_power[MAX_USER];
    while (env.time_now() < last_time - 40) @(posedge env.sys.clk);
    forever begin
      env.read_reg(REG_POWER_TAG, tag);
      if (tag == expected_tag[31:0]) begin
        first_seen = env.model.time_at(env.apb.done_cycle);
        break;
      end
      previous_read = env.model.time_at(env.apb.done_cycle);
      if (tag != last_tag) begin
        dln_report::error($sformatf(
                          "%s: POWER_TAG 0x%08h while waiting for 0x%08h after 0x%08h",
                          label,
                          tag,
                          expected_tag[31:0],
                          last_tag
                          ));
        last_tag = tag;
      end
      if (env.time_now() > last_time + 400) break;
    end
    void'(dln_report::check(
        first_seen >= last_time + d_report && previous_read < last_time + d_report,
        $sformatf(
            "%s: report of tag %0d first read at TIME %0d, last read without it at %0d, measurement ends at %0d",
            label,
            expected_tag,
            first_seen,
            previous_read,
            last_time)
    ));
    if (first_seen < 0) return;
    dln_report::measure($sformatf("power_report_delay_%0d", reports), real'(first_seen - last_time));

    // The set is consistent while the tag holds, and reading clears nothing
    for (int u = 0; u < env.n_user; u++) begin
      env.read_reg(REG_POWER_MAIN + 12'(8 * u), main_power[u]);
      env.read_reg(REG_POWER_CANC + 12'(8 * u), canc_power[u]);
    end
    env.read_reg(REG_POWER_TAG, again);
    dln_report::check_eq(again, tag, $sformatf("%s: POWER_TAG after reading the set", label));
    for (int u = 0; u < env.n_user; u++) begin
      bit [31:0] value;
      env.read_reg(REG_POWER_MAIN + 12'(8 * u), value);
      dln_report::check_eq(value, main_power[u], $sformatf("%s: POWER_MAIN[%0d] read again", label, u
                           ));
      if (!enabled[u])
        dln_report::check_eq(canc_power[u], main_power[u], $sformatf(
                             "%s: POWER_CANC[%0d] of a beam that does not adapt", label, u));
    end
    check_exact(label, frames_log2, expected_tag, main_power, canc_power);
    dln_report::note($sformatf(
                     "%s: tag %0d, 2^%0d frames, POWER_MAIN %0d %0d, POWER_CANC %0d %0d",
                     label,
                     expected_tag,
                     frames_log2,
                     main_power[0],
                     main_power[1],
                     canc_power[0],
                     canc_power[1]
                     ));
    last_tag = tag;
    reports++;
    if (log_values) log_report(expected_tag, frames_log2, main_power, canc_power);
  endtask

  // Frame key: generation and tag, as the taps give them
  static function longint frame_key(bit [3:0] gen, longint tag);
    return {gen, 60'(tag)};
  endfunction

  static function longint unsigned word_power(bit [31:0] word);
    longint re = longint'($signed(word[15:0]));
    longint im = longint'($signed(word[31:16]));
    return longint'(re * re + im * im);
  endfunction

  // Move the tapped beam words into per-frame sums and drop the other stages' words
  function void take_taps();
    frame_power_t empty;
    foreach (dln_tap_pkg::comb_log[i]) begin
      dln_tap_pkg::dln_tap_slot_t at = dln_tap_pkg::comb_log[i].at;
      longint key = frame_key(at.gen, longint'(at.tag));
      if (!frame_power.exists(key)) frame_power[key] = empty;
      if (frame_power[key].main_slots[at.slot]) begin
        frame_power[key].repeats++;
        continue;
      end
      frame_power[key].main_slots[at.slot] = 1'b1;
      for (int u = 0; u < env.n_user; u++)
      for (int l = 0; l < N_LANE; l++)
      frame_power[key].main_sum[u] += word_power(dln_tap_pkg::comb_log[i].data[u][l]);
    end
    foreach (dln_tap_pkg::canc_log[i]) begin
      dln_tap_pkg::dln_tap_slot_t at = dln_tap_pkg::canc_log[i].at;
      longint key = frame_key(at.gen, longint'(at.tag));
      if (!frame_power.exists(key)) frame_power[key] = empty;
      if (frame_power[key].canc_slots[at.slot]) begin
        frame_power[key].repeats++;
        continue;
      end
      frame_power[key].canc_slots[at.slot] = 1'b1;
      for (int u = 0; u < env.n_user; u++)
      for (int l = 0; l < N_LANE; l++)
      frame_power[key].canc_sum[u] += word_power(dln_tap_pkg::canc_log[i].data[u][l]);
    end
    dln_tap_pkg::clear();
  endfunction

  // Keep the tap logs short while the test runs
  task drain_taps();
    forever begin
      env.wait_cycles(512);
      take_taps();
    end
  endtask

  // Sums of re^2 + im^2 over the tapped words of a measurement, which must be whole in one
  // generation
  function bit tapped_sums(string label, int frames_log2, longint tag,
                           output longint unsigned main_total[MAX_USER],
                           output longint unsigned canc_total[MAX_USER]);
    int generation = -1;
    int whole = 0;
    foreach (main_total[u]) begin
      main_total[u] = 0;
      canc_total[u] = 0;
    end

    // Find the one generation that holds the first frame
    for (int g = 0; g < 16; g++) begin
      if (!frame_power.exists(frame_key(4'(g), tag))) continue;
      void'(dln_report::check(generation < 0, $sformatf(
                              "%s: frame %0d tapped in generations %0d and %0d",
                              label,
                              tag,
                              generation,
                              g
                              )));
      generation = g;
    end
    if (!dln_report::check(generation >= 0, $sformatf(
                           "%s: first frame %0d of the reported measurement never tapped valid",
                           label,
                           tag
                           )))
      return 0;

    // Add up every frame of the measurement
    for (longint frame = 0; frame < (longint'(1) << frames_log2); frame++) begin
      longint key = frame_key(4'(generation), tag + 16 * frame);
      if (!frame_power.exists(key)) continue;
      if (frame_power[key].main_slots == 16'hFFFF && frame_power[key].canc_slots == 16'hFFFF &&
          frame_power[key].repeats == 0)
        whole++;
      for (int u = 0; u < env.n_user; u++) begin
        main_total[u] += frame_power[key].main_sum[u];
        canc_total[u] += frame_power[key].canc_sum[u];
      end
    end
    return dln_report::check(whole == (1 << frames_log2), $sformatf(
                             "%s: %0d of the %0d frames from tag %0d tapped whole in generation %0d",
                             label,
                             whole,
                             1 << frames_log2,
                             tag,
                             generation
                             ));
  endfunction

  // Reported powers against the mean of re^2 + im^2 over the tapped words of the measurement
  function void check_exact(string label, int frames_log2, longint tag,
                            bit [31:0] main_power[MAX_USER], bit [31:0] canc_power[MAX_USER]);
    longint unsigned main_total[MAX_USER];
    longint unsigned canc_total[MAX_USER];
    take_taps();
    if (!tapped_sums(label, frames_log2, tag, main_total, canc_total)) return;

    // Compare the truncated means
    for (int u = 0; u < env.n_user; u++) begin
      longint unsigned main_expected = main_total[u] >> (frames_log2 + 5);
      longint unsigned canc_expected = canc_total[u] >> (frames_log2 + 5);
      exact_compared += 2;
      if (main_power[u] != main_expected || canc_power[u] != canc_expected) begin
        exact_mismatches++;
        dln_report::error($sformatf(
                          "%s: tag %0d, 2^%0d frames, beam %0d: POWER_MAIN %0d, expected %0d (sum %0d), POWER_CANC %0d, expected %0d (sum %0d)",
                          label,
                          tag,
                          frames_log2,
                          u,
                          main_power[u],
                          main_expected,
                          main_total[u],
                          canc_power[u],
                          canc_expected,
                          canc_total[u]
                          ));
      end
      dln_report::checks++;
    end
  endfunction

  // One line per report for the float check, and the element samples the report covers
  task log_report(longint tag, int frames_log2, bit [31:0] main_power[MAX_USER],
                  bit [31:0] canc_power[MAX_USER]);
    longint first = tag - 256;
    longint count = 16 * (longint'(1) << frames_log2) + 256;
    $fwrite(reports_fd, "report %0d %0d %0d %0d %0d", tag, frames_log2, enabled,
            tag >= converged_from, count);
    for (int u = 0; u < env.n_user; u++) $fwrite(reports_fd, " %0d %0d", main_power[u],
                                                 canc_power[u]);
    $fwrite(reports_fd, "\n");
    for (longint t = first; t < first + count; t++)
    for (int e = 0; e < env.n_elem; e++)
    $fwrite(windows_fd, "%u", env.model.element_sample(e, env.model.gen, t));
  endtask

  // First measurement tag at or after a time
  function longint boundary(longint sample_time, int frames_log2);
    longint length = 16 * (longint'(1) << frames_log2);
    return ((sample_time + length - 1) / length) * length;
  endfunction

  function longint window_length(int frames_log2);
    return 16 * (longint'(1) << frames_log2);
  endfunction

  function rule_report_t rule_report(longint tag, int frames_log2);
    rule_report_t report;
    report.tag = tag;
    report.frames_log2 = frames_log2;
    report.show_time = tag + window_length(frames_log2) - 1 + d_report;
    return report;
  endfunction

  // Reports that the length-change rule gives from the starting report up to a time. Each
  // write keeps the windows whose report shows by the cycle after it and starts the new
  // length at the first aligned tag at or after T - D_START.
  function void rule_expected(longint until_time, ref rule_report_t reports[$]);
    int frames_log2 = rule_start.frames_log2;
    longint next = rule_start.tag + window_length(frames_log2);
    reports = {rule_start};
    foreach (rule_writes[i]) begin
      longint write_time = rule_writes[i].write_time;
      while (next + window_length(frames_log2) - 1 <= write_time + 1 - d_report) begin
        reports.push_back(rule_report(next, frames_log2));
        next += window_length(frames_log2);
      end
      frames_log2 = rule_writes[i].frames_log2;
      next = boundary(write_time - d_start, frames_log2);
    end
    while (next + window_length(frames_log2) - 1 + d_report <= until_time) begin
      reports.push_back(rule_report(next, frames_log2));
      next += window_length(frames_log2);
    end
  endfunction

  // First report that the rule expects to show after a time, if nothing is written meanwhile
  function rule_report_t rule_next(longint after_time);
    rule_report_t reports[$];
    rule_expected(after_time + 4 * window_length(6), reports);
    foreach (reports[i]) if (reports[i].show_time > after_time) return reports[i];
    return reports[$];
  endfunction

  // Report that a read completing at a time returns
  function rule_report_t rule_shown(longint read_time, const ref rule_report_t reports[$]);
    rule_report_t shown = reports[0];
    foreach (reports[i]) if (reports[i].show_time <= read_time) shown = reports[i];
    return shown;
  endfunction

  // POWER_FRAMES reads the new value from the cycle after the write
  function int rule_frames(longint read_time);
    int frames_log2 = rule_start.frames_log2;
    foreach (rule_writes[i]) if (rule_writes[i].write_time < read_time)
      frames_log2 = rule_writes[i].frames_log2;
    return frames_log2;
  endfunction

  // Read a power register and keep the read; a new POWER_TAG queues the whole set
  task rule_read(bit [11:0] addr, string label);
    rule_read_t read;
    env.read_reg(addr, read.value);
    read.read_time = env.model.time_at(env.apb.done_cycle);
    read.addr = addr;
    read.label = label;
    rule_reads.push_back(read);
    $fwrite(rule_fd, "read %0d %0d %0d\n", read.read_time, addr, read.value);
    if (addr != REG_POWER_TAG || read.value == rule_tag_seen) return;
    rule_tag_seen = read.value;
    for (int u = 0; u < env.n_user; u++) begin
      rule_pending.push_back(REG_POWER_MAIN + 12'(8 * u));
      rule_pending.push_back(REG_POWER_CANC + 12'(8 * u));
    end
    rule_pending.push_back(REG_POWER_TAG);
  endtask

  task rule_write(int frames_log2, string label);
    rule_write_t write;
    env.write_reg(REG_POWER_FRAMES, 32'(frames_log2));
    write.write_time = env.model.time_at(env.apb.done_cycle);
    write.frames_log2 = frames_log2;
    rule_writes.push_back(write);
    $fwrite(rule_fd, "write %0d %0d\n", write.write_time, frames_log2);
    dln_report::note($sformatf("%s: POWER_FRAMES %0d written at TIME %0d", label, frames_log2,
                               write.write_time));
  endtask

  // Poll POWER_TAG and read the set after each change until a time. With room set, stop early
  // enough that an access can still be started to complete at that time.
  task rule_poll(longint until_time, bit room, string label);
    longint until_cycle = env.model.cycle_of(until_time);
    forever begin
      if (room && longint'(env.cycle()) + 2 * call_latency >= until_cycle) break;
      if (!room && env.time_now() >= until_time) break;
      rule_read(rule_pending.size() > 0 ? rule_pending.pop_front() : REG_POWER_TAG, label);
    end
  endtask

  // Complete a read, or a POWER_FRAMES write, in the cycle whose TIME is given
  task rule_access_at(bit write, bit [11:0] addr, int frames_log2, longint sample_time,
                      string label);
    longint done_cycle = env.model.cycle_of(sample_time);
    void'(dln_report::check(longint'(env.cycle()) < done_cycle - call_latency, $sformatf(
                            "%s: access for TIME %0d set up too late", label, sample_time)));
    while (longint'(env.cycle()) < done_cycle - call_latency) @(posedge env.sys.clk);
    if (write) rule_write(frames_log2, label);
    else rule_read(addr, label);
    dln_report::check_eq(env.apb.done_cycle, done_cycle, $sformatf(
                         "%s: completion cycle of the access for TIME %0d", label, sample_time));
  endtask

  // Write at a time, read back at once, and watch the first reports of the new length
  task rule_step(string label, longint write_time, int frames_log2, int watched = 2);
    rule_report_t reports[$];
    longint until_time = -1;
    int count = 0;
    rule_poll(write_time, 1, label);
    rule_access_at(1, REG_POWER_FRAMES, frames_log2, write_time, label);
    rule_read(REG_POWER_TAG, label);
    rule_read(REG_POWER_FRAMES, label);
    rule_read(REG_POWER_MAIN, label);
    rule_read(REG_POWER_CANC, label);

    // Watch until the set of the last watched report has been read
    rule_expected(write_time + (watched + 2) * window_length(frames_log2) + d_report, reports);
    foreach (reports[i]) begin
      if (reports[i].tag < write_time - d_start || count >= watched) continue;
      until_time = reports[i].show_time;
      count++;
    end
    rule_poll(until_time + 8 * env.n_user + 16, 0, label);
  endtask

  // Every read against the report that the rule expects at its time, and the tags seen in order
  function void rule_check();
    rule_report_t reports[$];
    rule_values_t values[longint];
    longint tag_horizon = 0;
    longint expected_tags[$];
    longint seen_tags[$];
    string expected_list = "";
    string seen_list = "";
    int mismatches = 0;
    bit same;
    take_taps();
    foreach (rule_reads[i]) if (rule_reads[i].addr == REG_POWER_TAG)
      tag_horizon = rule_reads[i].read_time;
    rule_expected(tag_horizon, reports);

    // Expected values of every report from the tapped words
    foreach (reports[i]) begin
      longint unsigned main_total[MAX_USER];
      longint unsigned canc_total[MAX_USER];
      rule_values_t value;
      string line = "";
      void'(tapped_sums($sformatf("rule report %0d", reports[i].tag), reports[i].frames_log2,
                        reports[i].tag, main_total, canc_total));
      for (int u = 0; u < env.n_user; u++) begin
        value.main_mean[u] = main_total[u] >> (reports[i].frames_log2 + 5);
        value.canc_mean[u] = canc_total[u] >> (reports[i].frames_log2 + 5);
        line = {line, $sformatf(" %0d/%0d", value.main_mean[u], value.canc_mean[u])};
      end
      values[reports[i].tag] = value;
      expected_tags.push_back(reports[i].tag);
      expected_list = {expected_list, $sformatf(" %0d", reports[i].tag)};
      dln_report::note($sformatf("rule: report tag %0d, 2^%0d frames, shows at TIME %0d, main/canc%s",
                                 reports[i].tag, reports[i].frames_log2, reports[i].show_time, line));
    end

    // Compare every read
    foreach (rule_reads[i]) begin
      rule_read_t read = rule_reads[i];
      rule_report_t shown = rule_shown(read.read_time, reports);
      longint unsigned expected;
      string what;
      if (read.addr == REG_POWER_TAG) begin
        expected = longint'(shown.tag[31:0]);
        what = "POWER_TAG";
        if (seen_tags.size() == 0 || seen_tags[$] != longint'(read.value)) begin
          seen_tags.push_back(longint'(read.value));
          seen_list = {seen_list, $sformatf(" %0d", read.value)};
        end
      end else if (read.addr == REG_POWER_FRAMES) begin
        expected = longint'(rule_frames(read.read_time));
        what = "POWER_FRAMES";
      end else begin
        int u = int'(read.addr - REG_POWER_MAIN) / 8;
        bit canc = ((read.addr - REG_POWER_MAIN) % 8) != 0;
        expected = canc ? values[shown.tag].canc_mean[u] : values[shown.tag].main_mean[u];
        what = $sformatf("%s[%0d]", canc ? "POWER_CANC" : "POWER_MAIN", u);
      end
      dln_report::checks++;
      if (read.value == expected) continue;
      mismatches++;
      dln_report::error($sformatf(
                        "rule, %s: %s read at TIME %0d returned %0d, expected %0d (report tag %0d, 2^%0d frames, shows at TIME %0d)",
                        read.label,
                        what,
                        read.read_time,
                        read.value,
                        expected,
                        shown.tag,
                        shown.frames_log2,
                        shown.show_time
                        ));
    end

    // Compare the reports seen with the rule's list, tag bits 31:0
    foreach (expected_tags[i]) expected_tags[i] = longint'(expected_tags[i][31:0]);
    same = seen_tags.size() == expected_tags.size();
    foreach (seen_tags[i]) if (same && seen_tags[i] != expected_tags[i]) same = 0;
    void'(dln_report::check(same, $sformatf(
                            "rule: POWER_TAG showed%s, the rule expects%s", seen_list, expected_list)));
    dln_report::measure("power_rule_writes", real'(rule_writes.size()));
    dln_report::measure("power_rule_reports", real'(reports.size()));
    dln_report::measure("power_rule_reads", real'(rule_reads.size()));
    dln_report::measure("power_rule_mismatches", real'(mismatches));
  endfunction

  // POWER_FRAMES writes on each side of the rule's boundaries, and reads in the report cycle
  task check_length_rule(longint last_report);
    rule_report_t next;
    longint frame;
    longint call_cycle;
    bit [11:0] registers[$];
    rule_fd = $fopen("power_rule.txt", "w");
    $fwrite(rule_fd, "meta %0d %0d\n", d_start, d_report);
    $fwrite(rule_fd, "start %0d %0d\n", last_report, 6);
    rule_start = rule_report(last_report, 6);
    rule_tag_seen = last_report[31:0];

    // Measure the call-to-completion latency of one read
    @(posedge env.sys.clk);
    call_cycle = longint'(env.cycle());
    rule_read(REG_POWER_TAG, "latency");
    call_latency = longint'(env.apb.done_cycle) - call_cycle;

    // Keep the reports that show in the cycle of the write and in the cycle after it
    dln_report::note("ctl_power: length-change rule");
    next = rule_next(env.time_now() + 200);
    rule_step("report in the write cycle", next.show_time, 5);
    next = rule_next(env.time_now() + 200);
    rule_step("report in the cycle after the write", next.show_time - 1, 4);

    // Discard a measurement that has ended but whose report would show two cycles later
    next = rule_next(env.time_now() + 200);
    rule_step("report two cycles after the write", next.show_time - 2, 5);

    // Start the new length at a window that begins exactly at T - D_START
    frame = boundary(env.time_now() + 200 - d_start, 4);
    if (frame % window_length(5) == 0) frame += window_length(4);
    rule_step("shorter, window at T - D_START", frame + d_start, 4);
    frame = boundary(env.time_now() + 200 - d_start, 5);
    rule_step("longer, window at T - D_START", frame + d_start, 5);

    // Discard a window that begins one sample before T - D_START
    frame = boundary(env.time_now() + 200 - d_start, 5);
    rule_step("shorter, window one before T - D_START", frame + d_start + 1, 4);
    frame = boundary(env.time_now() + 200 - d_start, 4);
    rule_step("same length, window one before T - D_START", frame + d_start + 1, 4);

    // Two writes 11 cycles apart: the second discards the window that the first started
    frame = boundary(env.time_now() + 200 - d_start, 5);
    rule_poll(frame + d_start - 10, 1, "first of two writes");
    rule_access_at(1, REG_POWER_FRAMES, 5, frame + d_start - 10, "first of two writes");
    rule_step("second of two writes", frame + d_start + 1, 4);

    // Read every power register in the cycle before a report and in its cycle
    registers.push_back(REG_POWER_TAG);
    for (int u = 0; u < env.n_user; u++) begin
      registers.push_back(REG_POWER_MAIN + 12'(8 * u));
      registers.push_back(REG_POWER_CANC + 12'(8 * u));
    end
    foreach (registers[i])
    for (int late = 0; late < 2; late++) begin
      string label = $sformatf("read of 0x%03h in the %s", registers[i],
                               late ? "report cycle" : "cycle before the report");
      next = rule_next(env.time_now() + 100);
      rule_poll(next.show_time - 1 + late, 1, label);
      rule_access_at(0, registers[i], 0, next.show_time - 1 + late, label);
    end

    // Return to 2^6 frames
    rule_step("back to 2^6 frames", env.time_now() + 100, 6, 1);
    $fclose(rule_fd);
    rule_check();
  endtask

  // Beam weights: a sum of two lanes, a steered beam, half of a third lane, nothing
  task load_beams(int fd);
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    logic [31:0] region[dln_scene_pkg::REGION_WORDS];
    host = new(env.n_elem);
    for (int b = 0; b < env.n_user; b++) begin
      foreach (vector[e]) vector[e] = 0;
      if (b == 0) begin
        vector[signal_lane] = UNITY_Q14;
        vector[interferer_lane] = UNITY_Q14;
      end else if (b == 2) begin
        vector[half_lane] = UNITY_Q14 >> 1;
      end
      dln_env::flat_table(vector, words);
      if (b == 1) begin
        host.quiescent(0.3, (env.n_elem == 32) ? -0.2 : 0.0, region);
        for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) words[k][e] = region[32*k+e];
      end
      if (b != 3) env.load_user(b, words);
      for (int k = 0; k < N_SUB; k++) for (int e = 0; e < MAX_ELEM; e++) $fwrite(fd, "%h\n", (
          b == 3) ? 32'h0 : words[k][e]);
    end
  endtask

  // Auxiliary beam 0 passes the interferer's lane
  task load_aux_interferer();
    bit [31:0] vector[MAX_ELEM];
    bit [31:0] words[N_SUB][MAX_ELEM];
    foreach (vector[e]) vector[e] = (e == interferer_lane) ? UNITY_Q14 : 0;
    dln_env::flat_table(vector, words);
    env.load_aux(0, words);
  endtask

  virtual task run();
    int fd;
    longint tag;
    longint switch_time;
    longint write_time;
    longint reset_time[MAX_USER];
    longint post_time = -1;
    bit [31:0] value;
    bit [31:0] held;
    int samples = 265000;
    longint started = longint'(env.cycle());

    d_start = (env.n_elem == 32) ? 53 : 51;
    d_report = (env.n_elem == 32) ? 71 : 68;
    signal_lane = 1;
    interferer_lane = 2;
    half_lane = 3 % env.n_elem;
    reports_fd = $fopen("power_reports.txt", "w");
    windows_fd = $fopen("power_windows.bin", "wb");
    $fwrite(reports_fd, "meta %0d %0d %0d %0d\n", env.n_elem, env.n_user, signal_lane,
            interferer_lane);

    // Lanes of different levels, a sync time 1024 samples before a 16384 boundary whose low
    // word is not zero, so that the first report differs from the reset value of POWER_TAG
    sync_time = 64'h0000_0001_0000_4000 - 1024;
    dln_report::note($sformatf("ctl_power: generating %0d samples per lane", samples));
    env.lanes.resize(samples);
    for (int e = 0; e < env.n_elem; e++) begin
      real rms = (e == signal_lane) ? 1000.0 : (e == interferer_lane) ? 2000.0 :
          (e == half_lane) ? 3000.0 : 500.0;
      env.lanes.fill_noise(e, rms, env.rng);
    end
    env.lanes.mark_all(mark_at);
    env.reset();
    env.wait_init();
    env.tap_clear();
    void'(dln_report::check(dln_tap_pkg::comb_taps == 1 && dln_tap_pkg::canc_taps == 1, $sformatf(
                            "stage taps bound %0d and %0d times, expected once each",
                            dln_tap_pkg::comb_taps,
                            dln_tap_pkg::canc_taps
                            )));
    dln_tap_pkg::capture = 1'b1;
    fork
      drain_taps();
    join_none
    build_map();
    expect_reg(REG_POWER_FRAMES, 10, "POWER_FRAMES after reset");
    for (int u = 0; u < env.n_user; u++) begin
      expect_reg(REG_POWER_MAIN + 12'(8 * u), 0, $sformatf("POWER_MAIN[%0d] after reset", u));
      expect_reg(REG_POWER_CANC + 12'(8 * u), 0, $sformatf("POWER_CANC[%0d] after reset", u));
    end
    env.set_sync_time(sync_time);
    fd = $fopen("power_weights.txt", "w");
    load_beams(fd);
    $fclose(fd);
    load_aux_interferer();
    align();
    switch_time = env.commit_time(128);
    env.commit_ok(env.all_user_targets() & ~32'(8) | (32'(1) << TGT_AUX), switch_time, 8'd1);

    // Nothing is reported before the first whole measurement
    tag = boundary(env.model.timelines[$].sync_time, 10);
    void'(dln_report::check(tag > switch_time, "the first measurement starts before the commit"));
    env.wait_time(tag + 8000);
    expect_reg(REG_POWER_TAG, 0, "POWER_TAG inside the first measurement");
    expect_reg(REG_POWER_MAIN, 0, "POWER_MAIN inside the first measurement");

    // Two measurements of 1024 frames
    dln_report::note("ctl_power: 1024-frame measurements");
    wait_report("n10 first", 10, tag);
    wait_report("n10 second", 10, tag + 16384);

    // Change the length mid-measurement: that measurement is dropped
    env.wait_time(tag + 2 * 16384 + 5000 + 500);
    env.write_reg(REG_POWER_FRAMES, 6);
    write_time = env.model.time_at(env.apb.done_cycle);
    dln_report::note($sformatf("ctl_power: POWER_FRAMES 6 written at TIME %0d", write_time));
    tag = boundary(write_time - d_start, 6);
    for (int i = 0; i < 4; i++) wait_report($sformatf("n6 %0d", i), 6, tag + 1024 * i);
    tag += 4096;

    // Re-sync mid-measurement: the first report is the first whole one of the new timeline
    dln_report::note("ctl_power: re-sync");
    env.wait_time(tag + 500);
    env.set_sync_time(64'h0000_0002_0000_2000 - 512);
    env.lanes.mark_all(int'(env.lanes.link_time) + 200);
    env.pulse_sync();
    env.wait_running();
    tag = boundary(env.model.timelines[$].sync_time + 256, 6);
    for (int i = 0; i < 3; i++) wait_report($sformatf("resync %0d", i), 6, tag + 1024 * i);
    tag += 3072;

    // Beam 0 adapts on the interferer's lane; its canceller output drops to the signal lane
    dln_report::note("ctl_power: beam 0 adapts");
    enabled[0] = 1'b1;
    adapt(0, 1, 1, 8, 0, 32'h1, reset_time[0]);
    // Wait for a post at least 80 rounds after the reset, when every subband has a solution
    while (post_time < 0 && env.time_now() < reset_time[0] + 200 * ROUND) begin
      env.wait_cycles(ROUND);
      env.read_reg(REG_POSTS, value);
      if (value == 0) continue;
      env.read_reg(REG_HELD, held);
      dln_report::note($sformatf("beam 0 posted %0d rounds after its reset, %0d subbands held",
                                 (env.time_now() - reset_time[0]) / ROUND, held));
      if (env.time_now() >= reset_time[0] + 80 * ROUND) begin
        post_time = env.time_now();
        dln_report::check_eq(held, 0, "HELD[0] at the post used for the measurement");
      end
    end
    void'(dln_report::check(post_time >= 0, "beam 0 never posted 80 to 200 rounds after its reset"));
    dln_report::measure("power_first_post_rounds", real'(post_time - reset_time[0]) / ROUND);
    converged_from = boundary(post_time + 256, 6);
    last_tag = 32'(converged_from - 1024);
    tag = converged_from;
    for (int i = 0; i < 3; i++) wait_report($sformatf("adapted %0d", i), 6, tag + 1024 * i);

    // Length changes placed on the rule's boundaries
    check_length_rule(tag + 2048);
    $fclose(reports_fd);
    $fclose(windows_fd);
    dln_tap_pkg::capture = 1'b0;

    // Check that every report was compared exactly
    dln_report::measure("power_exact_compared", real'(exact_compared));
    dln_report::measure("power_exact_mismatches", real'(exact_mismatches));
    dln_report::check_eq(exact_compared, 2 * env.n_user * reports,
                         "power registers compared with the tapped sums");
    dln_report::measure("power_cycles", real'(longint'(env.cycle()) - started));
  endtask
endclass

`DLN_TEST(ctl_power)
