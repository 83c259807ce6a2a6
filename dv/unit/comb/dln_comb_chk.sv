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
    input logic      [N_USER-1:0]              switch_p0,
    input logic      [  N_USER:0]              bank_q,
    input logic      [  N_USER:0]              comb_wbank_applied,
    input dln_pend_t [  N_USER:0]              wbank_comb_pend,
    input logic      [N_BEAM-1:0]              comb_wbank_sat,
    input dln_side_t                           comb_canc_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch,
    input logic      [N_USER-1:0]              comb_canc_switch,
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

  // Raise a beam's switch flag on the frame where its own or the auxiliary target switches
  for (genvar u = 0; u < N_USER; u++) begin : g_switch
    assert property (@(posedge clk_i) disable iff (!rst_ni) (side_p0.slot == '0) |->
        (switch_p0[u] == (comb_wbank_applied[u] || comb_wbank_applied[N_USER])))
    else $error("comb: switch flag of beam %0d does not match the applied targets", u);

    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        comb_canc_epoch[u]
    ) |-> comb_canc_switch[u])
    else $error("comb: epoch of beam %0d changed without its switch flag", u);
  end

  // Hold one switch flag per frame at the outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) (comb_canc_side.slot != '0) && $stable(
      comb_canc_side.tag
  ) && $stable(
      comb_canc_side.gen
  ) |-> $stable(
      comb_canc_switch
  ))
  else $error("comb: switch flag changed inside a frame");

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
  c_same_epoch_switch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (comb_canc_side.slot == '0) && (comb_canc_switch != '0) && $stable(
      comb_canc_epoch
  ));

endmodule
