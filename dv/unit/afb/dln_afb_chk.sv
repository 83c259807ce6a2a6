// Analysis filter bank checker

module dln_afb_chk
  import dln_pkg::*;
  import dln_afb_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input dln_side_t ingress_afb_side,
    input dln_side_t afb_comb_side
);

  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(HOP - 1);

  logic [$clog2(AFB_LATENCY+1)-1:0] warm_q;
  logic warm;

  // Count cycles since reset until the output carries input sidebands
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (!warm) begin
      warm_q <= warm_q + 1'b1;
    end
  end

  assign warm = (warm_q == AFB_LATENCY);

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
