// FFT delay commutator

module dln_afb_comm #(
    parameter type data_t = logic [31:0],
    parameter int unsigned DELAY = 8
) (
    input logic clk_i,

    input data_t stage_comm_upper,
    input data_t stage_comm_lower,
    input logic  ctrl_comm_swap,

    output data_t comm_stage_upper,
    output data_t comm_stage_lower
);

  data_t [DELAY-1:0] lower_line_q;
  data_t [DELAY-1:0] upper_line_q;

  // Delay the lower path, swap, then delay the upper path
  always_ff @(posedge clk_i) begin
    lower_line_q[0] <= stage_comm_lower;
    upper_line_q[0] <= ctrl_comm_swap ? lower_line_q[DELAY-1] : stage_comm_upper;
    for (int unsigned i = 1; i < DELAY; i++) begin
      lower_line_q[i] <= lower_line_q[i-1];
      upper_line_q[i] <= upper_line_q[i-1];
    end
  end

  assign comm_stage_upper = upper_line_q[DELAY-1];
  assign comm_stage_lower = ctrl_comm_swap ? stage_comm_upper : lower_line_q[DELAY-1];

endmodule
