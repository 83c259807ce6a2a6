// 32-point inverse FFT, two points per cycle

module dln_ifft32
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dln_cpx_t     [N_LANE-1:0] in_data_i,
    input dln_sfb_pos_t              in_pos_i,

    output dln_sfb_fft_t [N_LANE-1:0] out_data_o,
    output dln_sfb_pos_t              out_pos_o
);

  dln_sfb_fft_t [N_FFT_STAGE:1][N_LANE-1:0] stage_data;
  dln_sfb_pos_t [N_FFT_STAGE:1]             stage_pos;
  dln_sfb_fft_t [   N_LANE-1:0]             first_p1;
  dln_sfb_pos_t                             first_pos_p1;

  // Combine the two subbands of a slot, which are the pair of the first stage
  always_ff @(posedge clk_i) begin
    first_p1[0].re <= FFT_W'(in_data_i[0].re) + FFT_W'(in_data_i[1].re);
    first_p1[0].im <= FFT_W'(in_data_i[0].im) + FFT_W'(in_data_i[1].im);
    first_p1[1].re <= FFT_W'(in_data_i[0].re) - FFT_W'(in_data_i[1].re);
    first_p1[1].im <= FFT_W'(in_data_i[0].im) - FFT_W'(in_data_i[1].im);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pos_p1 <= '0;
    end else begin
      first_pos_p1 <= in_pos_i;
    end
  end

  assign stage_data[1] = first_p1;
  assign stage_pos[1]  = first_pos_p1;

  // Remaining stages, pairs 1, 2, 4 and 8 slots apart
  for (genvar stage = 2; stage <= N_FFT_STAGE; stage++) begin : g_stage
    dln_ifft32_stage #(
        .STAGE(stage)
    ) u_stage (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .in_data_i (stage_data[stage-1]),
        .in_pos_i  (stage_pos[stage-1]),
        .out_data_o(stage_data[stage]),
        .out_pos_o (stage_pos[stage])
    );
  end

  assign out_data_o = stage_data[N_FFT_STAGE];
  assign out_pos_o  = stage_pos[N_FFT_STAGE];

endmodule
