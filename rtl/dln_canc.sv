// Interference canceller

module dln_canc
  import dln_pkg::*;
#(
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    localparam int unsigned USER_W = (N_USER > 1) ? $clog2(N_USER) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t [N_USER-1:0][N_LANE-1:0] comb_canc_main,
    input dln_cpx_t [N_AUX-1:0][N_LANE-1:0] comb_canc_aux,
    input dln_side_t comb_canc_side,
    input logic [N_USER-1:0][EPOCH_W-1:0] comb_canc_epoch,
    input logic [N_USER-1:0] comb_canc_switch,

    input logic [N_USER-1:0] wbank_canc_bypass,

    input  logic                  qrd_canc_wr_en,
    input  logic     [USER_W-1:0] qrd_canc_wr_beam,
    input  logic     [ SUB_W-1:0] qrd_canc_wr_subband,
    input  dln_wgt_t [ N_AUX-1:0] qrd_canc_wr_weight,
    input  logic                  qrd_canc_post_en,
    input  logic     [USER_W-1:0] qrd_canc_post_beam,
    input  logic     [ N_SUB-1:0] qrd_canc_post_mask,
    input  logic     [N_USER-1:0] qrd_canc_zero,
    input  logic     [N_USER-1:0] top_canc_zero,
    output logic     [N_USER-1:0] canc_qrd_flip,
    output logic     [N_USER-1:0] canc_wbank_sat,

    output dln_cpx_t  [N_USER-1:0][ N_LANE-1:0] canc_sfb_data,
    output dln_side_t                           canc_sfb_side,
    output logic      [N_USER-1:0][EPOCH_W-1:0] canc_sfb_epoch,
    output logic      [N_USER-1:0]              canc_sfb_switch
);

  // Weight RAM word: one subband's weights for every auxiliary beam
  typedef dln_wgt_t [N_AUX-1:0] aux_weight_t;

  localparam int unsigned N_BANK = 2;
  localparam int unsigned RAM_DEPTH = N_BANK * N_SLOT;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_W = $bits(aux_weight_t);

  // Tree widths and stages
  localparam int unsigned LEVELS = (N_AUX > 1) ? $clog2(N_AUX) : 0;
  localparam int unsigned SUM_W = WEIGHT_W + SAMPLE_W + 1 + LEVELS;
  localparam int unsigned MAIN_W = SAMPLE_W + CANC_FRAC;
  localparam int unsigned ACC_W = ((SUM_W > MAIN_W) ? SUM_W : MAIN_W) + 1;
  localparam int unsigned SUM_STAGE = 4 + LEVELS;
  localparam int unsigned DIFF_STAGE = SUM_STAGE + 1;
  localparam int unsigned OUT_STAGE = SUM_STAGE + 2;

  typedef struct packed {
    logic [USER_W-1:0] beam;
    logic [SUB_W-1:0]  subband;
    aux_weight_t       weight;
  } canc_write_t;

  logic                                             frame_start;
  logic        [N_USER-1:0]                         post_new;
  logic        [N_USER-1:0]                         post_take;
  logic        [N_USER-1:0]                         post_apply;
  logic        [N_USER-1:0]                         zero_req;
  logic        [N_USER-1:0]                         zero_apply;
  logic        [N_USER-1:0]                         post_pend_q;
  logic        [N_USER-1:0][  N_SUB-1:0]            post_mask_q;
  logic        [N_USER-1:0]                         zero_pend_q;
  logic        [N_USER-1:0][  N_SUB-1:0]            bank_q;
  logic        [N_USER-1:0][  N_SUB-1:0]            zero_flag_q;
  logic        [N_USER-1:0]                         bypass_q;
  logic        [N_USER-1:0]                         flip_q;
  logic                                             rd_en_q;
  logic                                             write_en_q;
  canc_write_t                                      write_q;

  dln_side_t                                        side_pipe_q  [OUT_STAGE+1];
  logic        [N_USER-1:0][EPOCH_W-1:0]            epoch_pipe_q [OUT_STAGE+1];
  logic        [N_USER-1:0]                         switch_pipe_q[OUT_STAGE+1];
  dln_cpx_t    [N_USER-1:0][ N_LANE-1:0]            main_pipe_q  [ DIFF_STAGE];

  dln_cpx_t    [ N_AUX-1:0][ N_LANE-1:0]            aux_p0;
  dln_cpx_t    [ N_AUX-1:0][ N_LANE-1:0]            aux_p1;
  dln_cpx_t    [N_LANE-1:0][  N_AUX-1:0]            lane_aux_p2;
  logic        [N_USER-1:0][ N_LANE-1:0]            keep_p1;
  dln_wgt_t    [N_USER-1:0][ N_LANE-1:0][N_AUX-1:0] weight_rd_p1;
  dln_wgt_t    [N_USER-1:0][ N_LANE-1:0][N_AUX-1:0] weight_p2;

  logic signed [ SUM_W-1:0]                         sum_re       [     N_USER] [N_LANE];
  logic signed [ SUM_W-1:0]                         sum_im       [     N_USER] [N_LANE];
  logic signed [ ACC_W-1:0]                         diff_re_q    [     N_USER] [N_LANE];
  logic signed [ ACC_W-1:0]                         diff_im_q    [     N_USER] [N_LANE];
  dln_cpx_t    [N_USER-1:0][ N_LANE-1:0]            beam_out_q;
  logic        [N_USER-1:0][ N_LANE-1:0]            clip_out_q;

  // Decode requests against the frame that starts at the input. A restart zero
  // acts on a frame that starts in its own cycle, a solver zero on the next one.
  assign frame_start = (comb_canc_side.slot == '0);

  always_comb begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      post_new[u]   = qrd_canc_post_en && (qrd_canc_post_beam == USER_W'(u));
      zero_req[u]   = zero_pend_q[u] || top_canc_zero[u];
      zero_apply[u] = frame_start && zero_req[u];
      post_take[u]  = frame_start && post_pend_q[u];
      post_apply[u] = post_take[u] && !zero_req[u];
    end
  end

  // Hold requests until the next frame start. A zero request and a post
  // that meet there drop the post, so no stale solution is switched in, and
  // a post that arrives as a zero applies keeps the zero for one more frame.
  // A dropped post is answered with a flip too, to free the solver's shadow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_pend_q <= '0;
      zero_pend_q <= '0;
      flip_q      <= '0;
    end else begin
      post_pend_q <= (post_pend_q & ~{N_USER{frame_start}}) | post_new;
      zero_pend_q <= (zero_req & ~{N_USER{frame_start}}) | qrd_canc_zero | (zero_apply & post_new);
      flip_q      <= post_take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      post_mask_q <= '0;
    end else begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        if (post_new[u]) begin
          post_mask_q[u] <= qrd_canc_post_mask;
        end
      end
    end
  end

  assign canc_qrd_flip = flip_q;

  // Switch banks, zero flags and the bypass only at frame starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q      <= '0;
      zero_flag_q <= '1;
      bypass_q    <= '1;
    end else begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        if (zero_apply[u]) begin
          zero_flag_q[u] <= '1;
        end else if (post_apply[u]) begin
          bank_q[u]      <= bank_q[u] ^ post_mask_q[u];
          zero_flag_q[u] <= zero_flag_q[u] & ~post_mask_q[u];
        end
      end
      if (frame_start) begin
        bypass_q <= wbank_canc_bypass;
      end
    end
  end

  // Register the solver write port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_en_q <= 1'b0;
      rd_en_q    <= 1'b0;
    end else begin
      write_en_q <= qrd_canc_wr_en;
      rd_en_q    <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (qrd_canc_wr_en) begin
      write_q.beam    <= qrd_canc_wr_beam;
      write_q.subband <= qrd_canc_wr_subband;
      write_q.weight  <= qrd_canc_wr_weight;
    end
  end

  // Carry sideband, epochs, switch flags and main beams with the data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s <= OUT_STAGE; s++) begin
        side_pipe_q[s]   <= '0;
        epoch_pipe_q[s]  <= '0;
        switch_pipe_q[s] <= '0;
      end
    end else begin
      side_pipe_q[0]   <= comb_canc_side;
      epoch_pipe_q[0]  <= comb_canc_epoch;
      switch_pipe_q[0] <= comb_canc_switch;
      for (int unsigned s = 1; s <= OUT_STAGE; s++) begin
        side_pipe_q[s]   <= side_pipe_q[s-1];
        epoch_pipe_q[s]  <= epoch_pipe_q[s-1];
        switch_pipe_q[s] <= switch_pipe_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    main_pipe_q[0] <= comb_canc_main;
    for (int unsigned s = 1; s < DIFF_STAGE; s++) begin
      main_pipe_q[s] <= main_pipe_q[s-1];
    end
    aux_p0 <= comb_canc_aux;
    aux_p1 <= aux_p0;
  end

  // Weight RAMs, one per user beam and lane, written only in the shadow bank
  logic [LANE_W-1:0] write_lane;

  assign write_lane = dln_lane_of(write_q.subband);

  for (genvar u = 0; u < N_USER; u++) begin : g_ram_beam
    for (genvar l = 0; l < N_LANE; l++) begin : g_ram_lane
      localparam logic [USER_W-1:0] BEAM = USER_W'(u);
      localparam logic [LANE_W-1:0] LANE = LANE_W'(l);
      logic [SUB_W-1:0] rd_subband;
      logic ram_wr_en;
      logic [RAM_ADDR_W-1:0] ram_wr_addr;
      logic [RAM_ADDR_W-1:0] ram_rd_addr;
      logic [RAM_W-1:0] ram_rd_data;

      assign rd_subband  = dln_subband(side_pipe_q[0].slot, LANE);
      assign ram_rd_addr = {bank_q[u][rd_subband], side_pipe_q[0].slot};
      assign ram_wr_en   = write_en_q && (write_q.beam == BEAM) && (write_lane == LANE);
      assign ram_wr_addr = {~bank_q[u][write_q.subband], dln_slot_of(write_q.subband)};

      dln_ram_1r1w #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(RAM_W)
      ) u_ram (
          .clk_i    (clk_i),
          .wr_en_i  (ram_wr_en),
          .wr_addr_i(ram_wr_addr),
          .wr_data_i(RAM_W'(write_q.weight)),
          .rd_en_i  (rd_en_q),
          .rd_addr_i(ram_rd_addr),
          .rd_data_o(ram_rd_data)
      );

      assign weight_rd_p1[u][l] = aux_weight_t'(ram_rd_data);
    end
  end

  // Keep the weights unless their subband is zeroed or their beam bypassed. The solver posts
  // zero weights outside the selection it solved for, so no AUX_SEL mask is applied here.
  always_ff @(posedge clk_i) begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        keep_p1[u][l] <= !zero_flag_q[u][dln_subband(side_pipe_q[0].slot, LANE_W'(l))] &&
            !bypass_q[u];
      end
    end
  end

  // Apply the keep flag at the weight-read stage
  always_ff @(posedge clk_i) begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        weight_p2[u][l] <= keep_p1[u][l] ? weight_rd_p1[u][l] : '0;
      end
    end
    for (int unsigned l = 0; l < N_LANE; l++) begin
      for (int unsigned a = 0; a < N_AUX; a++) begin
        lane_aux_p2[l][a] <= aux_p1[a][l];
      end
    end
  end

  // Sum conj(v) * aux for every user beam and lane
  for (genvar u = 0; u < N_USER; u++) begin : g_beam
    for (genvar l = 0; l < N_LANE; l++) begin : g_lane
      dln_cmac_sum #(
          .N_TERM(N_AUX),
          .CONJ  (1'b1)
      ) u_cmac (
          .clk_i   (clk_i),
          .weight_i(weight_p2[u][l]),
          .sample_i(lane_aux_p2[l]),
          .sum_re_o(sum_re[u][l]),
          .sum_im_o(sum_im[u][l])
      );
    end
  end

  // Subtract from the main beam, rounding half included
  always_ff @(posedge clk_i) begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        diff_re_q[u][l] <= scale_main(main_pipe_q[SUM_STAGE][u][l].re) - ACC_W'(sum_re[u][l]);
        diff_im_q[u][l] <= scale_main(main_pipe_q[SUM_STAGE][u][l].im) - ACC_W'(sum_im[u][l]);
      end
    end
  end

  // Saturate and flag clipped samples of valid frames
  always_ff @(posedge clk_i) begin
    for (int unsigned u = 0; u < N_USER; u++) begin
      for (int unsigned l = 0; l < N_LANE; l++) begin
        beam_out_q[u][l].re <= dln_saturate(dln_wide_t'(diff_re_q[u][l]) >>> CANC_FRAC);
        beam_out_q[u][l].im <= dln_saturate(dln_wide_t'(diff_im_q[u][l]) >>> CANC_FRAC);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_out_q <= '0;
    end else begin
      for (int unsigned u = 0; u < N_USER; u++) begin
        for (int unsigned l = 0; l < N_LANE; l++) begin
          clip_out_q[u][l] <= side_pipe_q[DIFF_STAGE].valid &&
              (dln_clips(dln_wide_t'(diff_re_q[u][l]) >>> CANC_FRAC) ||
               dln_clips(dln_wide_t'(diff_im_q[u][l]) >>> CANC_FRAC));
        end
      end
    end
  end

  // Drive the outputs
  for (genvar u = 0; u < N_USER; u++) begin : g_out
    assign canc_wbank_sat[u] = |clip_out_q[u];
  end

  assign canc_sfb_data   = beam_out_q;
  assign canc_sfb_side   = side_pipe_q[OUT_STAGE];
  assign canc_sfb_epoch  = epoch_pipe_q[OUT_STAGE];
  assign canc_sfb_switch = switch_pipe_q[OUT_STAGE];

  // Scale the main sample to the sum's fraction, with the rounding half placed
  // below it, so that the subtraction rounds without an adder of its own
  function automatic logic signed [ACC_W-1:0] scale_main(input logic signed [SAMPLE_W-1:0] value);
    scale_main = ACC_W'(dln_round_half(dln_wide_t'(value) <<< CANC_FRAC, CANC_FRAC));
  endfunction

endmodule
