// Beamformer test environment

module tb_comb_env
  import dln_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8,
    parameter string       NAME   = "large",
    parameter int unsigned ROUNDS = 40
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned N_BEAM = N_USER + N_AUX;
  localparam int unsigned N_TARGET = N_USER + 1;
  localparam int unsigned AUX_SET = N_USER;
  localparam int unsigned MAX_LATENCY = 16;
  localparam int unsigned APPLY_WINDOW = 4;
  localparam int unsigned HIST = 64;
  localparam logic [TIME_W-1:0] MARK_TAG = 64'hA5A5_0000_0000_0000;
  localparam int unsigned MAX_PRINT = 20;

  typedef enum int unsigned {
    OP_USER,
    OP_AUX,
    OP_PAIR,
    OP_SPLIT,
    OP_WRONG_GEN,
    OP_SAME_EPOCH,
    OP_NEAR,
    OP_RESYNC,
    OP_COUNT
  } op_e;

  typedef struct {
    dln_side_t                         side;
    logic [N_USER-1:0][EPOCH_W-1:0]    epoch;
    logic [N_USER-1:0]                 switch_flag;
    dln_cpx_t [N_BEAM-1:0][N_LANE-1:0] beam;
    logic [N_BEAM-1:0][N_LANE-1:0]     clip;
    logic                              aux_switch;
    logic [N_AUX-1:0]                  aux_changed;
  } expect_t;

  // Device under test
  logic                                            rst_n;
  dln_cpx_t  [N_ELEM-1:0][ N_LANE-1:0]             afb_comb_data;
  dln_side_t                                       afb_comb_side;
  logic                                            comb_wbank_rd_en;
  logic      [SLOT_W-1:0]                          comb_wbank_rd_slot;
  logic      [  N_USER:0]                          comb_wbank_bank;
  dln_wgt_t  [N_BEAM-1:0][ N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight;
  dln_pend_t [  N_USER:0]                          wbank_comb_pend;
  logic      [ N_AUX-1:0]                          wbank_comb_aux_changed;
  logic      [  N_USER:0]                          comb_wbank_applied;
  logic      [N_BEAM-1:0]                          comb_wbank_sat;
  dln_cpx_t  [N_USER-1:0][ N_LANE-1:0]             comb_canc_main;
  dln_cpx_t  [ N_AUX-1:0][ N_LANE-1:0]             comb_canc_aux;
  logic      [N_BEAM-1:0][ N_LANE-1:0]             comb_canc_sat;
  dln_side_t                                       comb_canc_side;
  logic      [N_USER-1:0][EPOCH_W-1:0]             comb_canc_epoch;
  logic      [N_USER-1:0]                          comb_canc_switch;
  logic      [ N_AUX-1:0]                          comb_snap_aux_changed;

  dln_comb #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .afb_comb_data         (afb_comb_data),
      .afb_comb_side         (afb_comb_side),
      .comb_wbank_rd_en      (comb_wbank_rd_en),
      .comb_wbank_rd_slot    (comb_wbank_rd_slot),
      .comb_wbank_bank       (comb_wbank_bank),
      .wbank_comb_weight     (wbank_comb_weight),
      .wbank_comb_pend       (wbank_comb_pend),
      .wbank_comb_aux_changed(wbank_comb_aux_changed),
      .comb_wbank_applied    (comb_wbank_applied),
      .comb_wbank_sat        (comb_wbank_sat),
      .comb_canc_main        (comb_canc_main),
      .comb_canc_aux         (comb_canc_aux),
      .comb_canc_sat         (comb_canc_sat),
      .comb_canc_side        (comb_canc_side),
      .comb_canc_epoch       (comb_canc_epoch),
      .comb_canc_switch      (comb_canc_switch),
      .comb_snap_aux_changed (comb_snap_aux_changed)
  );

  // Weight tables as the loader leaves them: beam, bank, slot, lane, element
  dln_wgt_t weight_mem[N_BEAM][2][N_SLOT][N_LANE][N_ELEM];

  // Reference state
  logic [N_TARGET-1:0] ref_bank;
  logic [N_USER-1:0][EPOCH_W-1:0] ref_epoch;
  logic [N_USER-1:0] ref_switch;
  expect_t expect_q[HIST];

  // Beams each posted commit switches, by generation and frame tag
  logic [N_USER-1:0] switch_plan[logic [GEN_W+TIME_W-1:0]];
  longint unsigned cycle;
  longint unsigned mark_cycle;
  longint unsigned mark_seen_cycle;
  int unsigned latency;
  bit latency_known;
  bit mark_sent;
  longint unsigned apply_due[N_TARGET];
  bit apply_open[N_TARGET];
  int unsigned applied_count[N_TARGET];
  int unsigned errors;
  int unsigned clip_count;
  int unsigned plain_count;
  int unsigned compare_count;
  int unsigned aux_switch_count;
  int unsigned aux_partial_count;
  int unsigned switch_count;
  int unsigned keep_own_count;
  int unsigned keep_aux_count;

  // Stimulus state shared with the scenario
  logic [GEN_W-1:0] gen;
  logic [TIME_W-1:0] next_tag;
  logic frame_valid;
  bit resync_req;
  logic [TIME_W-1:0] resync_tag;
  int unsigned data_mode;

  // Report one mismatch
  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_PRINT) begin
      $display("[%s] ERROR cycle %0d: %s", NAME, cycle, message);
    end
  endfunction

  // Draw one sample part in the current data mode
  function automatic logic signed [SAMPLE_W-1:0] draw_sample(input int unsigned mode);
    case (mode)
      0: draw_sample = SAMPLE_W'($urandom());
      1: draw_sample = SAMPLE_W'(int'($urandom_range(1023)) - 512);
      2: begin
        case ($urandom_range(
            3
        ))
          0: draw_sample = 16'sh8000;
          1: draw_sample = 16'sh7FFF;
          2: draw_sample = 16'sh8001;
          default: draw_sample = '0;
        endcase
      end
      default: draw_sample = '0;
    endcase
  endfunction

  // Draw one weight part in a weight mode
  function automatic logic signed [WEIGHT_W-1:0] draw_weight(input int unsigned mode);
    case (mode)
      0: draw_weight = WEIGHT_W'($urandom());
      1: draw_weight = WEIGHT_W'(int'($urandom_range(4095)) - 2048);
      2: draw_weight = $urandom_range(1) ? 16'sh8000 : 16'sh7FFF;
      default: draw_weight = '0;
    endcase
  endfunction

  // Fill one bank of a target with a fresh weight set
  task automatic load_bank(input int unsigned target, input logic bank);
    int unsigned mode;
    int unsigned first;
    int unsigned last;
    mode  = $urandom_range(4);
    first = (target == AUX_SET) ? N_USER : target;
    last  = (target == AUX_SET) ? N_BEAM - 1 : target;
    for (int unsigned b = first; b <= last; b++) begin
      for (int unsigned s = 0; s < N_SLOT; s++) begin
        for (int unsigned l = 0; l < N_LANE; l++) begin
          for (int unsigned e = 0; e < N_ELEM; e++) begin
            if (mode == 3) begin
              // Pass-through: unity on one element
              weight_mem[b][bank][s][l][e].re = (e == (b + s) % N_ELEM) ? 16'sh4000 : '0;
              weight_mem[b][bank][s][l][e].im = '0;
            end else begin
              weight_mem[b][bank][s][l][e].re = draw_weight(mode);
              weight_mem[b][bank][s][l][e].im = draw_weight(mode);
            end
          end
        end
      end
    end
  endtask

  // Load a target's shadow bank
  task automatic load_shadow(input int unsigned target);
    load_bank(target, !ref_bank[target]);
  endtask

  // Expected beam sample from the formula
  function automatic dln_cpx_t beam_sum(input int unsigned b, input int unsigned l,
                                        input logic bank, input logic [SLOT_W-1:0] slot,
                                        output logic clip);
    longint   sum_re;
    longint   sum_im;
    longint   round_re;
    longint   round_im;
    dln_wgt_t w;
    dln_cpx_t x;
    sum_re = 0;
    sum_im = 0;
    for (int unsigned e = 0; e < N_ELEM; e++) begin
      w = weight_mem[b][bank][slot][l][e];
      x = afb_comb_data[e][l];
      sum_re += longint'(w.re) * longint'(x.re) - longint'(w.im) * longint'(x.im);
      sum_im += longint'(w.re) * longint'(x.im) + longint'(w.im) * longint'(x.re);
    end
    round_re = (sum_re + (longint'(1) << 13)) >>> 14;
    round_im = (sum_im + (longint'(1) << 13)) >>> 14;
    clip = 1'b0;
    beam_sum.re = sat16(round_re, clip);
    beam_sum.im = sat16(round_im, clip);
  endfunction

  function automatic logic signed [15:0] sat16(input longint value, inout logic clip);
    if (value > 32767) begin
      clip  = 1'b1;
      sat16 = 16'sh7FFF;
    end else if (value < -32768) begin
      clip  = 1'b1;
      sat16 = 16'sh8000;
    end else begin
      sat16 = 16'(value);
    end
  endfunction

  // Reference step for the input cycle that ends at this edge
  task automatic reference_step();
    logic [N_TARGET-1:0] hit;
    logic [GEN_W+TIME_W-1:0] frame_key;
    expect_t ex;
    logic clip;
    int unsigned target;

    for (int unsigned i = 0; i < N_TARGET; i++) begin
      hit[i] = (afb_comb_side.slot == 0) && wbank_comb_pend[i].valid &&
               (wbank_comb_pend[i].gen == afb_comb_side.gen) &&
               (wbank_comb_pend[i].time_at == afb_comb_side.tag);
      if (hit[i]) begin
        ref_bank[i] = !ref_bank[i];
        if (apply_open[i]) begin
          fail($sformatf("target %0d switches again before its last switch was reported", i));
        end
        apply_open[i] = 1'b1;
        apply_due[i]  = cycle;
      end
    end

    // Take the switch flags of a new frame from the commits posted for it
    if (afb_comb_side.slot == 0) begin
      frame_key  = {afb_comb_side.gen, afb_comb_side.tag};
      ref_switch = '0;
      if (switch_plan.exists(frame_key)) begin
        ref_switch = switch_plan[frame_key];
        switch_plan.delete(frame_key);
      end
    end

    for (int unsigned u = 0; u < N_USER; u++) begin
      if (hit[u]) begin
        keep_own_count += (wbank_comb_pend[u].epoch == ref_epoch[u]);
        ref_epoch[u] = wbank_comb_pend[u].epoch;
      end else if (hit[AUX_SET]) begin
        keep_aux_count += (wbank_comb_pend[AUX_SET].epoch == ref_epoch[u]);
        ref_epoch[u] = wbank_comb_pend[AUX_SET].epoch;
      end
    end

    ex.side        = afb_comb_side;
    ex.epoch       = ref_epoch;
    ex.switch_flag = ref_switch;
    ex.aux_switch  = hit[AUX_SET];
    ex.aux_changed = hit[AUX_SET] ? wbank_comb_aux_changed : '0;
    for (int unsigned b = 0; b < N_BEAM; b++) begin
      target = (b < N_USER) ? b : AUX_SET;
      for (int unsigned l = 0; l < N_LANE; l++) begin
        ex.beam[b][l] = beam_sum(b, l, ref_bank[target], afb_comb_side.slot, clip);
        ex.clip[b][l] = clip && afb_comb_side.valid;
      end
    end
    expect_q[cycle%HIST] = ex;

    if (!mark_sent && afb_comb_side.tag == MARK_TAG) begin
      mark_sent  = 1'b1;
      mark_cycle = cycle;
    end
  endtask

  // Compare the outputs of the cycle that ends at this edge
  task automatic compare_step();
    expect_t  ex;
    dln_cpx_t got;

    if (!latency_known) begin
      if (mark_sent && comb_canc_side.tag == MARK_TAG) begin
        latency       = int'(cycle - mark_cycle);
        latency_known = 1'b1;
        $display("[%s] latency %0d cycles", NAME, latency);
        if (latency > MAX_LATENCY) begin
          fail($sformatf("latency %0d exceeds %0d", latency, MAX_LATENCY));
        end
      end else if (mark_sent && cycle > mark_cycle + MAX_LATENCY + 4) begin
        fail("first frame never reached the outputs");
        mark_sent = 1'b0;
      end
      return;
    end

    ex = expect_q[(cycle-latency)%HIST];
    compare_count++;
    if (comb_canc_side != ex.side) begin
      fail($sformatf("side %p, expected %p", comb_canc_side, ex.side));
    end
    if (comb_canc_epoch != ex.epoch) begin
      fail($sformatf("epochs %h, expected %h (tag %h)", comb_canc_epoch, ex.epoch, ex.side.tag));
    end
    if (comb_canc_switch !== ex.switch_flag) begin
      fail($sformatf(
           "switch flags %b, expected %b (tag %h slot %0d)",
           comb_canc_switch,
           ex.switch_flag,
           ex.side.tag,
           ex.side.slot
           ));
    end
    if (ex.side.slot == 0) begin
      switch_count += $countones(ex.switch_flag);
    end
    if (comb_snap_aux_changed !== ex.aux_changed) begin
      fail($sformatf(
           "auxiliary change mask %b, expected %b (tag %h slot %0d)",
           comb_snap_aux_changed,
           ex.aux_changed,
           ex.side.tag,
           ex.side.slot
           ));
    end
    if (ex.aux_switch) begin
      aux_switch_count++;
      if (ex.aux_changed != '1) begin
        aux_partial_count++;
      end
    end
    for (int unsigned b = 0; b < N_BEAM; b++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        got = (b < N_USER) ? comb_canc_main[b][l] : comb_canc_aux[b-N_USER][l];
        if (got !== ex.beam[b][l]) begin
          fail($sformatf(
               "beam %0d lane %0d tag %h slot %0d: %h, expected %h",
               b,
               l,
               ex.side.tag,
               ex.side.slot,
               got,
               ex.beam[b][l]
               ));
        end
        if (comb_canc_sat[b][l] !== ex.clip[b][l]) begin
          fail($sformatf(
               "beam %0d lane %0d saturation flag %b, expected %b",
               b,
               l,
               comb_canc_sat[b][l],
               ex.clip[b][l]
               ));
        end
        if (ex.clip[b][l]) begin
          clip_count++;
        end else if (ex.side.valid && ex.beam[b][l] != '0) begin
          plain_count++;
        end
      end
      if (comb_wbank_sat[b] !== |ex.clip[b]) begin
        fail($sformatf(
             "beam %0d saturation pulse %b, expected %b", b, comb_wbank_sat[b], |ex.clip[b]));
      end
    end
  endtask

  // Check that every switch is reported once, soon after its frame starts
  task automatic applied_step();
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      if (comb_wbank_applied[i]) begin
        if (!apply_open[i]) begin
          fail($sformatf("target %0d reported a switch that did not happen", i));
        end else begin
          apply_open[i] = 1'b0;
          applied_count[i]++;
        end
      end else if (apply_open[i] && cycle > apply_due[i] + APPLY_WINDOW) begin
        fail($sformatf("target %0d switch not reported", i));
        apply_open[i] = 1'b0;
      end
    end
  endtask

  // Drive the next input cycle and answer the weight read
  task automatic drive_step();
    dln_side_t side;
    side = afb_comb_side;
    if (resync_req) begin
      // Release cuts the frame in progress short
      resync_req  = 1'b0;
      side.slot   = '0;
      side.tag    = resync_tag;
      side.gen    = gen;
      side.valid  = 1'b1;
      frame_valid = 1'b1;
    end else if (side.slot == SLOT_W'(N_SLOT - 1)) begin
      side.slot  = '0;
      side.tag   = next_tag;
      side.gen   = gen;
      side.valid = frame_valid;
    end else begin
      side.slot = side.slot + 1'b1;
    end
    if (side.slot == 0) begin
      next_tag  = side.tag + TIME_W'(HOP);
      data_mode = $urandom_range(9) < 5 ? 0 : $urandom_range(9) < 5 ? 1 : 2;
    end
    afb_comb_side <= side;
    for (int unsigned e = 0; e < N_ELEM; e++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        afb_comb_data[e][l].re <= draw_sample(data_mode);
        afb_comb_data[e][l].im <= draw_sample(data_mode);
      end
    end
  endtask

  always @(posedge clk_i) begin
    if (comb_wbank_rd_en) begin
      for (int unsigned b = 0; b < N_BEAM; b++) begin
        for (int unsigned l = 0; l < N_LANE; l++) begin
          for (int unsigned e = 0; e < N_ELEM; e++) begin
            wbank_comb_weight[b][l][e] <=
                weight_mem[b][comb_wbank_bank[(b<N_USER)?b:AUX_SET]][comb_wbank_rd_slot][l][e];
          end
        end
      end
    end
  end

  // Hold the inputs while the design is in reset
  always @(posedge clk_i) begin
    if (rst_n) begin
      reference_step();
      compare_step();
      applied_step();
      cycle++;
      drive_step();
    end
  end

  // Wait for n rising edges, acting just after the following falling edge
  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk_i);
    @(negedge clk_i);
  endtask

  // Wait until the input side starts the frame with a given tag
  task automatic wait_frame(input logic [TIME_W-1:0] tag, input logic [GEN_W-1:0] frame_gen);
    int unsigned guard;
    guard = 0;
    while (!(afb_comb_side.slot == 0 && afb_comb_side.tag == tag && afb_comb_side.gen == frame_gen)) begin
      wait_cycles(1);
      guard++;
      if (guard > 100 * N_SLOT) begin
        fail($sformatf("frame %h never arrived", tag));
        return;
      end
    end
  endtask

  // Record the beams a commit switches: its own beams, or every beam with the auxiliary set
  function automatic void plan_switch(input logic [N_TARGET-1:0] targets,
                                      input logic [TIME_W-1:0] time_at);
    logic [N_USER-1:0] beams;
    beams = targets[AUX_SET] ? '1 : targets[N_USER-1:0];
    if (switch_plan.exists({gen, time_at})) begin
      beams = beams | switch_plan[{gen, time_at}];
    end
    switch_plan[{gen, time_at}] = beams;
  endfunction

  // Post a pending commit and retire it once it is reported
  task automatic commit(input logic [N_TARGET-1:0] targets, input logic [TIME_W-1:0] time_at,
                        input logic [EPOCH_W-1:0] epoch_user, input logic [EPOCH_W-1:0] epoch_aux);
    logic [N_TARGET-1:0] open;
    int unsigned start_count[N_TARGET];
    // Give an auxiliary commit a change mask: all, none or a random subset
    if (targets[AUX_SET]) begin
      case ($urandom_range(
          3
      ))
        0: wbank_comb_aux_changed = '1;
        1: wbank_comb_aux_changed = '0;
        default: wbank_comb_aux_changed = N_AUX'($urandom());
      endcase
    end
    plan_switch(targets, time_at);
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      start_count[i] = applied_count[i];
      if (targets[i]) begin
        wbank_comb_pend[i].valid   = 1'b1;
        wbank_comb_pend[i].gen     = gen;
        wbank_comb_pend[i].time_at = time_at;
        wbank_comb_pend[i].epoch   = (i == AUX_SET) ? epoch_aux : epoch_user;
      end
    end
    wait_frame(time_at, gen);
    wait_cycles(APPLY_WINDOW + 1);

    // Retire after a short controller delay, as the commit controller does
    wait_cycles($urandom_range(2));
    open = '0;
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      if (targets[i]) begin
        wbank_comb_pend[i].valid = 1'b0;
        if (applied_count[i] != start_count[i] + 1) begin
          open[i] = 1'b1;
        end
      end
    end
    if (open != '0) begin
      fail($sformatf(
           "commit of targets %b at %h: targets %b did not switch once", targets, time_at, open));
    end
  endtask

  // Print a progress line when asked
  function automatic void note(input bit show, input string message);
    if (show) begin
      $display("[%s] %s", NAME, message);
    end
  endfunction

  function automatic logic [TIME_W-1:0] ahead(input int unsigned frames);
    ahead = next_tag + TIME_W'(HOP * frames);
  endfunction

  // Scenario
  initial begin
    op_e op;
    int unsigned user;
    int unsigned target;
    logic [TIME_W-1:0] time_at;
    logic [EPOCH_W-1:0] epoch;
    logic [N_TARGET-1:0] targets;
    bit verbose;

    done_o                 = 1'b0;
    errors                 = 0;
    cycle                  = 0;
    latency_known          = 1'b0;
    mark_sent              = 1'b0;
    clip_count             = 0;
    plain_count            = 0;
    compare_count          = 0;
    aux_switch_count       = 0;
    aux_partial_count      = 0;
    switch_count           = 0;
    keep_own_count         = 0;
    keep_aux_count         = 0;
    ref_switch             = '0;
    wbank_comb_aux_changed = '1;
    ref_bank               = '0;
    ref_epoch              = '0;
    wbank_comb_pend        = '0;
    gen                    = '0;
    frame_valid            = 1'b0;
    resync_req             = 1'b0;
    data_mode              = 0;
    next_tag               = MARK_TAG;
    afb_comb_data          = '0;
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      apply_open[i]    = 1'b0;
      applied_count[i] = 0;
      load_bank(i, 1'b0);
      load_bank(i, 1'b1);
    end

    // Reset, then invalid frames of generation 0 before the first release
    rst_n = 1'b0;
    afb_comb_side = '{
        valid: 1'b0,
        gen: '0,
        tag: MARK_TAG - TIME_W'(HOP),
        slot: SLOT_W'(N_SLOT - 1)
    };
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(3 * N_SLOT + 5);
    $display("[%s] first release", NAME);
    gen        = gen + 1'b1;
    resync_tag = 64'h0000_0100_0000_0000;
    resync_req = 1'b1;
    wait_cycles(2 * N_SLOT);

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      verbose = (round < 12) || (round % 50 == 0);
      op      = op_e'($urandom_range(OP_COUNT - 1));
      user    = $urandom_range(N_USER - 1);
      epoch   = EPOCH_W'($urandom());
      case (op)
        OP_USER, OP_AUX: begin
          target  = (op == OP_AUX) ? AUX_SET : user;
          time_at = ahead(1 + $urandom_range(3));
          note(verbose, $sformatf(
               "round %0d: target %0d at %h, epoch %0d", round, target, time_at, epoch));
          load_shadow(target);
          targets = '0;
          targets[target] = 1'b1;
          commit(targets, time_at, epoch, epoch);
        end
        OP_PAIR, OP_SPLIT: begin
          time_at = ahead(1 + $urandom_range(3));
          note(verbose, $sformatf(
               "round %0d: user %0d and auxiliary set at %h, %0d epochs",
               round,
               user,
               time_at,
               (op == OP_PAIR) ? 1 : 2
               ));
          load_shadow(user);
          load_shadow(AUX_SET);
          targets = '0;
          targets[user] = 1'b1;
          targets[AUX_SET] = 1'b1;
          commit(targets, time_at, epoch, (op == OP_PAIR) ? epoch : epoch + 8'd1);
        end
        OP_WRONG_GEN: begin
          // Tag matches, generation does not: nothing may switch
          time_at = ahead(2);
          note(verbose, $sformatf(
               "round %0d: user %0d, stale generation at %h", round, user, time_at));
          load_shadow(user);
          wbank_comb_pend[user] = '{
              valid: 1'b1,
              gen: gen - 1'b1,
              time_at: time_at,
              epoch: epoch
          };
          wait_frame(time_at, gen);
          wait_cycles(2 * N_SLOT);
          wbank_comb_pend[user].valid = 1'b0;
          targets = '0;
          targets[user] = 1'b1;
          commit(targets, ahead(1), epoch, epoch);
        end
        OP_SAME_EPOCH: begin
          // New weights under the epoch number the beam already carries
          target  = ($urandom_range(2) == 0) ? AUX_SET : user;
          time_at = ahead(1 + $urandom_range(3));
          epoch   = ref_epoch[user];
          note(verbose, $sformatf(
               "round %0d: target %0d at %h, keeping epoch %0d of user %0d",
               round,
               target,
               time_at,
               epoch,
               user
               ));
          load_shadow(target);
          targets = '0;
          targets[target] = 1'b1;
          commit(targets, time_at, epoch, epoch);
        end
        OP_NEAR: begin
          // Auxiliary set and beam switch a few frames apart under one epoch number
          target = $urandom_range(1) ? AUX_SET : user;
          note(verbose, $sformatf(
               "round %0d: target %0d then %0d within a few frames, epoch %0d",
               round,
               target,
               (target == AUX_SET) ? user : AUX_SET,
               epoch
               ));
          for (int unsigned step = 0; step < 2; step++) begin
            load_shadow(target);
            targets = '0;
            targets[target] = 1'b1;
            commit(targets, ahead(1 + $urandom_range(2)), epoch, epoch);
            target = (target == AUX_SET) ? user : AUX_SET;
          end
        end
        default: begin
          // Re-sync with an old-generation commit whose tag recurs on the new timeline
          time_at = ahead(8);
          note(verbose, $sformatf(
               "round %0d: re-sync, old commit of user %0d at %h", round, user, time_at));
          load_shadow(user);
          wbank_comb_pend[user] = '{valid: 1'b1, gen: gen, time_at: time_at, epoch: epoch};
          frame_valid = 1'b0;
          wait_cycles(2 * N_SLOT + $urandom_range(N_SLOT - 1));
          gen        = gen + 1'b1;
          resync_tag = time_at - TIME_W'(HOP * 3);
          resync_req = 1'b1;
          wait_frame(time_at, gen);
          wait_cycles(2 * N_SLOT);
          wbank_comb_pend[user].valid = 1'b0;
        end
      endcase
      wait_cycles($urandom_range(N_SLOT));
      if (round % 50 == 49) begin
        $display("[%s] round %0d: %0d cycles compared, %0d errors", NAME, round + 1, compare_count,
                 errors);
      end
    end

    // Reset in mid-traffic: banks and epochs return to zero
    $display("[%s] reset in mid-traffic", NAME);
    wait_cycles($urandom_range(N_SLOT));
    rst_n = 1'b0;
    wait_cycles(3);
    if (comb_wbank_bank != '0 || comb_canc_epoch != '0 || comb_wbank_applied != '0 ||
        comb_snap_aux_changed !== '0 || comb_canc_switch !== '0) begin
      fail("bank, epoch, applied, auxiliary switch or switch flag not cleared by reset");
    end
    ref_bank   = '0;
    ref_epoch  = '0;
    ref_switch = '0;
    switch_plan.delete();
    latency_known = 1'b0;
    mark_sent     = 1'b0;
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      apply_open[i] = 1'b0;
    end
    next_tag   = MARK_TAG;
    resync_req = 1'b0;
    rst_n      = 1'b1;
    wait_cycles(2 * N_SLOT);
    target  = AUX_SET;
    time_at = ahead(2);
    $display("[%s] commit auxiliary set after reset at %h", NAME, time_at);
    load_shadow(target);
    targets = '0;
    targets[target] = 1'b1;
    commit(targets, time_at, 8'd77, 8'd77);
    wait_cycles(2 * N_SLOT);

    // Require both clipped and unclipped samples
    if (clip_count == 0 || plain_count == 0) begin
      fail($sformatf(
           "stimulus too narrow: %0d clipped, %0d unclipped samples", clip_count, plain_count));
    end
    if (!latency_known || compare_count < 1000) begin
      fail($sformatf("only %0d cycles compared", compare_count));
    end
    if (aux_switch_count < 10) begin
      fail($sformatf("only %0d auxiliary switches seen at the outputs", aux_switch_count));
    end
    if (aux_partial_count == 0) begin
      fail("no auxiliary switch with a partial change mask");
    end
    if (keep_own_count == 0 || keep_aux_count == 0) begin
      fail($sformatf(
           "only %0d own and %0d auxiliary switches kept the epoch number",
           keep_own_count,
           keep_aux_count
           ));
    end
    if (switch_plan.num() != 0) begin
      fail($sformatf("%0d planned switch frames never reached the inputs", switch_plan.num()));
    end
    $display("[%s] %0d cycles compared, %0d clipped and %0d unclipped samples, %0d errors", NAME,
             compare_count, clip_count, plain_count, errors);
    $display("[%s] %0d auxiliary switches checked, %0d with a partial change mask", NAME,
             aux_switch_count, aux_partial_count);
    $display("[%s] %0d beam switch flags checked, %0d own and %0d auxiliary kept the epoch", NAME,
             switch_count, keep_own_count, keep_aux_count);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
