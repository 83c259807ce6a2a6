// Delano-DBF top-level testbench

module tb_top
  import dln_pkg::*;
  import dln_tb_pkg::*;
  import dln_ref_pkg::*;
  import dln_env_pkg::*;
#(
    parameter int unsigned N_ELEM = 32,
    parameter int unsigned N_USER = 4,
    parameter int unsigned N_AUX  = 8
);

  logic clk = 1'b0;

  // Run at two time units per cycle
  always #1 clk = ~clk;

  dln_sys_if sys (.clk(clk));
  dln_apb_if apb_bus (.clk(clk));
  dln_axi_if axi_bus (.clk(clk));
  dln_lane_if lane_bus (.clk(clk));
  dln_beam_if beam_bus (.clk(clk));

  logic [N_ELEM-1:0] elem_tready;
  logic [N_USER-1:0] beam_tvalid;
  logic [N_USER-1:0][BEAM_DATA_W-1:0] beam_tdata;
  logic [N_USER-1:0] beam_tlast;
  logic [N_USER-1:0][BEAM_USER_W-1:0] beam_tuser;

  assign lane_bus.tready = 32'(elem_tready);

  // Unused beam slots stay idle
  always_comb begin
    beam_bus.tvalid = '0;
    beam_bus.tdata  = '0;
    beam_bus.tlast  = '0;
    beam_bus.tuser  = '0;
    for (int b = 0; b < N_USER; b++) begin
      beam_bus.tvalid[b] = beam_tvalid[b];
      beam_bus.tdata[b]  = beam_tdata[b];
      beam_bus.tlast[b]  = beam_tlast[b];
      beam_bus.tuser[b]  = beam_tuser[b];
    end
  end

  // Drop the parameters on a gate-level netlist, which has none
`ifdef DLN_GATES
  dln_top dut (
`else
  dln_top #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) dut (
`endif
      .clk_i             (clk),
      .rst_ni            (sys.rst_n),
      .sync_i            (sys.sync),
      .s_axis_elem_tvalid(lane_bus.tvalid[N_ELEM-1:0]),
      .s_axis_elem_tready(elem_tready),
      .s_axis_elem_tdata (lane_bus.tdata[N_ELEM-1:0]),
      .s_axis_elem_tuser (lane_bus.tuser[N_ELEM-1:0]),
      .s_apb_psel        (apb_bus.psel),
      .s_apb_penable     (apb_bus.penable),
      .s_apb_pwrite      (apb_bus.pwrite),
      .s_apb_paddr       (apb_bus.paddr),
      .s_apb_pwdata      (apb_bus.pwdata),
      .s_apb_pstrb       (apb_bus.pstrb),
      .s_apb_pprot       (apb_bus.pprot),
      .s_apb_pready      (apb_bus.pready),
      .s_apb_prdata      (apb_bus.prdata),
      .s_apb_pslverr     (apb_bus.pslverr),
      .s_axi_awid        (axi_bus.awid),
      .s_axi_awaddr      (axi_bus.awaddr),
      .s_axi_awlen       (axi_bus.awlen),
      .s_axi_awsize      (axi_bus.awsize),
      .s_axi_awburst     (axi_bus.awburst),
      .s_axi_awvalid     (axi_bus.awvalid),
      .s_axi_awready     (axi_bus.awready),
      .s_axi_wdata       (axi_bus.wdata),
      .s_axi_wstrb       (axi_bus.wstrb),
      .s_axi_wlast       (axi_bus.wlast),
      .s_axi_wvalid      (axi_bus.wvalid),
      .s_axi_wready      (axi_bus.wready),
      .s_axi_bid         (axi_bus.bid),
      .s_axi_bresp       (axi_bus.bresp),
      .s_axi_bvalid      (axi_bus.bvalid),
      .s_axi_bready      (axi_bus.bready),
      .s_axi_arid        (axi_bus.arid),
      .s_axi_araddr      (axi_bus.araddr),
      .s_axi_arlen       (axi_bus.arlen),
      .s_axi_arsize      (axi_bus.arsize),
      .s_axi_arburst     (axi_bus.arburst),
      .s_axi_arvalid     (axi_bus.arvalid),
      .s_axi_arready     (axi_bus.arready),
      .s_axi_rid         (axi_bus.rid),
      .s_axi_rdata       (axi_bus.rdata),
      .s_axi_rresp       (axi_bus.rresp),
      .s_axi_rlast       (axi_bus.rlast),
      .s_axi_rvalid      (axi_bus.rvalid),
      .s_axi_rready      (axi_bus.rready),
      .m_axis_beam_tvalid(beam_tvalid),
      .m_axis_beam_tready(beam_bus.tready[N_USER-1:0]),
      .m_axis_beam_tdata (beam_tdata),
      .m_axis_beam_tlast (beam_tlast),
      .m_axis_beam_tuser (beam_tuser),
      .irq_o             (sys.irq)
  );

  // Port protocol checks
  dln_port_chk #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER)
  ) port_chk (
      .clk_i (clk),
      .rst_ni(sys.rst_n),
      .checks_on(sys.checks_on),
      .apb   (apb_bus),
      .axi   (axi_bus),
      .beam  (beam_bus),
      .lanes (lane_bus)
  );

  `include "tests.svh"

  // Run the test named by +TEST
  initial begin
    dln_env env;
    dln_test test;
    string name;
    int seed;
    if (!$value$plusargs("TEST=%s", name)) name = "dp_smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env = new(N_ELEM, N_USER, N_AUX, seed, sys, apb_bus, axi_bus, lane_bus, beam_bus);
    env.idle();
    env.start();
    @(posedge clk);
    $display("tb_top: build N_ELEM=%0d N_USER=%0d N_AUX=%0d, test %s, seed %0d", N_ELEM, N_USER,
             N_AUX, name, seed);
    if (!dln_test_registry::creators.exists(name)) begin
      dln_report::error($sformatf("no test named %s", name));
    end else begin
      test = dln_test_registry::creators[name].create();
      test.env = env;
      test.run();
    end
    finish_test();
  end

  // Stop a test that hangs; a long test raises dln_report::cycle_limit before it runs
  initial begin
    longint limit;
    if ($value$plusargs("MAX_CYCLES=%d", limit)) dln_report::cycle_limit = limit;
    wait (sys.cycle >= dln_report::cycle_limit);
    dln_report::error($sformatf("test still running after %0d cycles", dln_report::cycle_limit));
    finish_test();
  end

  function automatic void finish_test();
    $display("checks %0d, errors %0d", dln_report::checks, dln_report::errors);
    if (dln_report::errors == 0 && dln_report::checks > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      if (dln_report::checks == 0) $display("no check was made");
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
  endfunction

endmodule
