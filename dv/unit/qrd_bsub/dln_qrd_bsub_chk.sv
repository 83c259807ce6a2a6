// Back-substitution checker

module dln_qrd_bsub_chk
  import dln_pkg::*;
  import dln_qrd_pkg::*;
#(
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX = 8,
    localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1,
    localparam int unsigned ROW_IDX_W = $clog2(N_AUX)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  cap_valid_i,
    input logic                  cap_slot_i,
    input logic [ ROW_IDX_W-1:0] cap_row_i,
    input logic                  start_i,
    input logic [    USER_W-1:0] start_beam_i,
    input logic [QRD_PAIR_W-1:0] start_pair_i,
    input logic                  done_o,
    input logic [    USER_W-1:0] done_beam_o,
    input logic [     SUB_W-1:0] done_subband_o,
    input logic                  done_held_o
);

  localparam int unsigned ROUND = QRD_N_PASS * QRD_N_SLOT;
  localparam int unsigned AGE_W = $clog2(ROUND) + 1;

  logic                  busy_q;
  logic [           1:0] seen_q;
  logic [    USER_W-1:0] beam_q;
  logic [QRD_PAIR_W-1:0] pair_q;
  logic [     AGE_W-1:0] age_q;
  logic [           1:0] seen_next;
  logic                  done_last;

  // Track the pair in flight
  assign seen_next = seen_q | (2'(done_o) << done_subband_o[0]);
  assign done_last = done_o && busy_q && (&seen_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      seen_q <= '0;
      beam_q <= '0;
      pair_q <= '0;
      age_q  <= '0;
    end else begin
      if (start_i) begin
        busy_q <= 1'b1;
        seen_q <= '0;
        beam_q <= start_beam_i;
        pair_q <= start_pair_i;
        age_q  <= '0;
      end else begin
        if (done_last) begin
          busy_q <= 1'b0;
        end
        if (done_o) begin
          seen_q <= seen_next;
        end
        if (busy_q && age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
      end
    end
  end

  // Start only with the last row of the second problem, one pair at a time
  start_with_last_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> cap_valid_i && cap_slot_i && int'(cap_row_i) == N_AUX - 1);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  // Each solution belongs to the pair in flight and leaves once
  done_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o |-> busy_q && done_beam_o == beam_q && done_subband_o[SUB_W-1:1] == pair_q
      && !seen_q[done_subband_o[0]]);

  // The first problem of the pair leaves first
  done_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && done_subband_o[0] |-> seen_q[0]);

  // Both solutions leave within one round of the start
  done_within_round :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> int'(age_q) < ROUND);

  // Test plan cover points
  c_solved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && !done_held_o);
  c_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o && done_held_o);
  c_pair_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_last);

endmodule
