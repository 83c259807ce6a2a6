// Synthesis bank unit testbench

module tb_dln_sfb
  import dln_pkg::*;
  import dln_sfb_pkg::*;
#(
    parameter int unsigned N_USER = 4
);

  localparam int unsigned STIM_W = 1 + 2 + 1 + GEN_W + TIME_W + SLOT_W
                                   + N_USER * (EPOCH_W + 1) + N_USER * N_LANE * BEAM_DATA_W;
  localparam int unsigned MAX_CYCLES = 40000;
  localparam int unsigned DRAIN_CYCLES = 600;
  localparam int unsigned MAX_LATENCY = 60;
  localparam int unsigned MIN_BLOCKS = 100;
  localparam int unsigned MAX_LOST = SKID_BLOCKS + 1;
  localparam int unsigned MAX_ERRORS = 20;

  // Sink modes
  localparam logic [1:0] MODE_READY = 2'd0;
  localparam logic [1:0] MODE_RANDOM = 2'd1;
  localparam logic [1:0] MODE_STALL = 2'd2;
  localparam logic [1:0] MODE_HALF = 2'd3;

  typedef struct packed {
    logic                                           rst;
    logic [1:0]                                     mode;
    logic                                           valid;
    logic [GEN_W-1:0]                               gen;
    logic [TIME_W-1:0]                              tag;
    logic [SLOT_W-1:0]                              slot;
    logic [N_USER-1:0][EPOCH_W-1:0]                 epoch;
    logic [N_USER-1:0]                              switched;
    logic [N_USER-1:0][N_LANE-1:0][BEAM_DATA_W-1:0] data;
  } stim_t;

  logic clk;
  logic rst_n;

  dln_cpx_t [N_USER-1:0][N_LANE-1:0] canc_sfb_data;
  dln_side_t canc_sfb_side;
  logic [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch;
  logic [N_USER-1:0] canc_sfb_switch;
  logic [N_USER-1:0] m_axis_beam_tvalid;
  logic [N_USER-1:0] m_axis_beam_tready;
  logic [N_USER-1:0][BEAM_DATA_W-1:0] m_axis_beam_tdata;
  logic [N_USER-1:0] m_axis_beam_tlast;
  logic [N_USER-1:0][BEAM_USER_W-1:0] m_axis_beam_tuser;
  logic [N_USER-1:0] sfb_wbank_drop;

  logic [STIM_W-1:0] stim_mem[MAX_CYCLES];
  stim_t stim;
  int n_cycles;
  int n_countable;
  int reset_start;
  int reset_end;
  int stall_start;
  int first_random;
  int cycle;
  bit running;
  int errors;

  // Expected blocks, keyed by block time
  int exp_cls[longint unsigned];
  int exp_segment[longint unsigned];
  int exp_index[longint unsigned];
  int exp_decide[longint unsigned];
  int exp_newest[longint unsigned];
  bit exp_timed[longint unsigned];
  int exp_lead[longint unsigned];
  int exp_epoch[N_USER][longint unsigned];
  bit exp_trans[N_USER][longint unsigned];
  bit exp_keep[N_USER][longint unsigned];
  int countable_pre;
  int countable_post;
  int ended_before_random;
  int lead_expected;
  int first_expected;
  int keep_expected[N_USER];

  // Per-beam scoreboard state
  bit in_block[N_USER];
  longint unsigned block_tag[N_USER];
  dln_beam_user_t block_user[N_USER];
  bit have_last[N_USER];
  int last_segment[N_USER];
  int last_index[N_USER];
  int delivered_pre[N_USER];
  int delivered_post[N_USER];
  int drops_pre[N_USER];
  int drops_post[N_USER];
  int drops_early[N_USER];
  int drops_stall[N_USER];
  int trans_seen[N_USER];
  int keep_seen[N_USER];
  int lead_seen[N_USER];
  int first_seen[N_USER];
  bit held_q[N_USER];
  logic [BEAM_DATA_W-1:0] held_data[N_USER];
  logic [BEAM_USER_W-1:0] held_user[N_USER];
  logic held_last[N_USER];
  int lat_min;
  int lat_max;
  int lat_count;
  int beats_fd;

  dln_sfb #(
      .N_USER(N_USER)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .canc_sfb_data     (canc_sfb_data),
      .canc_sfb_side     (canc_sfb_side),
      .canc_sfb_epoch    (canc_sfb_epoch),
      .canc_sfb_switch   (canc_sfb_switch),
      .m_axis_beam_tvalid(m_axis_beam_tvalid),
      .m_axis_beam_tready(m_axis_beam_tready),
      .m_axis_beam_tdata (m_axis_beam_tdata),
      .m_axis_beam_tlast (m_axis_beam_tlast),
      .m_axis_beam_tuser (m_axis_beam_tuser),
      .sfb_wbank_drop    (sfb_wbank_drop)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Read the stimulus, the expected blocks and the run parameters
  task automatic load_files();
    int fd;
    int count;
    longint unsigned tag;
    int cls, segment, index, decide, newest, timed, lead;
    int epoch, trans, keep;
    int stim_users;
    fd = $fopen("params.txt", "r");
    if (fd == 0) $fatal(1, "params.txt missing: run prep.py first");
    count = $fscanf(
        fd,
        "%d %d %d %d %d %d %d",
        n_cycles,
        n_countable,
        reset_start,
        reset_end,
        stall_start,
        first_random,
        stim_users
    );
    $fclose(fd);
    if (count != 7 || n_cycles > MAX_CYCLES) $fatal(1, "bad params.txt");
    if (stim_users != N_USER) begin
      $display("TEST FAILED: stimulus is for %0d beams, the bank has %0d", stim_users, N_USER);
      $fatal(1);
    end
    $readmemh("stim.hex", stim_mem, 0, n_cycles - 1);
    fd = $fopen("blocks.txt", "r");
    if (fd == 0) $fatal(1, "blocks.txt missing");
    while ($fscanf(
        fd, "%h %d %d %d %d %d %d %d", tag, cls, segment, index, decide, newest, timed, lead
    ) == 8) begin
      exp_cls[tag]     = cls;
      exp_segment[tag] = segment;
      exp_index[tag]   = index;
      exp_decide[tag]  = decide;
      exp_newest[tag]  = newest;
      exp_timed[tag]   = (timed != 0);
      exp_lead[tag]    = lead;
      for (int beam = 0; beam < N_USER; beam++) begin
        void'($fscanf(fd, "%d %d %d", epoch, trans, keep));
        exp_epoch[beam][tag] = epoch;
        exp_trans[beam][tag] = (trans != 0);
        exp_keep[beam][tag]  = (keep != 0);
        if (cls == 3 && timed != 0 && keep != 0) keep_expected[beam]++;
      end
      if (decide < reset_start) countable_pre++;
      else if (decide >= reset_end) countable_post++;
      if (cls == 2 && decide < first_random) ended_before_random++;

      // Leading blocks of a timeline or of the run after the reset, with the sink ready
      if (cls == 3 && timed != 0 && lead >= 0) begin
        lead_expected++;
        if (lead == 0) first_expected++;
      end
    end
    $fclose(fd);
    $display("tb: %0d beams, %0d cycles, %0d countable blocks (%0d before the reset, %0d after)",
             N_USER, n_cycles, n_countable, countable_pre, countable_post);
    $display("tb: %0d leading blocks to deliver with the sink ready, %0d of them first",
             lead_expected, first_expected);
  endtask

  // Drive the frame stream and the sinks on the falling edge
  task automatic drive(input int index);
    if (index < n_cycles) begin
      stim = stim_t'(stim_mem[index]);
    end else begin
      stim.rst   = 1'b0;
      stim.mode  = MODE_READY;
      stim.valid = 1'b0;
      stim.slot  = SLOT_W'(index);
      stim.data  = '0;
    end
    rst_n               = ~stim.rst;
    canc_sfb_side.valid = stim.valid;
    canc_sfb_side.gen   = stim.gen;
    canc_sfb_side.tag   = stim.tag;
    canc_sfb_side.slot  = stim.slot;
    canc_sfb_epoch      = stim.epoch;
    canc_sfb_switch     = stim.switched;
    canc_sfb_data       = stim.data;
    for (int beam = 0; beam < N_USER; beam++) begin
      case (stim.mode)
        MODE_READY:  m_axis_beam_tready[beam] = 1'b1;
        MODE_RANDOM: m_axis_beam_tready[beam] = ($urandom % 8) != 0;
        MODE_STALL:  m_axis_beam_tready[beam] = 1'b0;
        default:     m_axis_beam_tready[beam] = ($urandom % 2) != 0;
      endcase
    end
  endtask

  // Check one accepted beat
  task automatic take_beat(input int beam);
    dln_beam_user_t user;
    dln_cpx_t data;
    longint unsigned tag;
    logic [SLOT_W-1:0] index;
    bit disc;
    int latency;
    int sample_re;
    int sample_im;
    user = dln_beam_user_t'(m_axis_beam_tuser[beam]);
    data = dln_cpx_t'(m_axis_beam_tdata[beam]);
    index = user.time_at[SLOT_W-1:0];
    tag = {user.time_at[TIME_W-1:SLOT_W], SLOT_W'(0)};
    sample_re = data.re;
    sample_im = data.im;
    $fwrite(beats_fd, "%0d %0d %0d %0d\n", beam, user.time_at, sample_re, sample_im);
    if (m_axis_beam_tlast[beam] != (index == SLOT_W'(HOP - 1))) begin
      fail($sformatf("beam %0d: tlast %0b on beat %0d", beam, m_axis_beam_tlast[beam], index));
    end
    if (index == '0) begin
      if (in_block[beam]) fail($sformatf("beam %0d: block %h cut short", beam, block_tag[beam]));
      in_block[beam]   = 1'b1;
      block_tag[beam]  = tag;
      block_user[beam] = user;
      if (!exp_cls.exists(tag)) begin
        fail($sformatf("beam %0d: block %h is not a block of the stream", beam, tag));
        return;
      end
      if (exp_cls[tag] != 3) begin
        fail($sformatf("beam %0d: block %h delivered, its timeline ended", beam, tag));
      end
      if (user.epoch != EPOCH_W'(exp_epoch[beam][tag]) || user.trans != exp_trans[beam][tag]) begin
        fail($sformatf(
             "beam %0d: block %h epoch %0d trans %0b, expected %0d %0b",
             beam,
             tag,
             user.epoch,
             user.trans,
             exp_epoch[beam][tag],
             exp_trans[beam][tag]
             ));
      end
      disc = !have_last[beam] || exp_segment[tag] != last_segment[beam]
             || exp_index[tag] != last_index[beam] + 1;
      if (user.disc != disc) begin
        fail($sformatf("beam %0d: block %h disc %0b, expected %0b", beam, tag, user.disc, disc));
      end
      if (have_last[beam] && exp_segment[tag] == last_segment[beam]
          && exp_index[tag] <= last_index[beam]) begin
        fail($sformatf("beam %0d: block %h out of order", beam, tag));
      end
      if (user.trans) trans_seen[beam]++;
      if (user.trans && exp_keep[beam][tag] && exp_timed[tag]) keep_seen[beam]++;
      if (exp_lead[tag] >= 0 && exp_timed[tag]) begin
        lead_seen[beam]++;
        if (exp_lead[tag] == 0 && user.disc) first_seen[beam]++;
      end
      if (exp_timed[tag]) begin
        latency = cycle - exp_newest[tag];
        lat_count++;
        if (latency < lat_min) lat_min = latency;
        if (latency > lat_max) lat_max = latency;
      end
    end else begin
      if (!in_block[beam] || tag != block_tag[beam]) begin
        fail($sformatf("beam %0d: beat %0d of block %h without its beat 0", beam, index, tag));
      end
      if (user.disc != block_user[beam].disc || user.trans != block_user[beam].trans
          || user.epoch != block_user[beam].epoch
          || user.time_at != block_user[beam].time_at + TIME_W'(index)) begin
        fail($sformatf("beam %0d: beat %0d of block %h changes its sideband", beam, index, tag));
      end
    end
    if (index == SLOT_W'(HOP - 1) && in_block[beam]) begin
      in_block[beam]     = 1'b0;
      have_last[beam]    = 1'b1;
      last_segment[beam] = exp_segment.exists(tag) ? exp_segment[tag] : -1;
      last_index[beam]   = exp_index.exists(tag) ? exp_index[tag] : -1;
      if (cycle < reset_start) delivered_pre[beam]++;
      else delivered_post[beam]++;
    end
  endtask

  // Watch the outputs on the rising edge
  always @(posedge clk) begin
    if (running) begin
      for (int beam = 0; beam < N_USER; beam++) begin
        if (!rst_n) begin
          if (m_axis_beam_tvalid[beam]) fail($sformatf("beam %0d: tvalid in reset", beam));
          in_block[beam]  = 1'b0;
          have_last[beam] = 1'b0;
          held_q[beam]    = 1'b0;
          continue;
        end
        if (held_q[beam] && (!m_axis_beam_tvalid[beam] || m_axis_beam_tdata[beam] != held_data[beam]
            || m_axis_beam_tuser[beam] != held_user[beam] || m_axis_beam_tlast[beam] != held_last[beam])) begin
          fail($sformatf("beam %0d: beat changed before tready", beam));
        end
        held_q[beam]    = m_axis_beam_tvalid[beam] && !m_axis_beam_tready[beam];
        held_data[beam] = m_axis_beam_tdata[beam];
        held_user[beam] = m_axis_beam_tuser[beam];
        held_last[beam] = m_axis_beam_tlast[beam];
        if (m_axis_beam_tvalid[beam] && m_axis_beam_tready[beam]) take_beat(beam);
        if (sfb_wbank_drop[beam]) begin
          if (cycle < reset_start) drops_pre[beam]++;
          else drops_post[beam]++;
          if (cycle < first_random) drops_early[beam]++;
          if (cycle >= stall_start && cycle < stall_start + 1000) drops_stall[beam]++;
        end
      end
    end
  end

  // Final accounting
  task automatic finish_checks();
    int lost;
    for (int beam = 0; beam < N_USER; beam++) begin
      lost = countable_pre - delivered_pre[beam] - drops_pre[beam];
      $display(
          "tb: beam %0d delivered %0d + %0d, dropped %0d + %0d, lost at reset %0d, trans blocks %0d",
          beam, delivered_pre[beam], delivered_post[beam], drops_pre[beam], drops_post[beam], lost,
          trans_seen[beam]);
      if (in_block[beam]) fail($sformatf("beam %0d: block %h unfinished", beam, block_tag[beam]));
      if (lost < 0 || lost > int'(MAX_LOST)) begin
        fail($sformatf("beam %0d: %0d blocks unaccounted before the reset", beam, lost));
      end
      if (delivered_post[beam] + drops_post[beam] != countable_post) begin
        fail($sformatf(
             "beam %0d: %0d delivered and %0d dropped after the reset, %0d expected",
             beam,
             delivered_post[beam],
             drops_post[beam],
             countable_post
             ));
      end
      if (drops_early[beam] != ended_before_random) begin
        fail($sformatf(
             "beam %0d: %0d drops while the sink was ready, %0d expected",
             beam,
             drops_early[beam],
             ended_before_random
             ));
      end
      if (drops_stall[beam] == 0) fail($sformatf("beam %0d: the long stall dropped nothing", beam));
      if (delivered_pre[beam] + delivered_post[beam] < int'(MIN_BLOCKS)) begin
        fail($sformatf(
             "beam %0d: only %0d blocks delivered", beam, delivered_pre[beam] + delivered_post[beam]
             ));
      end
      if (trans_seen[beam] == 0) fail($sformatf("beam %0d: no transition block delivered", beam));
      $display("tb: beam %0d leading blocks %0d of %0d, first with DISC %0d of %0d", beam,
               lead_seen[beam], lead_expected, first_seen[beam], first_expected);
      $display("tb: beam %0d TRANS after a switch that keeps the epoch %0d of %0d", beam,
               keep_seen[beam], keep_expected[beam]);
      if (lead_expected == 0 || lead_seen[beam] != lead_expected) begin
        fail($sformatf(
             "beam %0d: %0d leading blocks delivered, %0d expected",
             beam,
             lead_seen[beam],
             lead_expected
             ));
      end
      if (first_expected == 0 || first_seen[beam] != first_expected) begin
        fail($sformatf(
             "beam %0d: %0d first blocks delivered with DISC, %0d expected",
             beam,
             first_seen[beam],
             first_expected
             ));
      end
      if (keep_expected[beam] == 0 || keep_seen[beam] != keep_expected[beam]) begin
        fail($sformatf(
             "beam %0d: %0d blocks with TRANS after a switch that keeps the epoch, %0d expected",
             beam,
             keep_seen[beam],
             keep_expected[beam]
             ));
      end
    end
    $display("tb: latency %0d to %0d cycles from slot 0 of the newest frame over %0d blocks",
             lat_min, lat_max, lat_count);
    if (lat_count == 0 || lat_min != lat_max || lat_max > int'(MAX_LATENCY)) begin
      fail("latency with the sink ready is not constant or exceeds the budget");
    end
  endtask

  initial begin
    errors    = 0;
    running   = 1'b0;
    lat_min   = 1 << 30;
    lat_max   = 0;
    lat_count = 0;
    for (int beam = 0; beam < N_USER; beam++) begin
      in_block[beam]       = 1'b0;
      have_last[beam]      = 1'b0;
      held_q[beam]         = 1'b0;
      delivered_pre[beam]  = 0;
      delivered_post[beam] = 0;
      drops_pre[beam]      = 0;
      drops_post[beam]     = 0;
      drops_early[beam]    = 0;
      drops_stall[beam]    = 0;
      trans_seen[beam]     = 0;
      keep_seen[beam]      = 0;
      lead_seen[beam]      = 0;
      first_seen[beam]     = 0;
      keep_expected[beam]  = 0;
    end
    load_files();
    beats_fd           = $fopen("beats.txt", "w");

    // Reset, then one stimulus line per cycle from the first cycle after reset
    rst_n              = 1'b0;
    canc_sfb_side      = '0;
    canc_sfb_data      = '0;
    canc_sfb_epoch     = '0;
    canc_sfb_switch    = '0;
    m_axis_beam_tready = '0;
    repeat (4) @(negedge clk);
    running = 1'b1;
    for (cycle = 0; cycle < n_cycles + int'(DRAIN_CYCLES); cycle++) begin
      drive(cycle);
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        $display("tb: cycle %0d, beam 0 delivered %0d blocks, dropped %0d", cycle,
                 delivered_pre[0] + delivered_post[0], drops_pre[0] + drops_post[0]);
      end
    end
    running = 1'b0;
    $fclose(beats_fd);
    finish_checks();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "sfb unit test failed");
    end
  end

endmodule
