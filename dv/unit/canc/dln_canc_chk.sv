// Canceller checker

module dln_canc_chk
  import dln_pkg::*;
#(
    parameter  int unsigned N_USER = 4,
    localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                frame_start,
    input dln_side_t                           side_p0,
    input logic      [N_USER-1:0][  N_SUB-1:0] bank_q,
    input logic      [N_USER-1:0][  N_SUB-1:0] zero_flag_q,
    input logic      [N_USER-1:0]              post_pend_q,
    input logic                                qrd_canc_wr_en,
    input logic      [USER_W-1:0]              qrd_canc_wr_beam,
    input logic                                qrd_canc_post_en,
    input logic      [USER_W-1:0]              qrd_canc_post_beam,
    input logic      [N_USER-1:0]              canc_qrd_flip,
    input logic      [N_USER-1:0]              canc_wbank_sat,
    input dln_side_t                           canc_sfb_side,
    input logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch,
    input logic      [N_USER-1:0]              canc_sfb_switch
);

  // Solver requests name a present beam
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qrd_canc_wr_en |-> (32'(qrd_canc_wr_beam) < N_USER))
  else $error("canc: write to beam %0d, which is not in the build", qrd_canc_wr_beam);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qrd_canc_post_en |-> (32'(qrd_canc_post_beam) < N_USER))
  else $error("canc: post of beam %0d, which is not in the build", qrd_canc_post_beam);

  // Allow one outstanding post per beam
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qrd_canc_post_en |-> !post_pend_q[qrd_canc_post_beam] || frame_start)
  else $error("canc: second post of beam %0d while one is outstanding", qrd_canc_post_beam);

  // Keep shadow writes away from a beam whose post has not switched yet
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    qrd_canc_wr_en |-> !post_pend_q[qrd_canc_wr_beam])
  else $error("canc: write to beam %0d while its post is outstanding", qrd_canc_wr_beam);

  // Switch banks and zero flags only at frame starts
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(bank_q) |-> (side_p0.slot == '0))
  else $error("canc: bank bit changed inside a frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      zero_flag_q
  ) |-> (side_p0.slot == '0))
  else $error("canc: zero flag changed inside a frame");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (canc_qrd_flip != '0) |-> (side_p0.slot == '0))
  else $error("canc: flip pulse outside slot 0");

  // Answer every post taken at a frame start, applied or dropped, with one flip
  for (genvar u = 0; u < N_USER; u++) begin : g_flip
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (frame_start && post_pend_q[u]) |=> canc_qrd_flip[u])
    else $error("canc: post of beam %0d taken without a flip", u);
  end

  // Hold one epoch per frame at the outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) (canc_sfb_side.slot != '0) && $stable(
      canc_sfb_side.tag
  ) && $stable(
      canc_sfb_side.gen
  ) |-> $stable(
      canc_sfb_epoch
  ))
  else $error("canc: epoch changed inside a frame");

  // Hold one switch flag per frame at the outputs
  assert property (@(posedge clk_i) disable iff (!rst_ni) (canc_sfb_side.slot != '0) && $stable(
      canc_sfb_side.tag
  ) && $stable(
      canc_sfb_side.gen
  ) |-> $stable(
      canc_sfb_switch
  ))
  else $error("canc: switch flag changed inside a frame");

  // Change an epoch only on a frame flagged as a switch. The beamformer changes an epoch
  // only with its switch flag, so a flag carried in another stage than the epoch fails here.
  for (genvar u = 0; u < N_USER; u++) begin : g_switch
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        canc_sfb_epoch[u]
    ) |-> canc_sfb_switch[u])
    else $error("canc: epoch of beam %0d changed without its switch flag", u);
  end

  // Report saturation only for valid frames
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (canc_wbank_sat != '0) |-> canc_sfb_side.valid)
  else $error("canc: saturation reported on an invalid frame");

  // Test plan cover points
  c_flip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) canc_qrd_flip != '0);
  c_zero_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (zero_flag_q & ~$past(zero_flag_q)) != '0);
  c_zero_cleared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (~zero_flag_q & $past(zero_flag_q)) != '0);

endmodule
