// Power meter checker

module dln_power_chk
  import dln_pkg::*;
  import dln_wbank_pkg::*;
#(
    parameter  int unsigned N_USER = 4,
    localparam int unsigned N_PATH = 2,
    localparam int unsigned TAG_W  = 32
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 restart_q,
    input logic [        N_PATH-1:0]            done,
    input logic                                 hold_valid_q,
    input logic [         TAG_W-1:0]            hold_tag,
    input logic [POWER_FRAMES_W-1:0]            hold_frames,
    input logic                                 report,
    input logic [        N_USER-1:0][TAG_W-1:0] power_main_q,
    input logic [        N_USER-1:0][TAG_W-1:0] power_canc_q,
    input logic [         TAG_W-1:0]            power_tag_q
);

  localparam int unsigned PATH_MAIN = 0;
  localparam int unsigned PATH_CANC = 1;
  localparam int unsigned WAIT_W = SLOT_W + 1;

  logic [WAIT_W-1:0] waiting_q;

  // Cycles since the beamformer finished a window that is not reported yet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else if (report || restart_q) begin
      waiting_q <= '0;
    end else if (done[PATH_MAIN]) begin
      waiting_q <= WAIT_W'(1);
    end else if (waiting_q != '0) begin
      waiting_q <= waiting_q + WAIT_W'(1);
    end
  end

  // The canceller finishes the same window within a frame, before the next one can end
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiting_q < WAIT_W'(N_SLOT))
  else $error("power: beamformer result waited %0d cycles for the canceller", waiting_q);

  // A canceller result with a held beamformer result is always reported
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done[PATH_CANC] && hold_valid_q && !restart_q |-> report)
  else $error("power: canceller window %08h does not match the held one", hold_tag);

  // Report only aligned windows
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    report |-> (hold_tag[SLOT_W-1:0] == '0) &&
        (((hold_tag >> SLOT_W) & ~({TAG_W{1'b1}} << hold_frames)) == '0))
  else $error("power: reported window %08h is not aligned to its length", hold_tag);

  // Change the results only at a report
  assert property (@(posedge clk_i) disable iff (!rst_ni) !report |=> $stable(
      power_main_q
  ) && $stable(
      power_canc_q
  ) && $stable(
      power_tag_q
  ))
  else $error("power: results changed without a report");

endmodule
