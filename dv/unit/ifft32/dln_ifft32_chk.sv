// Inverse FFT checker

module dln_ifft32_chk
  import dln_pkg::*;
  import dln_sfb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input dln_sfb_pos_t in_pos_i,
    input dln_sfb_pos_t out_pos_o
);

  localparam int unsigned FILL_W = $clog2(FFT_LAT + 1);

  dln_sfb_pos_t [FFT_LAT-1:0] pos_q;
  logic [FILL_W-1:0] fill_q;

  // Delay the input position by the latency
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q  <= '0;
      fill_q <= '0;
    end else begin
      pos_q <= {pos_q[FFT_LAT-2:0], in_pos_i};
      if (fill_q != FILL_W'(FFT_LAT)) begin
        fill_q <= fill_q + FILL_W'(1);
      end
    end
  end

  // Each point leaves with the position and parity it entered with
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_q == FILL_W'(FFT_LAT) |-> out_pos_o == pos_q[FFT_LAT-1])
  else
    $error(
        "ifft32: output slot %0d odd %0b, entered as slot %0d odd %0b",
        out_pos_o.slot,
        out_pos_o.odd,
        pos_q[FFT_LAT-1].slot,
        pos_q[FFT_LAT-1].odd
    );

  // Reach the last slot of a frame at the output
  c_frame_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_q == FILL_W'(FFT_LAT) && out_pos_o.slot == SLOT_W'(HOP - 1));

endmodule
