// Power meter test environment

module tb_power_env
  import dln_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned DELAY = 10,
    parameter string NAME = "large",
    parameter int unsigned SEED = 1,
    parameter bit LONG_WINDOW = 1'b0
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  localparam int unsigned REPORT_BOUND = 16;

  // Sample patterns of a frame
  typedef enum int unsigned {
    FILL_RANDOM,
    FILL_SMALL,
    FILL_FULL,
    FILL_LOWEST,
    FILL_ZERO
  } fill_e;

  typedef struct {
    longint unsigned  tag;
    logic [GEN_W-1:0] gen;
    bit               valid;
    int unsigned      length;
    fill_e            fill;
    int unsigned      seed;
    longint unsigned  start;
    longint unsigned  main_power[N_USER];
    longint unsigned  canc_power[N_USER];
  } frame_t;

  typedef struct {
    longint unsigned cycle;
    logic [3:0]      frames;
  } write_t;

  typedef struct {
    logic [31:0]     tag;
    logic [31:0]     main[N_USER];
    logic [31:0]     canc[N_USER];
    longint unsigned due;
    bit              optional;
  } report_t;

  logic                                     rst_n;
  dln_cpx_t        [N_USER-1:0][N_LANE-1:0] main_data;
  dln_side_t                                main_side;
  dln_cpx_t        [N_USER-1:0][N_LANE-1:0] canc_data;
  dln_side_t                                canc_side;
  dln_cpx_t        [N_USER-1:0][N_LANE-1:0] canc_pipe_data  [DELAY];
  dln_side_t                                canc_pipe_side  [DELAY];
  logic            [       3:0]             power_frames;
  logic                                     power_restart;
  logic            [N_USER-1:0][      31:0] power_main;
  logic            [N_USER-1:0][      31:0] power_canc;
  logic            [      31:0]             power_tag;

  frame_t                                   frames          [    $];
  write_t                                   writes          [    $];
  report_t                                  expected        [    $];
  longint unsigned                          cycle;
  int unsigned                              errors;
  int unsigned                              reports_seen;
  logic            [      31:0]             largest_seen;
  int unsigned                              windows_dropped;
  bit                                       running;

  dln_power #(
      .N_USER(N_USER)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .comb_canc_main     (main_data),
      .comb_canc_side     (main_side),
      .canc_sfb_data      (canc_data),
      .canc_sfb_side      (canc_side),
      .wbank_power_frames (power_frames),
      .wbank_power_restart(power_restart),
      .power_wbank_main   (power_main),
      .power_wbank_canc   (power_canc),
      .power_wbank_tag    (power_tag)
  );

  function automatic void fail(input string what);
    errors++;
    $display("[%s] ERROR at cycle %0d: %s", NAME, cycle, what);
  endfunction

  // Mix the arguments into one pseudo-random word
  function automatic int unsigned mix(input int unsigned a, input int unsigned b);
    int unsigned x;
    x = a * 32'h9E37_79B1 ^ (b + 32'h7F4A_7C15 + (a << 6) + (a >> 2));
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x;
  endfunction

  // One part of one sample, from the frame's pattern
  function automatic logic signed [15:0] part(input frame_t frame, input int unsigned slot,
                                              input int unsigned path, input int unsigned index);
    int unsigned word;
    word = mix(frame.seed, ((slot * 2 + path) << 8) + index);
    case (frame.fill)
      FILL_SMALL: return 16'($signed(word[7:0]));
      FILL_FULL: return word[0] ? 16'sh8000 : 16'sh7FFF;
      FILL_LOWEST: return 16'sh8000;
      FILL_ZERO: return '0;
      default: return word[15:0];
    endcase
  endfunction

  function automatic dln_cpx_t sample (input frame_t frame, input int unsigned slot,
                                       input int unsigned path, input int unsigned beam,
                                       input int unsigned lane);
    dln_cpx_t value;
    value.re = part(frame, slot, path, (beam * 2 + lane) * 2);
    value.im = part(frame, slot, path, (beam * 2 + lane) * 2 + 1);
    return value;
  endfunction

  // Sum of re^2 + im^2 over a frame, both lanes, one beam
  function automatic longint unsigned frame_power(input frame_t frame, input int unsigned path,
                                                  input int unsigned beam);
    longint unsigned total = 0;
    dln_cpx_t value;
    for (int unsigned slot = 0; slot < frame.length; slot++) begin
      for (int unsigned lane = 0; lane < N_LANE; lane++) begin
        value = sample (frame, slot, path, beam, lane);
        total += longint'(value.re) * longint'(value.re) + longint'(value.im) * longint'(value.im);
      end
    end
    return total;
  endfunction

  // Append frames of one timeline
  function automatic void add_frames(input longint unsigned first_tag, input int unsigned count,
                                     input logic [GEN_W-1:0] gen, input bit valid,
                                     input fill_e fill);
    frame_t frame;
    for (int unsigned i = 0; i < count; i++) begin
      frame.tag    = first_tag + 16 * i;
      frame.gen    = gen;
      frame.valid  = valid;
      frame.length = N_SLOT;
      frame.fill   = (fill == FILL_RANDOM && $urandom % 8 == 0) ? FILL_SMALL : fill;
      frame.seed   = $urandom;
      frames.push_back(frame);
    end
  endfunction

  // Frame start cycles, a short invalid frame where a release cuts one
  function automatic void place_frames();
    longint unsigned at = 0;
    foreach (frames[i]) begin
      frames[i].start = at;
      at += frames[i].length;
      for (int unsigned u = 0; u < N_USER; u++) begin
        frames[i].main_power[u] = frame_power(frames[i], 0, u);
        frames[i].canc_power[u] = frame_power(frames[i], 1, u);
      end
    end
  endfunction

  // Length in force for a window whose first sample enters in a cycle
  function automatic logic [3:0] frames_at(input longint unsigned at);
    logic [3:0] value = 4'd10;
    foreach (writes[i]) if (writes[i].cycle <= at) value = writes[i].frames;
    return value;
  endfunction

  // Expected reports: every aligned window of valid frames of one generation,
  // unless a restart lands between its first sample and its report
  function automatic void predict();
    int unsigned           count;
    int unsigned           last;
    longint unsigned       first_cycle;
    longint unsigned       last_cycle;
    longint unsigned       main_total;
    longint unsigned       canc_total;
    logic            [3:0] n;
    bit                    whole;
    bit                    killed;
    report_t               report;
    for (int unsigned i = 0; i < frames.size(); i++) begin
      if (!frames[i].valid || frames[i].length != N_SLOT) continue;
      first_cycle = frames[i].start;
      n = frames_at(first_cycle);
      if ((frames[i].tag >> 4) % (64'd1 << n) != 0) continue;
      count = 1 << n;
      last  = i + count - 1;
      whole = last < frames.size();
      for (int unsigned j = i; whole && j <= last; j++) begin
        whole = frames[j].valid && frames[j].length == N_SLOT && frames[j].gen == frames[i].gen &&
            frames[j].tag == frames[i].tag + 16 * (j - i);
      end
      if (!whole) continue;
      last_cycle = frames[last].start + N_SLOT - 1 + DELAY - 1;
      killed = 0;
      report.optional = 0;
      foreach (writes[w]) begin
        if (writes[w].cycle > first_cycle && writes[w].cycle <= last_cycle) killed = 1;
        if (writes[w].cycle > last_cycle && writes[w].cycle <= last_cycle + REPORT_BOUND) begin
          report.optional = 1;
        end
      end
      if (killed) begin
        windows_dropped++;
        continue;
      end
      report.tag = frames[i].tag[31:0];
      report.due = last_cycle + REPORT_BOUND;
      for (int unsigned u = 0; u < N_USER; u++) begin
        main_total = 0;
        canc_total = 0;
        for (int unsigned j = i; j <= last; j++) begin
          main_total += frames[j].main_power[u];
          canc_total += frames[j].canc_power[u];
        end
        report.main[u] = 32'(main_total >> (5 + n));
        report.canc[u] = 32'(canc_total >> (5 + n));
      end
      expected.push_back(report);
    end
  endfunction

  // Build the schedule: timelines, fill frames, a cut frame, restarts
  task automatic build_schedule();
    longint unsigned tag;
    longint unsigned at;
    int unsigned     cut;
    frame_t          frame;
    void'($urandom(SEED));

    // Short windows over random data, first window cut by the start tag
    tag = 64'h0000_0001_2345_6780;
    add_frames(tag, 150, 4'd1, 1'b1, FILL_RANDOM);
    tag += 16 * 150;

    // Fill frames of a re-sync, a frame cut by the release, a new timeline
    add_frames(tag, 9, 4'd1, 1'b0, FILL_ZERO);
    frame        = frames[$];
    frame.tag    = tag + 16 * 9;
    frame.length = 7;
    frames.push_back(frame);
    tag = 64'h0000_0002_0000_0A50;
    add_frames(tag, 200, 4'd2, 1'b1, FILL_RANDOM);
    tag += 16 * 200;

    // Invalid frames inside the timeline, then full-scale data
    add_frames(tag, 3, 4'd2, 1'b0, FILL_RANDOM);
    tag += 16 * 3;
    add_frames(tag, 64, 4'd2, 1'b1, FILL_FULL);
    tag += 16 * 64;
    add_frames(tag, 120, 4'd2, 1'b1, FILL_RANDOM);
    tag += 16 * 120;

    // One window of the longest length at full scale
    if (LONG_WINDOW) begin
      tag = (tag + (64'd16 << 15)) & ~((64'd16 << 15) - 1);
      add_frames(tag - 16 * 5, 5, 4'd2, 1'b1, FILL_RANDOM);
      add_frames(tag, 1 << 15, 4'd2, 1'b1, FILL_LOWEST);
      tag += 64'd16 << 15;
      add_frames(tag, 4, 4'd2, 1'b1, FILL_ZERO);
    end
    place_frames();

    // Restarts: lengths 0 to 3 early, then random spots and lengths
    at = 40;
    writes.push_back('{cycle: at, frames: 4'd0});
    writes.push_back('{cycle: at + 300, frames: 4'd1});
    writes.push_back('{cycle: at + 700, frames: 4'd1});
    writes.push_back('{cycle: at + 1301, frames: 4'd2});
    writes.push_back('{cycle: frames[160].start + 3, frames: 4'd0});
    writes.push_back('{cycle: frames[200].start + 15, frames: 4'd3});
    at = frames[300].start;
    repeat (6) begin
      at += 100 + $urandom % 400;
      writes.push_back('{cycle: at, frames: 4'($urandom % 4)});
    end
    cut = frames.size() - 1;
    if (LONG_WINDOW) begin
      writes.push_back('{cycle: frames[cut-(1<<15)-8].start, frames: 4'd15});
    end else begin
      writes.push_back('{cycle: at + 100, frames: 4'd4});
    end
    predict();
    $display("[%s] %0d frames, %0d restarts, %0d reports expected, %0d windows cut by restarts",
             NAME, frames.size(), writes.size(), expected.size(), windows_dropped);
  endtask

  // Drive one cycle of the beamformer side, and the canceller side behind it
  int unsigned frame_pos;
  int unsigned slot_pos;
  int unsigned write_pos;

  always @(posedge clk_i) begin
    if (running) begin
      frame_t frame;
      power_restart <= 1'b0;
      if (write_pos > 0 && writes[write_pos-1].cycle + 1 == cycle) begin
        power_frames <= writes[write_pos-1].frames;
      end
      if (write_pos < writes.size() && writes[write_pos].cycle == cycle) begin
        power_restart <= 1'b1;
        write_pos++;
      end
      if (frame_pos < frames.size()) begin
        frame = frames[frame_pos];
        main_side.valid <= frame.valid;
        main_side.gen   <= frame.gen;
        main_side.tag   <= frame.tag;
        main_side.slot  <= SLOT_W'(slot_pos);
        for (int unsigned u = 0; u < N_USER; u++) begin
          for (int unsigned l = 0; l < N_LANE; l++) begin
            main_data[u][l] <= sample (frame, slot_pos, 0, u, l);
            canc_pipe_data[0][u][l] <= sample (frame, slot_pos, 1, u, l);
          end
        end
        canc_pipe_side[0].valid <= frame.valid;
        canc_pipe_side[0].gen   <= frame.gen;
        canc_pipe_side[0].tag   <= frame.tag;
        canc_pipe_side[0].slot  <= SLOT_W'(slot_pos);
        slot_pos++;
        if (slot_pos == frame.length) begin
          slot_pos = 0;
          frame_pos++;
        end
      end else begin
        main_side <= '0;
        canc_pipe_side[0] <= '0;
      end
      for (int unsigned d = 1; d < DELAY; d++) begin
        canc_pipe_data[d] <= canc_pipe_data[d-1];
        canc_pipe_side[d] <= canc_pipe_side[d-1];
      end
      cycle <= cycle + 1;
    end
  end

  assign canc_data = canc_pipe_data[DELAY-1];
  assign canc_side = canc_pipe_side[DELAY-1];

  // Compare every change of the outputs with the next expected report
  logic [N_USER-1:0][31:0] last_main;
  logic [N_USER-1:0][31:0] last_canc;
  logic [      31:0]       last_tag;

  function automatic bit same_report(input report_t want);
    if (power_tag !== want.tag) return 0;
    for (int unsigned u = 0; u < N_USER; u++) begin
      if (power_main[u] !== want.main[u] || power_canc[u] !== want.canc[u]) return 0;
    end
    return 1;
  endfunction

  always @(negedge clk_i) begin
    report_t want;
    if (running && rst_n) begin
      if (power_main != last_main || power_canc != last_canc || power_tag != last_tag) begin
        reports_seen++;
        for (int unsigned u = 0; u < N_USER; u++) begin
          if (power_main[u] > largest_seen) largest_seen = power_main[u];
        end
        while (expected.size() > 1 && expected[0].optional && !same_report(
            expected[0]
        )) begin
          void'(expected.pop_front());
        end
        if (expected.size() == 0) begin
          fail($sformatf("report of tag %08h with none expected", power_tag));
        end else begin
          want = expected.pop_front();
          if (power_tag !== want.tag) begin
            fail($sformatf("report of tag %08h, expected %08h", power_tag, want.tag));
          end
          for (int unsigned u = 0; u < N_USER; u++) begin
            if (power_main[u] !== want.main[u] || power_canc[u] !== want.canc[u]) begin
              fail($sformatf(
                   "beam %0d tag %08h: main %0d canc %0d, expected %0d %0d",
                   u,
                   want.tag,
                   power_main[u],
                   power_canc[u],
                   want.main[u],
                   want.canc[u]
                   ));
            end
          end
        end
      end
      if (expected.size() > 0 && cycle > expected[0].due) begin
        if (!expected[0].optional) begin
          fail($sformatf(
               "report of tag %08h missing %0d cycles after its window",
               expected[0].tag,
               REPORT_BOUND
               ));
        end
        void'(expected.pop_front());
      end
      last_main = power_main;
      last_canc = power_canc;
      last_tag  = power_tag;
    end
  end

  // Reset, run the schedule, check the reset values and the tail
  initial begin
    done_o        = 1'b0;
    errors        = 0;
    reports_seen  = 0;
    largest_seen  = '0;
    running       = 0;
    cycle         = 0;
    frame_pos     = 0;
    slot_pos      = 0;
    write_pos     = 0;
    rst_n         = 1'b0;
    power_frames  = 4'd10;
    power_restart = 1'b0;
    main_side     = '0;
    main_data     = '0;
    for (int unsigned d = 0; d < DELAY; d++) begin
      canc_pipe_side[d] = '0;
      canc_pipe_data[d] = '0;
    end
    build_schedule();
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;
    @(negedge clk_i);
    if (power_main !== '0 || power_canc !== '0 || power_tag !== '0)
      fail("outputs not zero after reset");
    last_main = '0;
    last_canc = '0;
    last_tag  = '0;
    running   = 1;
    wait (frame_pos == frames.size());
    repeat (DELAY + 2 * REPORT_BOUND) @(posedge clk_i);
    running = 0;
    foreach (expected[i]) begin
      if (!expected[i].optional) fail($sformatf("report of tag %08h never came", expected[i].tag));
    end
    if (reports_seen < 100) fail($sformatf("only %0d reports", reports_seen));
    $display("[%s] %0d cycles, %0d reports checked, largest power %08h, errors %0d", NAME, cycle,
             reports_seen, largest_seen, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
