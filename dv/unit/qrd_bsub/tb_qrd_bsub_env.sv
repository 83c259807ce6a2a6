// Back-substitution test environment

module tb_qrd_bsub_env
  import dln_pkg::*;
  import dln_qrd_pkg::*;
  import tb_qrd_bsub_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    parameter string       NAME   = "large"
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned N_OFF = N_AUX - 1;
  localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1;
  localparam int unsigned ROW_IDX_W = $clog2(N_AUX);
  localparam int unsigned ROUND = QRD_N_PASS * QRD_N_SLOT;
  localparam int unsigned MAX_PRINT = 20;
  localparam int unsigned PROGRESS = 200;
  localparam int RESET_IN_SOLVE = 1;
  localparam int RESET_IN_CAPTURE = 2;

  // The mean deviation of each weight part from the documented rounding of the float
  // solution must stay within BIAS_LIMIT of a weight LSB. A rounding fault at the Q4.14
  // step moves it by a quarter LSB and a changed tie rule by an eighth. The standard error
  // must be at most a sixth of the limit, so that a pass does not rest on sampling luck.
  localparam real BIAS_LIMIT = 1.0 / 32.0;
  localparam real BIAS_SE_LIMIT = BIAS_LIMIT / 6.0;
  localparam real BOUND_SLACK = 1.0e-6;
  localparam real TIGHT_BOUND = 2.0;

  // Largest positive weight part
  localparam real WGT_END = 32767.0;

  // Every reciprocal of a solved diagonal must lie within RECIP_REL_LIMIT of the exact value,
  // the bound of the microarchitecture document (Solver back-substitution). The weight gain of
  // the last selected rows, whose elements are z times the reciprocal, must stay within it too,
  // with a standard error of at most a sixth of it. RECIP_MIN_VALUES keeps the figures from
  // resting on a few values.
  localparam real RECIP_REL_LIMIT = 1.0 / 8192.0;
  localparam real GAIN_SE_LIMIT = RECIP_REL_LIMIT / 6.0;
  localparam int unsigned RECIP_MIN_VALUES = 1000;

  // Solver-side ports
  logic                                     rst_n;
  logic                                     cap_valid;
  logic                                     cap_bank;
  logic                                     cap_slot;
  logic         [ ROW_IDX_W-1:0]            cap_row;
  logic signed  [   QRD_R_W-1:0]            cap_diag;
  dln_qrd_cpx_t [     N_OFF-1:0]            cap_off;
  dln_qrd_cpx_t                             cap_z;
  logic                                     start;
  logic         [    USER_W-1:0]            start_beam;
  logic         [QRD_PAIR_W-1:0]            start_pair;
  logic         [    N_USER-1:0][N_AUX-1:0] aux_sel;
  logic         [QRD_DIAG_W-1:0]            r_floor;
  logic                                     done;
  logic         [    USER_W-1:0]            done_beam;
  logic         [     SUB_W-1:0]            done_subband;
  logic                                     done_held;
  dln_wgt_t     [     N_AUX-1:0]            done_weight;

  dln_qrd_bsub #(
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cap_valid_i   (cap_valid),
      .cap_bank_i    (cap_bank),
      .cap_slot_i    (cap_slot),
      .cap_row_i     (cap_row),
      .cap_diag_i    (cap_diag),
      .cap_off_i     (cap_off),
      .cap_z_i       (cap_z),
      .start_i       (start),
      .start_beam_i  (start_beam),
      .start_pair_i  (start_pair),
      .aux_sel_i     (aux_sel),
      .r_floor_i     (r_floor),
      .done_o        (done),
      .done_beam_o   (done_beam),
      .done_subband_o(done_subband),
      .done_held_o   (done_held),
      .done_weight_o (done_weight)
  );

  // Stimulus and bookkeeping
  bsub_pair pairs[$];
  bsub_pair in_flight[$];
  mailbox #(bsub_pair) started = new();
  longint edge_count = 0;
  int unsigned errors = 0;
  int unsigned printed = 0;
  bit driving = 1'b1;
  int result_file;
  bit reset_seen = 1'b0;
  int protect_beam[2] = '{0, 0};

  // Figures
  int unsigned solved = 0;
  int unsigned held_seen = 0;
  int unsigned aborted = 0;
  int unsigned resets = 0;
  int unsigned dropped = 0;
  longint max_latency = 0;
  real worst_ratio = 0.0;
  real worst_error = 0.0;
  int unsigned parts = 0;
  int unsigned tight_parts = 0;
  int unsigned exact_parts = 0;
  int unsigned exact_wrong = 0;
  int unsigned near_parts = 0;
  int unsigned completed = 0;
  bsub_mean bias_float[2];
  bsub_mean bias_ideal[2];
  bsub_mean rounding_only[2];

  // Reciprocal figures, one sample per distinct diagonal
  bit used_diag[int];
  bit recip_seen[int];
  int recip_history[$];
  int unsigned recip_over = 0;
  real recip_ulp_low = 0.0;
  real recip_ulp_high = 0.0;
  real recip_rel_worst = 0.0;
  bsub_mean recip_ulp;
  bsub_mean recip_rel;

  // Weight gain against the float solution: all parts of the bias set, and its last rows
  real gain_cross[2] = '{0.0, 0.0};
  real gain_power[2] = '{0.0, 0.0};
  real gain_error_sq[2] = '{0.0, 0.0};
  int unsigned gain_parts[2] = '{0, 0};

  always @(posedge clk_i) edge_count <= edge_count + 1;

  function automatic void fail(input string message);
    errors++;
    if (printed < MAX_PRINT) begin
      printed++;
      $display("ERROR %s edge %0d: %s", NAME, edge_count, message);
    end
  endfunction

  // Read the problems written by prep.py
  task automatic read_stimulus();
    int fd;
    int code;
    int count;
    string file;
    file = $sformatf("stim_%s.txt", NAME);
    fd   = $fopen(file, "r");
    if (fd == 0) $fatal(1, "%s not found, run prep.py first", file);
    code = $fscanf(fd, " %d", count);
    if (code != 1) $fatal(1, "%s has no pair count", file);
    for (int i = 0; i < count; i++) begin
      bsub_pair pair = new();
      pair.index = i;
      if (!pair.read(fd, N_AUX)) $fatal(1, "%s: pair %0d does not parse", file, i);
      pairs.push_back(pair);
    end
    $fclose(fd);
    $display("tb %s: read %0d pairs", NAME, pairs.size());

    // Note the diagonals that a solve inverts
    foreach (pairs[n]) begin
      for (int s = 0; s < 2; s++) begin
        bsub_problem problem = pairs[n].problem[s];
        for (int a = 0; a < N_AUX; a++) begin
          if (problem.selected[a] && !problem.held) used_diag[problem.diag[a]] = 1'b1;
        end
      end
    end
    $display("tb %s: %0d distinct diagonals to invert", NAME, used_diag.size());
  endtask

  // Clear the capture and start pulses and stir the selections of idle beams
  function automatic void idle_inputs();
    cap_valid = 1'b0;
    cap_bank = 1'b0;
    cap_slot = 1'b0;
    cap_row = '0;
    cap_diag = '0;
    cap_off = '0;
    cap_z = '0;
    start = 1'b0;
    start_beam = '0;
    start_pair = '0;
    for (int u = 0; u < N_USER; u++) begin
      if (u != protect_beam[0] && u != protect_beam[1]) begin
        aux_sel[u] = N_AUX'($urandom);
      end
    end
  endfunction

  // Wait for the falling edge before the rising edge that samples what is driven next
  task automatic goto_edge(input longint target);
    if (target - 1 < edge_count) begin
      $fatal(1, "%s: schedule asks for edge %0d at edge %0d", NAME, target, edge_count);
    end
    while (edge_count < target - 1) begin
      @(negedge clk_i);
      idle_inputs();
    end
  endtask

  // Drive one captured row
  function automatic void drive_row(input bsub_pair pair, input int slot, input int row);
    bsub_problem problem = pair.problem[slot];
    cap_valid = 1'b1;
    cap_bank  = pair.pair[0];
    cap_slot  = slot[0];
    cap_row   = ROW_IDX_W'(row);
    cap_diag  = QRD_R_W'(problem.diag[row]);
    for (int k = 0; k < N_OFF; k++) begin
      cap_off[k].re = QRD_R_W'(problem.off_re[row*N_OFF+k]);
      cap_off[k].im = QRD_R_W'(problem.off_im[row*N_OFF+k]);
    end
    cap_z.re = QRD_R_W'(problem.z_re[row]);
    cap_z.im = QRD_R_W'(problem.z_im[row]);
  endfunction

  // Pull reset for a few cycles from this falling edge
  task automatic pulse_reset(input int cycles, output longint release_edge);
    idle_inputs();
    rst_n = 1'b0;
    reset_seen = 1'b1;
    resets++;
    repeat (cycles) @(negedge clk_i);
    idle_inputs();
    rst_n = 1'b1;
    release_edge = edge_count + 1;
  endtask

  // Drive the pairs on the solver's capture schedule
  initial begin : drive
    longint base;
    longint release_edge;
    bit after_reset;
    read_stimulus();
    result_file = $fopen($sformatf("result_%s.txt", NAME), "w");
    foreach (bias_float[i]) begin
      bias_float[i] = new();
      bias_ideal[i] = new();
      rounding_only[i] = new();
    end
    recip_ulp = new();
    recip_rel = new();
    rst_n = 1'b0;
    r_floor = QRD_DIAG_W'(32'h800);
    aux_sel = '0;
    @(negedge clk_i);
    idle_inputs();
    repeat (6) @(negedge clk_i);

    // Release reset with the first row on the first edge after it
    rst_n = 1'b1;
    release_edge = edge_count + 1;
    after_reset = 1'b1;
    base = 0;

    foreach (pairs[n]) begin
      bsub_pair pair;
      longint   offset;
      pair   = pairs[n];
      offset = longint'(pair.beam * N_SUB + 2 * pair.pair);
      if (after_reset) begin
        base = release_edge - offset;
        after_reset = 1'b0;
      end else begin
        base += longint'(ROUND) * (1 + pair.gap);
      end

      goto_edge(base + offset);
      protect_beam[1] = protect_beam[0];
      protect_beam[0] = pair.beam;
      aux_sel[pair.beam] = N_AUX'(pair.aux_sel);
      r_floor = QRD_DIAG_W'(pair.r_floor);

      // Capture two problems row by row, one pass apart, and start on the last row
      for (int row = 0; row < N_AUX && !after_reset; row++) begin
        for (int slot = 0; slot < 2 && !after_reset; slot++) begin
          goto_edge(base + offset + row * QRD_N_SLOT + slot);
          if (pair.reset == RESET_IN_CAPTURE && 2 * row + slot == pair.reset_at) begin
            pulse_reset(pair.reset_len, release_edge);
            after_reset = 1'b1;
            dropped++;
          end else begin
            drive_row(pair, slot, row);
          end
          if (!after_reset && row == N_AUX - 1 && slot == 1) begin
            start = 1'b1;
            start_beam = USER_W'(pair.beam);
            start_pair = QRD_PAIR_W'(pair.pair);
            pair.start_edge = edge_count + 1;
            void'(started.try_put(pair));
          end
        end
      end

      // Reset in the middle of the solve, then capture on the first edge after it
      if (pair.reset == RESET_IN_SOLVE) begin
        goto_edge(pair.start_edge + pair.reset_at);
        pulse_reset(pair.reset_len, release_edge);
        after_reset = 1'b1;
      end

      if ((n + 1) % PROGRESS == 0) begin
        $display("tb %s: %0d of %0d pairs driven, %0d problems checked, %0d errors", NAME, n + 1,
                 pairs.size(), solved, errors);
      end
    end

    // Let the last pair finish
    goto_edge(edge_count + 2 * ROUND);
    driving = 1'b0;
  end

  // Add one weight part to a gain sum
  function automatic void add_gain(input int set, input real error, input real want);
    gain_cross[set] += error * want;
    gain_power[set] += want * want;
    gain_error_sq[set] += error * error;
    gain_parts[set]++;
  endfunction

  // Fit the weight gain of one set, with its standard error
  function automatic void fit_gain(input int set, output real gain, output real std_error);
    real residual;
    gain = gain_power[set] > 0.0 ? gain_cross[set] / gain_power[set] : 0.0;
    if (gain_parts[set] < 2) begin
      std_error = 1.0e9;
      return;
    end
    residual  = gain_error_sq[set] - 2.0 * gain * gain_cross[set] + gain * gain * gain_power[set];
    residual  = residual > 0.0 ? residual / real'(gain_parts[set] - 1) : 0.0;
    std_error = $sqrt(residual / gain_power[set]);
  endfunction

  // Compare a reciprocal with 1 / value, in the binade of the mantissa
  function automatic void check_recip(input int value, input int mantissa);
    real product;
    real power;
    real rel;
    real ulp;
    int  scale;
    if (mantissa <= 0) begin
      recip_over++;
      fail($sformatf("reciprocal of %0d is %0d", value, mantissa));
      return;
    end
    product = real'(mantissa) * real'(value);
    scale = $rtoi($floor($ln(product) / $ln(2.0) + 0.5));
    power = 2.0 ** real'(scale);
    rel = product / power - 1.0;
    ulp = real'(mantissa) - power / real'(value);
    if (rel > RECIP_REL_LIMIT || rel < -RECIP_REL_LIMIT) begin
      recip_over++;
      fail($sformatf(
           "reciprocal of %0d: mantissa %0d, relative error %.3e, limit %.3e",
           value,
           mantissa,
           rel,
           RECIP_REL_LIMIT
           ));
    end
    if (recip_seen.exists(value)) return;
    recip_seen[value] = 1'b1;
    recip_ulp.add(ulp);
    recip_rel.add(rel);
    if (ulp < recip_ulp_low) recip_ulp_low = ulp;
    if (ulp > recip_ulp_high) recip_ulp_high = ulp;
    if ((rel < 0.0 ? -rel : rel) > recip_rel_worst) recip_rel_worst = rel < 0.0 ? -rel : rel;
  endfunction

  // Pair each diagonal at the reciprocal's input with its output QRD_RECIP_LAT cycles later
  always @(negedge clk_i) begin
    recip_history.push_back(int'(dut.u_recip.value_i));
    if (recip_history.size() > QRD_RECIP_LAT) begin
      int value;
      value = recip_history.pop_front();
      if (used_diag.exists(value)) check_recip(value, int'(dut.u_recip.recip_o));
    end
  end

  // Compare one solution with the float solution of the same R and z
  function automatic void check_solution(input bsub_pair pair, input int slot);
    bsub_problem problem = pair.problem[slot];
    int last_selected = -1;
    for (int a = 0; a < N_AUX; a++) begin
      if (problem.selected[a]) last_selected = a;
    end
    if (done_held !== problem.held) begin
      fail($sformatf(
           "pair %0d slot %0d: held %0b, expected %0b", pair.index, slot, done_held, problem.held));
      return;
    end
    $fwrite(result_file, "%0d %0d %0d", pair.index, slot, done_held);
    for (int a = 0; a < N_AUX; a++) begin
      $fwrite(result_file, " %0d %0d", int'($signed(done_weight[a].re)), int'($signed
              (done_weight[a].im)));
    end
    $fwrite(result_file, "\n");
    if (problem.held) begin
      held_seen++;
      return;
    end
    for (int a = 0; a < N_AUX; a++) begin
      int hw[2];
      real want[2];
      real bound[2];
      int ideal[2];
      hw[0] = int'($signed(done_weight[a].re));
      hw[1] = int'($signed(done_weight[a].im));
      want[0] = problem.want_re[a];
      want[1] = problem.want_im[a];
      bound[0] = problem.bound_re[a];
      bound[1] = problem.bound_im[a];
      ideal[0] = problem.ideal_re[a];
      ideal[1] = problem.ideal_im[a];
      if (!problem.selected[a]) begin
        if (hw[0] != 0 || hw[1] != 0) begin
          fail($sformatf(
               "pair %0d slot %0d: weight %0d is (%0d, %0d), not selected",
               pair.index,
               slot,
               a,
               hw[0],
               hw[1]
               ));
        end
        continue;
      end
      for (int part = 0; part < 2; part++) begin
        real error = real'(hw[part]) - want[part];
        real size = error < 0.0 ? -error : error;

        // Check a part that must saturate for its exact value
        if (bound[part] == 0.0) begin
          exact_parts++;
          if (hw[part] != int'(want[part])) begin
            exact_wrong++;
            fail($sformatf(
                 "pair %0d slot %0d weight %0d part %0d: %0d, must saturate to %0d",
                 pair.index,
                 slot,
                 a,
                 part,
                 hw[part],
                 int'(want[part])
                 ));
          end
          continue;
        end
        if ((want[part] < 0.0 ? -want[part] : want[part]) + bound[part] >= WGT_END) begin
          near_parts++;
        end

        if (size > bound[part] + BOUND_SLACK) begin
          fail($sformatf(
               "pair %0d slot %0d weight %0d part %0d: %0d, float %.3f, error %.3f LSB, bound %.3f",
               pair.index,
               slot,
               a,
               part,
               hw[part],
               want[part],
               error,
               bound[part]
               ));
        end
        parts++;
        if (size / bound[part] > worst_ratio) worst_ratio = size / bound[part];
        if (bound[part] <= TIGHT_BOUND) begin
          tight_parts++;
          if (size > worst_error) worst_error = size;
        end
        if (problem.in_bias[a]) begin
          bias_float[part].add(error);
          bias_ideal[part].add(real'(hw[part] - ideal[part]));
          rounding_only[part].add(real'(ideal[part]) - want[part]);
          add_gain(0, error, want[part]);
          if (a == last_selected) add_gain(1, error, want[part]);
        end
      end
    end
  endfunction

  // Match each solution to the pair in flight
  initial begin : monitor
    forever begin
      bsub_pair pair;
      @(negedge clk_i);
      while (started.try_get(pair)) in_flight.push_back(pair);

      if (reset_seen || !rst_n) begin
        reset_seen = 1'b0;
        aborted += in_flight.size();
        in_flight.delete();
      end
      if (!rst_n) begin
        if (done !== 1'b0) fail("done during reset");
        continue;
      end

      if (done === 1'b1) begin
        int found;
        int slot;
        found = -1;
        slot  = int'(done_subband[0]);
        foreach (in_flight[k]) begin
          if (in_flight[k].beam == int'(done_beam) && in_flight[k].pair == int'(done_subband) / 2)
            found = k;
        end
        if (found < 0) begin
          fail($sformatf(
               "done for beam %0d subband %0d with no such pair in flight", done_beam, done_subband
               ));
        end else begin
          pair = in_flight[found];
          if (pair.seen[slot]) begin
            fail($sformatf("pair %0d: second done for subband %0d", pair.index, done_subband));
          end else begin
            pair.seen[slot] = 1'b1;
            solved++;
            if (edge_count - pair.start_edge > max_latency)
              max_latency = edge_count - pair.start_edge;
            check_solution(pair, slot);
          end
          if (pair.seen[0] && pair.seen[1]) begin
            completed++;
            in_flight.delete(found);
          end
        end
      end

      foreach (in_flight[k]) begin
        if (edge_count - in_flight[k].start_edge > longint'(ROUND)) begin
          fail($sformatf(
               "pair %0d not solved within %0d cycles of its start", in_flight[k].index, ROUND));
          in_flight.delete(k);
          break;
        end
      end
    end
  end

  // Report the figures and judge the run
  initial begin : report
    wait (pairs.size() > 0 && !driving);
    if (in_flight.size() != 0) fail($sformatf("%0d pairs still in flight", in_flight.size()));
    if (completed + aborted + dropped != pairs.size()) begin
      fail($sformatf(
           "%0d pairs completed, %0d aborted and %0d dropped of %0d",
           completed,
           aborted,
           dropped,
           pairs.size()
           ));
    end
    if (aborted == 0) fail("no reset landed while a pair was in flight");
    if (dropped == 0) fail("no reset landed while a pair was being captured");
    if (held_seen == 0 || held_seen == solved) fail("the run does not cover both held and solved");
    if (exact_parts == 0 || near_parts == 0) begin
      fail("the run does not reach solutions past the formats and next to their ends");
    end

    $display("tb %s: %0d problems solved (%0d held)", NAME, solved, held_seen);
    $display("tb %s: %0d resets dropped %0d pairs in flight and %0d in capture", NAME, resets,
             aborted, dropped);
    $display("tb %s: longest start to done %0d cycles (limit %0d)", NAME, max_latency, ROUND);
    $display("tb %s: %0d weight parts checked, worst error %.3f of its bound", NAME, parts,
             worst_ratio);
    $display("MEASURE bsub_%s_worst_error_of_bound %.3f", NAME, worst_ratio);
    $display("tb %s: %0d parts with a bound of %.1f LSB or less, worst error %.3f LSB", NAME,
             tight_parts, TIGHT_BOUND, worst_error);
    $display("tb %s: %0d parts past the formats, %0d not saturated as required", NAME, exact_parts,
             exact_wrong);
    $display("tb %s: %0d parts within their bound of an end of Q4.12", NAME, near_parts);
    $display("MEASURE bsub_%s_saturated_parts_wrong %0d", NAME, exact_wrong);
    for (int part = 0; part < 2; part++) begin
      string label;
      label = part == 0 ? "real" : "imaginary";
      $display("tb %s: %s parts, %0d in the bias set, mean error %.4f LSB", NAME, label,
               bias_float[part].count, bias_float[part].mean());
      $display("tb %s: %s parts, documented rounding alone %.4f LSB", NAME, label,
               rounding_only[part].mean());
      $display("tb %s: %s parts, deviation from it %.4f LSB, standard error %.4f, limit %.4f",
               NAME, label, bias_ideal[part].mean(), bias_ideal[part].std_error(), BIAS_LIMIT);
      $display("MEASURE bsub_%s_%s_rounding_bias_lsb %.4f", NAME, part == 0 ? "re" : "im",
               bias_ideal[part].mean());
      if (bias_ideal[part].std_error() > BIAS_SE_LIMIT) begin
        fail($sformatf(
             "%s parts: standard error %.4f LSB is too large to judge a bias of %.4f",
             label,
             bias_ideal[part].std_error(),
             BIAS_LIMIT
             ));
      end
      if (bias_ideal[part].mean() > BIAS_LIMIT || bias_ideal[part].mean() < -BIAS_LIMIT) begin
        fail($sformatf(
             "%s parts: mean deviation %.4f LSB from the documented rounding",
             label,
             bias_ideal[part].mean()
             ));
      end
    end

    // Reciprocal and weight gain
    begin
      real gain[2];
      real gain_se[2];
      fit_gain(0, gain[0], gain_se[0]);
      fit_gain(1, gain[1], gain_se[1]);
      $display(
          "tb %s: reciprocals of %0d distinct diagonals, error %.2f to %.2f LSB of the mantissa, mean %.2f",
          NAME, recip_ulp.count, recip_ulp_low, recip_ulp_high, recip_ulp.mean());
      $display("tb %s: worst relative error %.3e, mean %.3e, limit %.3e, %0d over it", NAME,
               recip_rel_worst, recip_rel.mean(), RECIP_REL_LIMIT, recip_over);
      $display("tb %s: weight gain %.3e over %0d parts of the bias set (standard error %.1e)",
               NAME, gain[0], gain_parts[0], gain_se[0]);
      $display(
          "tb %s: weight gain %.3e over %0d parts of their last selected rows (standard error %.1e), limit %.3e",
          NAME, gain[1], gain_parts[1], gain_se[1], RECIP_REL_LIMIT);
      $display("MEASURE bsub_%s_recip_lsb_low %.2f", NAME, recip_ulp_low);
      $display("MEASURE bsub_%s_recip_lsb_mean %.2f", NAME, recip_ulp.mean());
      $display("MEASURE bsub_%s_recip_rel_worst %.3e", NAME, recip_rel_worst);
      $display("MEASURE bsub_%s_weight_gain %.3e", NAME, gain[0]);
      $display("MEASURE bsub_%s_weight_gain_last_row %.3e", NAME, gain[1]);
      if (recip_ulp.count < RECIP_MIN_VALUES) begin
        fail($sformatf(
             "only %0d distinct diagonals reached the reciprocal, at least %0d needed",
             recip_ulp.count,
             RECIP_MIN_VALUES
             ));
      end
      if (gain_se[1] > GAIN_SE_LIMIT) begin
        fail($sformatf(
             "weight gain of the last rows has a standard error of %.1e, too large to judge %.1e",
             gain_se[1],
             RECIP_REL_LIMIT
             ));
      end
      if (gain[1] > RECIP_REL_LIMIT || gain[1] < -RECIP_REL_LIMIT) begin
        fail($sformatf("weight gain %.3e of the last rows is past the reciprocal's bound", gain[1]
             ));
      end
    end

    $fclose(result_file);
    errors_o = errors;
    done_o   = 1'b1;
  end

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
  end

endmodule
