// Saturating read-to-clear event counter

module dln_stat_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             event_i,
    input  logic             clear_i,
    output logic [WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] count_q;
  logic             count_en;
  logic [WIDTH-1:0] count_next;
  logic             saturated;

  assign saturated = &count_q;

  // An event in the clearing cycle is kept as the first count after the clear
  always_comb begin
    count_en   = clear_i || (event_i && !saturated);
    count_next = count_q + WIDTH'(1'b1);
    if (clear_i) begin
      count_next = WIDTH'(event_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_next;
    end
  end

  assign count_o = count_q;

endmodule
