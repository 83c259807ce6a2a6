// Back-substitution unit testbench

module tb_dln_qrd_bsub;

  localparam int unsigned TIMEOUT_CYCLES = 4_000_000;

  logic clk = 1'b0;
  logic large_done;
  logic small_done;
  int unsigned large_errors;
  int unsigned small_errors;

  always #1 clk = ~clk;

  tb_qrd_bsub_env #(
      .N_USER(4),
      .N_AUX (8),
      .NAME  ("large")
  ) u_large (
      .clk_i   (clk),
      .done_o  (large_done),
      .errors_o(large_errors)
  );

  tb_qrd_bsub_env #(
      .N_USER(2),
      .N_AUX (4),
      .NAME  ("small")
  ) u_small (
      .clk_i   (clk),
      .done_o  (small_done),
      .errors_o(small_errors)
  );

  // Wait for both builds, then give the verdict
  initial begin
    wait (large_done === 1'b1 && small_done === 1'b1);
    if (large_errors == 0 && small_errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors in the large build, %0d in the small build)", large_errors,
               small_errors);
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("TEST FAILED (watchdog after %0d cycles)", TIMEOUT_CYCLES);
    $finish;
  end

endmodule
