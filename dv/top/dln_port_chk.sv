// Port protocol checks for the top-level testbench

module dln_port_chk
  import dln_tb_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       checks_on,
          dln_apb_if  apb,
          dln_axi_if  axi,
          dln_beam_if beam,
          dln_lane_if lanes
);

  // Closed ports while reset is asserted
  always @(posedge clk_i) begin
    if (rst_ni === 1'b0 && checks_on) begin
      if (apb.pready === 1'b1) dln_report::error("pready high during reset");
      if (axi.awready === 1'b1 || axi.wready === 1'b1 || axi.arready === 1'b1)
        dln_report::error("AXI ready high during reset");
      if (axi.bvalid === 1'b1 || axi.rvalid === 1'b1)
        dln_report::error("AXI response during reset");
      if (|beam.tvalid[N_USER-1:0] !== 1'b0) dln_report::error("beam tvalid during reset");
      if (|lanes.tready[N_ELEM-1:0] !== 1'b0) dln_report::error("lane tready high during reset");
    end
  end

  // Beam outputs hold a beat until it is taken
  for (genvar b = 0; b < N_USER; b++) begin : g_beam
    beam_hold_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
        beam.tvalid[b] && !beam.tready[b] |=> beam.tvalid[b] &&
        $stable(
        beam.tdata[b]
    ) && $stable(
        beam.tuser[b]
    ) && $stable(
        beam.tlast[b]
    ))
    else dln_report::error($sformatf("beam %0d changed a stalled beat", b));
  end

  // AXI responses hold until taken
  bvalid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      axi.bvalid && !axi.bready |=> axi.bvalid && $stable(
      axi.bresp
  ) && $stable(
      axi.bid
  ))
  else dln_report::error("BVALID or BRESP changed before BREADY");

  rvalid_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      axi.rvalid && !axi.rready |=> axi.rvalid && $stable(
      axi.rdata
  ) && $stable(
      axi.rresp
  ) && $stable(
      axi.rlast
  ))
  else dln_report::error("RVALID or R data changed before RREADY");

  // Outputs are known out of reset
  known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !checks_on) !$isunknown(
      {
        apb.pready,
        axi.awready,
        axi.wready,
        axi.arready,
        axi.bvalid,
        axi.rvalid,
        beam.tvalid[N_USER-1:0],
        lanes.tready[N_ELEM-1:0]
      }
  ))
  else dln_report::error("a handshake output is unknown");

  // Test plan cover points
  dln_pkg::dln_beam_user_t [N_USER-1:0] beam_user;
  logic                    [N_USER-1:0] beam_disc;
  logic                    [N_USER-1:0] beam_trans;

  for (genvar b = 0; b < N_USER; b++) begin : g_user
    assign beam_user[b]  = beam.tuser[b][dln_pkg::BEAM_USER_W-1:0];
    assign beam_disc[b]  = beam_user[b].disc;
    assign beam_trans[b] = beam_user[b].trans;
  end

  c_beam_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (beam.tvalid[N_USER-1:0] & ~beam.tready[N_USER-1:0]) != '0);

  c_beam_disc :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (beam.tvalid[N_USER-1:0] & beam.tready[N_USER-1:0] & beam_disc) != '0);

  c_beam_trans :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      (beam.tvalid[N_USER-1:0] & beam.tready[N_USER-1:0] & beam_trans) != '0);

  c_axi_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      axi.bvalid && axi.bready && axi.bresp == dln_pkg::AXI_RESP_SLVERR);

  c_axi_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      axi.bvalid && axi.bready && axi.bresp == dln_pkg::AXI_RESP_DECERR);

  c_axi_read_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      axi.rvalid && axi.rready && axi.rlast && axi.rresp == dln_pkg::AXI_RESP_SLVERR);

  c_apb_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !checks_on)
      apb.psel && apb.penable && apb.pready && apb.pwrite && apb.pslverr);

  // Sample the reset itself, so no disable here
  c_reset_in_traffic :
  cover property (@(posedge clk_i) checks_on && rst_ni === 1'b0 && $past(
      rst_ni === 1'b1 && beam.tvalid[N_USER-1:0] != '0
  ));

endmodule
