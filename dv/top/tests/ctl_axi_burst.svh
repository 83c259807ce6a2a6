// Loader bursts of every type, size and length at region edges

class ctl_axi_burst extends ctl_base;
  localparam int unsigned RANDOM_BURSTS = 300;
  localparam bit [1:0] AXI_BURST_RESERVED = 2'b11;

  int samples = 50000;

  // Shadow words that every accepted burst writes again. Refused bursts carry poison words.
  bit [31:0] user_good[MAX_USER][MAX_ELEM];
  bit [31:0] aux_good[MAX_AUX][MAX_ELEM];
  bit [31:0] cal_good[MAX_ELEM];
  bit [31:0] poison = cpx_pack(9000, -7000);

  int sent = 0;
  int responses[4] = '{0, 0, 0, 0};

  static function string type_name(bit [1:0] burst);
    case (burst)
      AXI_BURST_FIXED: return "FIXED";
      AXI_BURST_INCR: return "INCR";
      AXI_BURST_WRAP: return "WRAP";
      default: return "reserved";
    endcase
  endfunction

  static function string response_name(bit [1:0] resp);
    case (resp)
      AXI_RESP_OKAY: return "OKAY";
      AXI_RESP_SLVERR: return "SLVERR";
      AXI_RESP_DECERR: return "DECERR";
      default: return "EXOKAY";
    endcase
  endfunction

  // Good word of a byte address inside a present region
  function bit [31:0] good_word(int byte_addr);
    int offset = (byte_addr % AXI_REGION_BYTES) / 4;
    if (byte_addr >= AXI_CAL_BASE) return (offset < MAX_ELEM) ? cal_good[offset] : 0;
    if (byte_addr >= AXI_AUX_BASE)
      return aux_good[(byte_addr-AXI_AUX_BASE)/AXI_REGION_BYTES][offset%32];
    return user_good[byte_addr/AXI_REGION_BYTES][offset%32];
  endfunction

  // Beats of a burst: the good words where the model accepts it, poison everywhere otherwise
  function void burst_beats(bit [16:0] addr, int beats, bit accepted, output bit [127:0] data[$],
                            output bit [15:0] strb[$]);
    data.delete();
    strb.delete();
    for (int beat = 0; beat < beats; beat++) begin
      bit [127:0] words = {4{poison}};
      if (accepted)
        for (int w = 0; w < 4; w++) words[32*w+:32] = good_word(int'(addr) + 16 * beat + 4 * w);
      data.push_back(words);
      strb.push_back(16'hFFFF);
    end
  endfunction

  // One burst with full strobes and BREADY high, its response against the model's
  task send(string what, bit [16:0] addr, int beats, bit [2:0] size, bit [1:0] burst,
            output bit [1:0] expected, input bit [3:0] id = 4'h3);
    bit [127:0] data[$];
    bit [15:0] strb[$];
    bit [1:0] predicted;
    bit [1:0] resp;
    string label;
    predicted = env.model.axi_response(longint'(env.cycle()), addr, beats, size, burst, 1'b1);
    burst_beats(addr, beats, predicted == AXI_RESP_OKAY, data, strb);
    env.axi.write_burst(addr, data, strb, resp, id, burst, size);
    expected = env.model.axi_response(longint'(env.axi.aw_cycle), addr, beats, size, burst, 1'b1);
    env.model.axi_open(longint'(env.axi.aw_cycle), longint'(env.axi.b_cycle), env.model.axi_target(
                       addr));
    label = $sformatf("%s: %s AWADDR 0x%05h AWLEN %0d AWSIZE %0d", what, type_name(burst), addr,
                      beats - 1, size);
    dln_report::check_eq(predicted, expected, {"model response before and at acceptance, ", label});
    dln_report::check_eq(resp, expected, {"BRESP of ", label});
    if (expected == AXI_RESP_OKAY) env.model.axi_store(addr, data);
    sent++;
    responses[resp]++;
    if (resp != expected)
      dln_report::note(
          $sformatf("%s: BRESP %s, model %s", label, response_name(resp), response_name(expected)));
  endtask

  // A listed case: the model must give the response that the rule gives, and so must the block
  task case_burst(string what, bit [16:0] addr, int beats, bit [2:0] size, bit [1:0] burst,
                  bit [1:0] documented);
    bit [1:0] expected;
    send(what, addr, beats, size, burst, expected);
    dln_report::check_eq(expected, documented, $sformatf(
                         "model response of %s: %s AWADDR 0x%05h AWLEN %0d AWSIZE %0d",
                         what,
                         type_name(
                             burst
                         ),
                         addr,
                         beats - 1,
                         size
                         ));
    dln_report::note($sformatf(
                     "ctl_axi_burst: %s, %s at 0x%05h, AWLEN %0d, AWSIZE %0d: %s",
                     what,
                     type_name(
                         burst
                     ),
                     addr,
                     beats - 1,
                     size,
                     response_name(
                         expected
                     )
                     ));
    expect_reg(REG_AXI_OPEN, 0, {"AXI_OPEN after ", what});
  endtask

  // Flat good tables, user beam b passing element b + shift, auxiliary beam a element a + shift
  function void choose_tables(int shift, real gain);
    for (int e = 0; e < MAX_ELEM; e++) begin
      for (int b = 0; b < MAX_USER; b++)
      user_good[b][e] = (e == (b + shift) % env.n_elem) ? weight_q14(gain, 0.25) : 0;
      for (int a = 0; a < MAX_AUX; a++)
      aux_good[a][e] = (e == (a + shift + 1) % env.n_elem) ? weight_q14(0.5, -gain) : 0;
      cal_good[e] = weight_q14(gain, (e % 2 == 1) ? 0.25 : -0.25);
    end
  endfunction

  // Load the good tables into every shadow
  task load_good();
    bit [31:0] words[N_SUB][MAX_ELEM];
    for (int b = 0; b < env.n_user; b++) begin
      dln_env::flat_table(user_good[b], words);
      env.load_user(b, words);
    end
    for (int a = 0; a < env.n_aux; a++) begin
      dln_env::flat_table(aux_good[a], words);
      env.load_aux(a, words);
    end
    env.load_cal(cal_good);
  endtask

  // Commit every table, tapping the stages, then check the beam outputs and every tapped
  // ingress and beamformer word, which shows any word that a refused burst wrote
  task commit_and_check(byte unsigned epoch, string label);
    bit [31:0] targets = env.all_user_targets() | (32'd1 << TGT_AUX) | (32'd1 << TGT_CAL);
    dln_exact_result_t ingress;
    dln_exact_result_t comb;
    real worst_db;
    env.tap_clear();
    dln_tap_pkg::capture = 1'b1;
    commit_settled(targets, epoch);
    env.wait_cycles(16 * 80);
    dln_tap_pkg::capture = 1'b0;
    env.wait_cycles(800);
    check_outputs({"axi_burst_", label, "_error_db"}, worst_db);
    check_epoch_regs({"after the ", label, " commit"});
    env.check_ingress_exact(ingress);
    env.check_comb_exact(comb);
    dln_report::note($sformatf(
                     "ctl_axi_burst: %s tables, %0d ingress words (%0d differ), %0d beam words (%0d differ, %0d unmatched)",
                     label,
                     ingress.compared,
                     ingress.mismatches,
                     comb.compared,
                     comb.mismatches,
                     comb.unmatched
                     ));
    void'(dln_report::check(
        ingress.compared >= 16 * 60 * env.n_elem && comb.compared >= 16 * 60 * 2 *
        (env.n_user + env.n_aux),
        $sformatf(
            "%s: too few tapped words", label)
    ));
    dln_report::check_eq(ingress.mismatches, 0, {label, ": ingress words against the model"});
    dln_report::check_eq(comb.mismatches, 0, {label, ": beamformer words against the model"});
    void'(dln_report::check(comb.unmatched <= 64, {label, ": beamformer words without input"}));
    env.tap_clear();
  endtask

  // Send bursts that reach the last byte of a region
  task edge_cases(string name, bit [16:0] edge_addr);
    case_burst({name, " WRAP of 4"}, edge_addr, 4, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst({name, " WRAP of 2"}, edge_addr, 2, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst({name, " WRAP of 8"}, edge_addr, 8, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst({name, " WRAP of 16"}, edge_addr, 16, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst({name, " FIXED of 4"}, edge_addr, 4, 3'd4, AXI_BURST_FIXED, AXI_RESP_SLVERR);
    case_burst({name, " FIXED of 3"}, edge_addr, 3, 3'd4, AXI_BURST_FIXED, AXI_RESP_SLVERR);
    case_burst({name, " four 4-byte INCR beats"}, edge_addr, 4, 3'd2, AXI_BURST_INCR,
               AXI_RESP_SLVERR);
    case_burst({name, " 4-byte WRAP of 4"}, edge_addr + 17'h4, 4, 3'd2, AXI_BURST_WRAP,
               AXI_RESP_SLVERR);
    case_burst({name, " 4-byte FIXED"}, edge_addr + 17'hC, 8, 3'd2, AXI_BURST_FIXED,
               AXI_RESP_SLVERR);
    case_burst({name, " 128-byte FIXED"}, edge_addr, 2, 3'd7, AXI_BURST_FIXED, AXI_RESP_SLVERR);
    case_burst({name, " unaligned INCR"}, edge_addr + 17'h4, 1, 3'd4, AXI_BURST_INCR,
               AXI_RESP_SLVERR);
    case_burst({name, " unaligned INCR of 2"}, edge_addr - 17'h8, 2, 3'd4, AXI_BURST_INCR,
               AXI_RESP_SLVERR);
    case_burst({name, " reserved type"}, edge_addr, 1, 3'd4, AXI_BURST_RESERVED, AXI_RESP_SLVERR);
    case_burst({name, " WRAP of 3"}, edge_addr - 17'h20, 3, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst({name, " WRAP of 1"}, edge_addr, 1, 3'd4, AXI_BURST_WRAP, AXI_RESP_SLVERR);
  endtask

  // Send every listed case with poison beats
  task listed_cases();
    bit [16:0] user_end = AXI_USER_BASE + 17'(AXI_REGION_BYTES * env.n_user) - 17'h10;
    bit [16:0] aux_end = AXI_AUX_BASE + 17'(AXI_REGION_BYTES * env.n_aux) - 17'h10;
    bit [16:0] cal_end = AXI_CAL_BASE + 17'(AXI_REGION_BYTES) - 17'h10;
    bit [16:0] user_gap = AXI_USER_BASE + 17'(AXI_REGION_BYTES * env.n_user);
    bit [ 1:0] aux_next = (env.n_aux == 8) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;

    // Send bursts at the end of the last region of each kind
    dln_report::note("ctl_axi_burst: WRAP, FIXED and narrow bursts at region ends");
    edge_cases("last user beam end", user_end);
    edge_cases("auxiliary end", aux_end);
    edge_cases("calibration end", cal_end);
    case_burst("beam 1 end four 4-byte INCR beats", AXI_USER_BASE + 17'h1FF0, 4, 3'd2,
               AXI_BURST_INCR, AXI_RESP_SLVERR);

    // Send refusals over words that reach the outputs. The last 16 bytes of a region hold
    // elements 28 to 31 of subband 31, which the small build discards.
    dln_report::note("ctl_axi_burst: refusals over live table words");
    case_burst("beam 0 rows 30 and 31 WRAP of 16", AXI_USER_BASE + 17'hF10, 16, 3'd4,
               AXI_BURST_WRAP, AXI_RESP_SLVERR);
    case_burst("beam 0 row 31 FIXED of 4", AXI_USER_BASE + 17'hF80, 4, 3'd4, AXI_BURST_FIXED,
               AXI_RESP_SLVERR);
    case_burst("beam 0 row 0 unaligned INCR", AXI_USER_BASE + 17'h8, 4, 3'd4, AXI_BURST_INCR,
               AXI_RESP_SLVERR);
    case_burst("beam 0 row 0 reserved type", AXI_USER_BASE, 16, 3'd4, AXI_BURST_RESERVED,
               AXI_RESP_SLVERR);
    case_burst("calibration WRAP of 4", AXI_CAL_BASE + 17'h10, 4, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_SLVERR);
    case_burst("calibration FIXED of 8", AXI_CAL_BASE, 8, 3'd4, AXI_BURST_FIXED, AXI_RESP_SLVERR);
    case_burst("auxiliary 0 WRAP of 8", AXI_AUX_BASE + 17'h40, 8, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_SLVERR);

    // Send the reserved type and WRAP of illegal lengths, which cover the bytes of INCR
    dln_report::note("ctl_axi_burst: reserved type and WRAP of illegal lengths");
    case_burst("reserved type across the last user beam end", user_end, 2, 3'd4, AXI_BURST_RESERVED,
               AXI_RESP_DECERR);
    case_burst("WRAP of 3 across the last user beam end", user_end, 3, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_DECERR);
    case_burst("WRAP of 32 in auxiliary 0", AXI_AUX_BASE, 32, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_SLVERR);
    case_burst("WRAP of 5 across the auxiliary end", aux_end - 17'h10, 5, 3'd4, AXI_BURST_WRAP,
               aux_next);
    case_burst("unaligned INCR across the last user beam end", user_end + 17'h4, 2, 3'd4,
               AXI_BURST_INCR, AXI_RESP_DECERR);

    // Send WRAP and FIXED bursts outside the present regions
    dln_report::note("ctl_axi_burst: WRAP and FIXED bursts outside the present regions");
    case_burst("FIXED in an absent user beam", user_gap + 17'h10, 4, 3'd4, AXI_BURST_FIXED,
               AXI_RESP_DECERR);
    case_burst("WRAP in an absent user beam", user_gap + 17'h30, 4, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_DECERR);
    if (env.n_aux < 8)
      case_burst("FIXED in an absent auxiliary beam", aux_end + 17'h50, 2, 3'd4, AXI_BURST_FIXED,
                 AXI_RESP_DECERR);
    case_burst("WRAP of 8 past the calibration region", cal_end + 17'h1000, 8, 3'd4, AXI_BURST_WRAP,
               AXI_RESP_DECERR);
    case_burst("FIXED at the top of the map", 17'h1FFF0, 1, 3'd4, AXI_BURST_FIXED, AXI_RESP_DECERR);
    case_burst("narrow WRAP below auxiliary 0", AXI_AUX_BASE - 17'h4, 4, 3'd2, AXI_BURST_WRAP,
               AXI_RESP_DECERR);
  endtask

  // Start or end of a present region, or now and then any 4 KiB boundary of the map
  function int random_boundary();
    int regions = env.n_user + env.n_aux + 1;
    int region = int'(env.rng.below(regions));
    int base;
    if (env.rng.chance(10)) return int'(env.rng.below(33)) * AXI_REGION_BYTES;
    if (region < env.n_user) base = int'(AXI_USER_BASE) + region * AXI_REGION_BYTES;
    else if (region < env.n_user + env.n_aux)
      base = int'(AXI_AUX_BASE) + (region - env.n_user) * AXI_REGION_BYTES;
    else base = int'(AXI_CAL_BASE);
    return env.rng.chance(50) ? base : base + AXI_REGION_BYTES;
  endfunction

  // A random burst near a region edge. One in five is a legal INCR of 16-byte beats.
  task random_burst(int index);
    int boundary = random_boundary();
    int addr;
    int beats;
    bit [2:0] size;
    bit [1:0] burst;
    bit [1:0] expected;
    int pick = int'(env.rng.below(100));
    if (env.rng.chance(20)) begin
      burst = AXI_BURST_INCR;
      size  = 3'd4;
      beats = 1 + int'(env.rng.below(16));
      addr  = boundary - 16 * int'(env.rng.below(24)) + 16 * int'(env.rng.below(4));
    end else begin
      int align = int'(env.rng.below(100));
      burst = (pick < 35) ? AXI_BURST_INCR : (pick < 60) ? AXI_BURST_WRAP :
          (pick < 85) ? AXI_BURST_FIXED : AXI_BURST_RESERVED;
      size = env.rng.chance(50) ? 3'd4 : 3'(env.rng.below(8));
      pick = int'(env.rng.below(100));
      if (burst == AXI_BURST_WRAP && env.rng.chance(70)) beats = 2 << env.rng.below(4);
      else if (pick < 60) beats = 1 + int'(env.rng.below(4));
      else if (pick < 90) beats = 1 + int'(env.rng.below(32));
      else beats = 1 + int'(env.rng.below(256));
      addr = boundary - 768 + int'(env.rng.below(1024));
      if (align < 55) addr &= ~15;
      else if (align < 80) addr &= ~((1 << size) - 1);
    end
    addr = addr & 32'h1FFFF;
    send($sformatf("random burst %0d", index), 17'(addr), beats, size, burst, expected,
         4'(env.rng.below(16)));
    expect_reg(REG_AXI_OPEN, 0, $sformatf("AXI_OPEN after random burst %0d", index));
  endtask

  virtual task run();
    int start_sent;
    int refused;
    longint hold_time;
    bit [3:0] code;
    bit [31:0] value;
    real worst_db;

    dln_report::note("ctl_axi_burst: bring-up with pass-through beams");
    run_pass_through(samples);
    if (!dln_report::check(
            dln_tap_pkg::comb_taps == 1 && dln_tap_pkg::ingress_taps == 1,
            "stage taps not bound once each"
        ))
      return;

    // Send the listed cases over good shadows
    choose_tables(3, 0.75);
    load_good();
    start_sent = sent;
    listed_cases();
    expect_irq(32'(1) << IRQ_AXI_ERR, "listed bursts");
    dln_report::note($sformatf(
                     "ctl_axi_burst: %0d listed bursts, %0d OKAY, %0d SLVERR, %0d DECERR",
                     sent - start_sent,
                     responses[AXI_RESP_OKAY],
                     responses[AXI_RESP_SLVERR],
                     responses[AXI_RESP_DECERR]
                     ));
    commit_and_check(8'd2, "listed");

    // Send random bursts near region edges while beam 0 has a pending commit
    dln_report::note($sformatf("ctl_axi_burst: %0d random bursts near region edges", RANDOM_BURSTS
                     ));
    choose_tables(5, 0.625);
    load_good();
    hold_time = env.commit_time(40000);
    env.commit_ok(32'h1, hold_time, 8'd9);
    start_sent = sent;
    responses  = '{0, 0, 0, 0};
    for (int i = 0; i < RANDOM_BURSTS; i++) random_burst(i);
    refused = responses[AXI_RESP_SLVERR] + responses[AXI_RESP_DECERR];
    dln_report::note($sformatf(
                     "ctl_axi_burst: %0d random bursts, %0d OKAY, %0d SLVERR, %0d DECERR",
                     sent - start_sent,
                     responses[AXI_RESP_OKAY],
                     responses[AXI_RESP_SLVERR],
                     responses[AXI_RESP_DECERR]
                     ));
    dln_report::measure("axi_burst_random_okay", real'(responses[AXI_RESP_OKAY]));
    dln_report::measure("axi_burst_random_refused", real'(refused));
    void'(dln_report::check(
        responses[AXI_RESP_OKAY] >= RANDOM_BURSTS / 20 && responses[AXI_RESP_SLVERR] >=
        RANDOM_BURSTS / 20 && responses[AXI_RESP_DECERR] >= RANDOM_BURSTS / 20,
        "the random mix missed a response kind"
    ));
    env.cancel(32'h1, code);
    dln_report::check_eq(code, CODE_CANCEL_OK, "cancel of the held beam 0 commit");
    expect_irq(32'(1) << IRQ_AXI_ERR, "random bursts");
    commit_and_check(8'd3, "random");

    // Load and commit one legal burst
    dln_report::note("ctl_axi_burst: legal INCR burst and commit");
    load_element(0, (env.n_elem - 1), weight_q14(-0.5, 0.5));
    env.read_reg(REG_IRQ_STATUS, value);
    dln_report::check_eq(value[IRQ_AXI_ERR], 0, "AXI_ERR after the legal burst");
    commit_settled(32'h1, 8'd4);
    env.wait_cycles(16 * 80 + 800);
    check_outputs("axi_burst_error_db", worst_db);
    check_epoch_regs("after the last commit");
    expect_reg(REG_PENDING, 0, "PENDING at the end");
    void'(dln_report::check(
        env.time_now() < sync_time + samples - 2000,
        $sformatf(
            "the lanes ran out at TIME %0d", env.time_now())
    ));
    dln_report::measure("axi_burst_sent", real'(sent));
  endtask
endclass

`DLN_TEST(ctl_axi_burst)
