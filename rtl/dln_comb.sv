// User and auxiliary beamformer

module dln_comb
  import dln_pkg::*;
#(
    parameter  int unsigned N_ELEM = 32,
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    localparam int unsigned N_BEAM = N_USER + N_AUX
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t  [N_ELEM-1:0][N_LANE-1:0] afb_comb_data,
    input dln_side_t                          afb_comb_side,

    output logic                                           comb_wbank_rd_en,
    output logic      [SLOT_W-1:0]                         comb_wbank_rd_slot,
    output logic      [  N_USER:0]                         comb_wbank_bank,
    input  dln_wgt_t  [N_BEAM-1:0][N_LANE-1:0][N_ELEM-1:0] wbank_comb_weight,
    input  dln_pend_t [  N_USER:0]                         wbank_comb_pend,
    input  logic      [ N_AUX-1:0]                         wbank_comb_aux_changed,
    output logic      [  N_USER:0]                         comb_wbank_applied,
    output logic      [N_BEAM-1:0]                         comb_wbank_sat,

    output dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] comb_canc_main,
    output dln_cpx_t  [ N_AUX-1:0][ N_LANE-1:0] comb_canc_aux,
    output logic      [N_BEAM-1:0][ N_LANE-1:0] comb_canc_sat,
    output dln_side_t                           comb_canc_side,
    output logic      [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch,
    output logic      [N_USER-1:0]              comb_canc_switch,

    output logic [N_AUX-1:0] comb_snap_aux_changed
);

  // Target of the auxiliary set in the bank, pend and applied vectors
  localparam int unsigned AUX_SET = N_USER;
  localparam int unsigned N_TARGET = N_USER + 1;

  // Tree widths and stages
  localparam int unsigned LEVELS = (N_ELEM > 1) ? $clog2(N_ELEM) : 0;
  localparam int unsigned SUM_W = WEIGHT_W + SAMPLE_W + 1 + LEVELS;
  localparam int unsigned ROUND_W = SUM_W - WEIGHT_FRAC;
  localparam int unsigned SUM_STAGE = 4 + LEVELS;
  localparam int unsigned ROUND_STAGE = SUM_STAGE + 1;
  localparam int unsigned OUT_STAGE = SUM_STAGE + 2;

  logic                                                frame_start;
  logic        [N_TARGET-1:0]                          commit_hit;
  logic        [N_TARGET-1:0]                          bank_q;
  logic        [N_TARGET-1:0]                          applied_q;
  logic        [  N_USER-1:0]                          epoch_en;
  logic        [  N_USER-1:0][EPOCH_W-1:0]             epoch_next;
  logic                                                rd_en_q;

  dln_side_t                                           side_pipe_q        [OUT_STAGE+1];
  logic        [  N_USER-1:0][EPOCH_W-1:0]             epoch_pipe_q       [OUT_STAGE+1];
  logic        [ OUT_STAGE:0][ N_USER-1:0]             switch_pipe_q;
  logic        [ OUT_STAGE:0][  N_AUX-1:0]             aux_changed_pipe_q;

  dln_cpx_t    [  N_ELEM-1:0][ N_LANE-1:0]             data_p0;
  dln_cpx_t    [  N_ELEM-1:0][ N_LANE-1:0]             data_p1;
  dln_cpx_t    [  N_LANE-1:0][ N_ELEM-1:0]             lane_data_p2;
  dln_wgt_t    [  N_BEAM-1:0][ N_LANE-1:0][N_ELEM-1:0] weight_p2;

  logic signed [   SUM_W-1:0]                          sum_re             [     N_BEAM] [N_LANE];
  logic signed [   SUM_W-1:0]                          sum_im             [     N_BEAM] [N_LANE];
  logic signed [ ROUND_W-1:0]                          round_re_q         [     N_BEAM] [N_LANE];
  logic signed [ ROUND_W-1:0]                          round_im_q         [     N_BEAM] [N_LANE];
  dln_cpx_t    [  N_BEAM-1:0][ N_LANE-1:0]             beam_out_q;
  logic        [  N_BEAM-1:0][ N_LANE-1:0]             clip_out_q;

  // Match pending commits against the frame that starts at the input
  assign frame_start = (afb_comb_side.slot == '0);

  always_comb begin
    for (int unsigned i = 0; i < N_TARGET; i++) begin
      commit_hit[i] = frame_start && wbank_comb_pend[i].valid &&
                      (wbank_comb_pend[i].gen == afb_comb_side.gen) &&
                      (wbank_comb_pend[i].time_at == afb_comb_side.tag);
    end
  end

  // Flip bank bits as frame T enters, ahead of its first weight read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q    <= '0;
      applied_q <= '0;
      rd_en_q   <= 1'b0;
    end else begin
      bank_q    <= bank_q ^ commit_hit;
      applied_q <= commit_hit;
      rd_en_q   <= 1'b1;
    end
  end

  assign comb_wbank_bank    = bank_q;
  assign comb_wbank_applied = applied_q;
  assign comb_wbank_rd_en   = rd_en_q;
  assign comb_wbank_rd_slot = side_pipe_q[0].slot;

  // Select each user beam's new epoch. A beam's own commit wins over an
  // auxiliary set commit that switches on the same frame.
  always_comb begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      epoch_en[u]   = commit_hit[u] || commit_hit[AUX_SET];
      epoch_next[u] = commit_hit[u] ? wbank_comb_pend[u].epoch : wbank_comb_pend[AUX_SET].epoch;
    end
  end

  // Carry sideband, epochs, switch flags and the auxiliary change mask of a switch with the
  // data. The switch flag is set for the whole frame that switches, also when the epoch
  // number stays the same.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s <= OUT_STAGE; s++) begin
        side_pipe_q[s]  <= '0;
        epoch_pipe_q[s] <= '0;
      end
      switch_pipe_q      <= '0;
      aux_changed_pipe_q <= '0;
    end else begin
      side_pipe_q[0] <= afb_comb_side;
      aux_changed_pipe_q[0] <= commit_hit[AUX_SET] ? wbank_comb_aux_changed : '0;
      if (frame_start) begin
        switch_pipe_q[0] <= epoch_en;
      end
      for (int unsigned u = 0; u < N_USER; u++) begin
        if (epoch_en[u]) begin
          epoch_pipe_q[0][u] <= epoch_next[u];
        end
      end
      for (int unsigned s = 1; s <= OUT_STAGE; s++) begin
        side_pipe_q[s]        <= side_pipe_q[s-1];
        epoch_pipe_q[s]       <= epoch_pipe_q[s-1];
        switch_pipe_q[s]      <= switch_pipe_q[s-1];
        aux_changed_pipe_q[s] <= aux_changed_pipe_q[s-1];
      end
    end
  end

  // Hold the data while the weights are read
  always_ff @(posedge clk_i) begin
    data_p0 <= afb_comb_data;
    data_p1 <= data_p0;
  end

  // Capture the weights and regroup the data by lane
  always_ff @(posedge clk_i) begin
    weight_p2 <= wbank_comb_weight;
    for (int unsigned l = 0; l < N_LANE; l++) begin
      for (int unsigned e = 0; e < N_ELEM; e++) begin
        lane_data_p2[l][e] <= data_p1[e][l];
      end
    end
  end

  // Sum over the elements for every beam and lane
  for (genvar b = 0; b < N_BEAM; b++) begin : g_beam
    for (genvar l = 0; l < N_LANE; l++) begin : g_lane
      dln_cmac_sum #(
          .N_TERM(N_ELEM),
          .CONJ  (1'b0)
      ) u_cmac (
          .clk_i   (clk_i),
          .weight_i(weight_p2[b][l]),
          .sample_i(lane_data_p2[l]),
          .sum_re_o(sum_re[b][l]),
          .sum_im_o(sum_im[b][l])
      );
    end
  end

  // Round to the sample format
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < N_BEAM; b++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        round_re_q[b][l] <= ROUND_W'(dln_round_shift(dln_wide_t'(sum_re[b][l]), WEIGHT_FRAC));
        round_im_q[b][l] <= ROUND_W'(dln_round_shift(dln_wide_t'(sum_im[b][l]), WEIGHT_FRAC));
      end
    end
  end

  // Saturate and flag clipped samples of valid frames
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < N_BEAM; b++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        beam_out_q[b][l].re <= dln_saturate(dln_wide_t'(round_re_q[b][l]));
        beam_out_q[b][l].im <= dln_saturate(dln_wide_t'(round_im_q[b][l]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_out_q <= '0;
    end else begin
      for (int unsigned b = 0; b < N_BEAM; b++) begin
        for (int unsigned l = 0; l < N_LANE; l++) begin
          clip_out_q[b][l] <= side_pipe_q[ROUND_STAGE].valid && (
              dln_clips(dln_wide_t'(round_re_q[b][l])) || dln_clips(dln_wide_t'(round_im_q[b][l])));
        end
      end
    end
  end

  // Drive the outputs
  for (genvar b = 0; b < N_BEAM; b++) begin : g_out
    if (b < N_USER) begin : g_main
      assign comb_canc_main[b] = beam_out_q[b];
    end else begin : g_aux
      assign comb_canc_aux[b-N_USER] = beam_out_q[b];
    end
    assign comb_wbank_sat[b] = |clip_out_q[b];
  end

  assign comb_canc_sat = clip_out_q;
  assign comb_canc_side = side_pipe_q[OUT_STAGE];
  assign comb_canc_epoch = epoch_pipe_q[OUT_STAGE];
  assign comb_canc_switch = switch_pipe_q[OUT_STAGE];
  assign comb_snap_aux_changed = aux_changed_pipe_q[OUT_STAGE];

endmodule
