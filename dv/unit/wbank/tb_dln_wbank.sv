// Weight bank unit testbench

module tb_dln_wbank;

  localparam int unsigned TIMEOUT_CYCLES = 4_000_000;

  logic              clk;
  logic              large_done;
  logic              small_done;
  int unsigned       large_errors;
  int unsigned       small_errors;
  int unsigned       counter_errors;
  int unsigned       cycles;

  logic              counter_rst_n;
  logic              counter_event;
  logic              counter_clear;
  logic        [3:0] counter_value;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Both builds run side by side, each with its own model
  tb_wbank_env #(
      .N_ELEM   (32),
      .N_USER   (4),
      .N_AUX    (8),
      .NAME     ("large"),
      .SYNC_TIME(64'h0000_0001_FFFF_F800),
      .SEED     (1)
  ) u_large (
      .clk   (clk),
      .done  (large_done),
      .errors(large_errors)
  );

  tb_wbank_env #(
      .N_ELEM   (8),
      .N_USER   (2),
      .N_AUX    (4),
      .NAME     ("small"),
      .SYNC_TIME(64'h0000_0000_FFFF_FC00),
      .SEED     (2)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .errors(small_errors)
  );

  // A narrow counter shows saturation and the clear rules in a few cycles
  dln_stat_counter #(
      .WIDTH(4)
  ) u_counter (
      .clk_i  (clk),
      .rst_ni (counter_rst_n),
      .event_i(counter_event),
      .clear_i(counter_clear),
      .count_o(counter_value)
  );

  task automatic counter_step(input logic event_in, input logic clear_in,
                              input logic [3:0] expected_before, input string what);
    @(posedge clk);
    counter_event <= event_in;
    counter_clear <= clear_in;
    @(negedge clk);
    if (counter_value !== expected_before) begin
      counter_errors++;
      $display("[counter] %s: %0d, expected %0d", what, counter_value, expected_before);
    end
  endtask

  initial begin
    counter_errors = 0;
    counter_rst_n  = 1'b0;
    counter_event  = 1'b0;
    counter_clear  = 1'b0;
    repeat (2) @(posedge clk);
    counter_rst_n <= 1'b1;
    $display("[counter] saturation and clear rules");
    for (int i = 0; i < 20; i++) begin
      counter_step(1'b1, 1'b0, 4'((i > 15) ? 15 : i), "counting");
    end
    counter_step(1'b1, 1'b1, 4'd15, "saturated");
    counter_step(1'b0, 1'b1, 4'd1, "event in the clearing cycle");
    counter_step(1'b0, 1'b0, 4'd0, "cleared");
    counter_step(1'b0, 1'b0, 4'd0, "idle");
  end

  // Watch the clock and give the verdict
  initial begin
    cycles = 0;

    // Let both environments clear their done flags first
    repeat (2) @(posedge clk);
    while (!(large_done && small_done) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (cycles % 50_000 == 0) $display("[tb] %0d cycles", cycles);
    end
    if (large_done !== 1'b1 || small_done !== 1'b1) begin
      $display("[tb] timeout after %0d cycles", cycles);
      $display("TEST FAILED");
      $fatal(1, "timeout");
    end
    $display("[tb] %0d cycles, errors: large %0d, small %0d, counter %0d", cycles, large_errors,
             small_errors, counter_errors);
    if (large_errors == 0 && small_errors == 0 && counter_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "errors");
    end
  end

endmodule
