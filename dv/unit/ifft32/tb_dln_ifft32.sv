// Inverse FFT unit testbench

module tb_dln_ifft32;

  import dln_pkg::*;
  import dln_sfb_pkg::*;

  localparam int unsigned MAX_CYCLES = 20000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned LATENCY = 26;
  localparam int unsigned DRAIN_CYCLES = LATENCY + HOP;
  localparam int unsigned STIM_W = 2 + SLOT_W + N_LANE * 2 * SAMPLE_W;
  localparam int unsigned EXPECT_W = 1 + N_LANE * 2 * FFT_W;

  // Hex lines are whole digits, the top bits are zero
  localparam int unsigned STIM_HEX_W = 4 * ((STIM_W + 3) / 4);
  localparam int unsigned EXPECT_HEX_W = 4 * ((EXPECT_W + 3) / 4);

  localparam int FFT_MAX = 2 ** (FFT_W - 1) - 1;
  localparam int FFT_MIN = -(2 ** (FFT_W - 1));

  typedef struct packed {
    logic                  rst;
    logic                  odd;
    logic [SLOT_W-1:0]     slot;
    dln_cpx_t [N_LANE-1:0] data;
  } stim_t;

  typedef struct packed {
    logic                      check;
    dln_sfb_fft_t [N_LANE-1:0] data;
  } expect_t;

  logic clk;
  logic rst_n;

  dln_cpx_t [N_LANE-1:0] in_data;
  dln_sfb_pos_t in_pos;
  dln_sfb_fft_t [N_LANE-1:0] out_data;
  dln_sfb_pos_t out_pos;

  logic [STIM_HEX_W-1:0] stim_mem[MAX_CYCLES];
  logic [EXPECT_HEX_W-1:0] expect_mem[MAX_CYCLES];
  dln_sfb_pos_t pos_mem[MAX_CYCLES];
  int n_cycles;
  int n_frames;
  int cycle;
  int last_reset;
  bit running;
  int errors;

  // Figures
  int frames_checked;
  int parts_checked;
  int parts_wrong;
  int largest_diff;
  int parts_at_max;
  int parts_at_min;
  int pos_checked;

  dln_ifft32 u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_data_i (in_data),
      .in_pos_i  (in_pos),
      .out_data_o(out_data),
      .out_pos_o (out_pos)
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

  // Read the stimulus and the expected points
  task automatic load_files();
    int fd;
    int count;
    fd = $fopen("params.txt", "r");
    if (fd == 0) $fatal(1, "params.txt missing: run prep.py first");
    count = $fscanf(fd, "%d %d", n_cycles, n_frames);
    $fclose(fd);
    if (count != 2 || n_cycles > MAX_CYCLES || n_frames == 0) $fatal(1, "bad params.txt");
    $readmemh("stim.hex", stim_mem, 0, n_cycles - 1);
    $readmemh("expect.hex", expect_mem, 0, n_cycles - 1);
    $display("tb: %0d cycles, %0d frames to check", n_cycles, n_frames);
  endtask

  // Drive one cycle of the frame stream on the falling edge
  task automatic drive(input int index);
    stim_t stim;
    if (index < n_cycles) begin
      stim = stim_t'(stim_mem[index][STIM_W-1:0]);
    end else begin
      stim.rst  = 1'b0;
      stim.odd  = in_pos.odd ^ (in_pos.slot == SLOT_W'(HOP - 1));
      stim.slot = in_pos.slot + SLOT_W'(1);
      stim.data = '0;
    end
    rst_n                     = ~stim.rst;
    in_pos.odd                = stim.odd;
    in_pos.slot               = stim.slot;
    in_data                   = stim.data;
    pos_mem[index%MAX_CYCLES] = in_pos;
    if (stim.rst) last_reset = index;
  endtask

  // Compare one part with its expected value
  function automatic void compare(input int got, input int want, input string name);
    int diff;
    parts_checked++;
    diff = got > want ? got - want : want - got;
    if (diff > largest_diff) largest_diff = diff;
    if (want == FFT_MAX) parts_at_max++;
    if (want == FFT_MIN) parts_at_min++;
    if (diff != 0) begin
      parts_wrong++;
      fail($sformatf("%s is %0d, expected %0d", name, got, want));
    end
  endfunction

  // Check the output of the input cycle LATENCY cycles back
  always @(posedge clk) begin
    int source;
    expect_t want;
    if (running) begin
      source = cycle - int'(LATENCY);
      if (source >= 0 && source < n_cycles && source > last_reset) begin
        pos_checked++;
        if (out_pos != pos_mem[source%MAX_CYCLES]) begin
          fail($sformatf(
               "position odd %0b slot %0d, expected odd %0b slot %0d",
               out_pos.odd,
               out_pos.slot,
               pos_mem[source%MAX_CYCLES].odd,
               pos_mem[source%MAX_CYCLES].slot
               ));
        end
        want = expect_t'(expect_mem[source][EXPECT_W-1:0]);
        if (want.check) begin
          for (int lane = 0; lane < N_LANE; lane++) begin
            compare(out_data[lane].re, want.data[lane].re, $sformatf(
                    "point %0d re", pos_mem[source%MAX_CYCLES].slot + lane * HOP));
            compare(out_data[lane].im, want.data[lane].im, $sformatf(
                    "point %0d im", pos_mem[source%MAX_CYCLES].slot + lane * HOP));
          end
          if (pos_mem[source%MAX_CYCLES].slot == SLOT_W'(HOP - 1)) begin
            frames_checked++;
            if (frames_checked % 100 == 0) begin
              $display("tb: %0d frames checked, %0d parts wrong", frames_checked, parts_wrong);
            end
          end
        end
      end
    end
  end

  initial begin
    errors         = 0;
    running        = 1'b0;
    last_reset     = -1;
    frames_checked = 0;
    parts_checked  = 0;
    parts_wrong    = 0;
    largest_diff   = 0;
    parts_at_max   = 0;
    parts_at_min   = 0;
    pos_checked    = 0;
    load_files();

    // Reset, then one stimulus line per cycle
    rst_n   = 1'b0;
    in_pos  = '0;
    in_data = '0;
    repeat (4) @(negedge clk);
    running = 1'b1;
    for (cycle = 0; cycle < n_cycles + int'(DRAIN_CYCLES); cycle++) begin
      drive(cycle);
      @(negedge clk);
    end
    running = 1'b0;

    // Report the figures
    $display("tb: %0d frames and %0d parts checked, %0d parts wrong, largest difference %0d LSB",
             frames_checked, parts_checked, parts_wrong, largest_diff);
    $display("tb: expected parts at the positive limit %0d, at the negative limit %0d",
             parts_at_max, parts_at_min);
    $display("tb: %0d output positions checked", pos_checked);
    if (frames_checked != n_frames) begin
      fail($sformatf("%0d frames checked, %0d expected", frames_checked, n_frames));
    end
    if (parts_at_max == 0 || parts_at_min == 0) fail("no expected part at a clip limit");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "ifft32 unit test failed");
    end
  end

endmodule
