// Beamformer checker

module dln_comb_chk
  import dln_pkg::*;
#(
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input dln_side_t                           side_p0,
    input logic      [  N_USER:0]              bank_q,
    input logic      [  N_USER:0]              comb_wbank_applied,
    input dln_pend_t [  N_USER:0]              wbank_comb_pend,
    input logic      [N_BEAM-1:0]              comb_wbank_sat,
    input dln_side_t                           comb_canc_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch,
    input logic      [ N_AUX-1:0]              comb_snap_aux_changed
);

  // Apply a commit only as its frame starts
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (comb_wbank_applied != '0) |-> (side_p0.slot == '0))
  else $error("comb: applied pulse outside slot 0");

  // Flip bank bits only at frame starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(bank_q) |-> (side_p0.slot == '0))
  else $error("comb: bank bit changed inside a frame");

  // Apply only a pending commit of this frame's tag and generation
  for (genvar i = 0; i <= N_USER; i++) begin : g_target
    assert property (@(posedge clk_i) disable iff (!rst_ni) comb_wbank_applied[i] |-> $past(
        wbank_comb_pend[i].valid
    ) && ($past(
        wbank_comb_pend[i].time_at
    ) == side_p0.tag) && ($past(
        wbank_comb_pend[i].gen
    ) == side_p0.gen))
    else $error("comb: target %0d applied without a matching pending commit", i);
  end

  // Hold one epoch per frame at the outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) (comb_canc_side.slot != '0) && $stable(
      comb_canc_side.tag
  ) && $stable(
      comb_canc_side.gen
  ) |-> $stable(
      comb_canc_epoch
  ))
  else $error("comb: epoch changed inside a frame");

  // Mark an auxiliary switch on the first slot of its frame
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (comb_snap_aux_changed != '0) |-> (comb_canc_side.slot == '0))
  else $error("comb: auxiliary change mask outside slot 0");

  // Report saturation only for valid frames
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (comb_wbank_sat != '0) |-> comb_canc_side.valid)
  else $error("comb: saturation reported on an invalid frame");

  // Test plan cover points
  c_beam_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comb_wbank_applied[N_USER-1:0] != '0);
  c_aux_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) comb_snap_aux_changed != '0);
  c_beam_and_aux_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      comb_wbank_applied[N_USER] && comb_wbank_applied[N_USER-1:0] != '0);

endmodule
