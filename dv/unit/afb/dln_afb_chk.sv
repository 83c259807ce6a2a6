// Analysis filter bank checker

module dln_afb_chk
  import dln_pkg::*;
  import dln_afb_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input dln_side_t               ingress_afb_side,
    input dln_side_t               afb_comb_side,
    input logic      [N_FRAME-1:0] hist_keep_p2
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(HOP - 1);

  logic [$clog2(AFB_LATENCY+1)-1:0] warm_q;
  logic warm;
  logic [N_FRAME-1:0][HOP-1:0] shadow_live_q;
  logic [N_FRAME-1:0][HOP-1:0][GEN_W-1:0] shadow_gen_q;
  dln_side_t side_p1_q;
  dln_side_t side_p2_q;
  logic [N_FRAME-1:0] entry_live_p2_q;
  logic [N_FRAME-1:0][GEN_W-1:0] entry_gen_p2_q;

  // Count cycles since reset until the output carries input sidebands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (!warm) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  assign warm = (warm_q == AFB_LATENCY);

  // Record the generation of every history word written since reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_live_q <= '0;
      shadow_gen_q  <= '0;
    end else begin
      shadow_live_q[ingress_afb_side.tag[SLOT_W+:FRAME_W]][ingress_afb_side.slot] <= 1'b1;
      shadow_gen_q[ingress_afb_side.tag[SLOT_W+:FRAME_W]][ingress_afb_side.slot] <=
          ingress_afb_side.gen;
    end
  end

  // Read the shadow as the history RAMs are read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_p1_q       <= '0;
      side_p2_q       <= '0;
      entry_live_p2_q <= '0;
      entry_gen_p2_q  <= '0;
    end else begin
      side_p1_q <= ingress_afb_side;
      side_p2_q <= side_p1_q;
      for (int unsigned frame = 0; frame < N_FRAME; frame++) begin
        entry_live_p2_q[frame] <= shadow_live_q[frame][side_p1_q.slot];
        entry_gen_p2_q[frame]  <= shadow_gen_q[frame][side_p1_q.slot];
      end
    end
  end

  // Pass history words to a valid frame only from its own generation
  for (genvar frame = 0; frame < N_FRAME; frame++) begin : g_keep
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      side_p2_q.valid && hist_keep_p2[frame] |->
          entry_live_p2_q[frame] && (entry_gen_p2_q[frame] == side_p2_q.gen))
    else
      $error(
          "afb: frame %h reads RAM %0d slot %0d from another generation",
          side_p2_q.tag,
          frame,
          side_p2_q.slot
      );
  end

  // Count slots up from 0 at the input
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ingress_afb_side.slot != '0) |-> (ingress_afb_side.slot == $past(
      ingress_afb_side.slot
  ) + 1'b1))
  else
    $error(
        "afb: input slot %0d does not follow %0d",
        ingress_afb_side.slot,
        $past(
            ingress_afb_side.slot
        )
    );

  // Hold tag, generation and valid over a frame
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ingress_afb_side.slot != '0) |-> $stable(
      ingress_afb_side.tag
  ) && $stable(
      ingress_afb_side.gen
  ) && $stable(
      ingress_afb_side.valid
  ))
  else $error("afb: input frame fields changed inside a frame");

  // Keep frame tags on the 16-sample grid
  assert property (@(posedge clk_i) disable iff (!rst_ni) ingress_afb_side.tag[SLOT_W-1:0] == '0)
  else $error("afb: input tag %h not a multiple of 16", ingress_afb_side.tag);

  // Never cut a valid frame short
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ingress_afb_side.valid && (ingress_afb_side.slot != LAST_SLOT) |=>
        (ingress_afb_side.slot == $past(
      ingress_afb_side.slot
  ) + 1'b1))
  else $error("afb: valid frame %h cut short", $past(ingress_afb_side.tag));

  // Emit each input sideband a fixed latency later
  assert property (@(posedge clk_i) disable iff (!rst_ni) warm |-> (afb_comb_side == $past(
      ingress_afb_side, AFB_LATENCY
  )))
  else $error("afb: output sideband is not the input of %0d cycles before", AFB_LATENCY);

  // Count slots up from 0 at the output as well
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (afb_comb_side.slot != '0) |-> (afb_comb_side.slot == $past(
      afb_comb_side.slot
  ) + 1'b1))
  else
    $error(
        "afb: output slot %0d does not follow %0d", afb_comb_side.slot, $past(afb_comb_side.slot)
    );

endmodule
