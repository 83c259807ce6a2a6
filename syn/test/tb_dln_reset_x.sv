// Reset from unknown state, gate level

`timescale 1ns / 1ps

module tb_dln_reset_x;

  localparam int N_ELEM = 8;
  localparam int N_USER = 2;
  localparam int BEAM_USER_W = 74;
  localparam int RESET_CYCLES = 8;
  localparam int SWEEP_CYCLES = 30;
  localparam int READY_CYCLE = 50;
  localparam int RUN_CYCLES = 200;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire [N_ELEM-1:0] elem_tready;
  wire apb_pready;
  wire [31:0] apb_prdata;
  wire apb_pslverr;
  wire axi_awready;
  wire axi_wready;
  wire [3:0] axi_bid;
  wire [1:0] axi_bresp;
  wire axi_bvalid;
  wire axi_arready;
  wire [3:0] axi_rid;
  wire [127:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire axi_rlast;
  wire axi_rvalid;
  wire [N_USER-1:0] beam_tvalid;
  wire [N_USER*32-1:0] beam_tdata;
  wire [N_USER-1:0] beam_tlast;
  wire [N_USER*BEAM_USER_W-1:0] beam_tuser;
  wire irq;

  int errors = 0;
  int checks = 0;
  int cycle = 0;

  always #1 clk = ~clk;

  // Hold every input at a known idle value
  dln_top dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .sync_i            (1'b0),
      .s_axis_elem_tvalid({N_ELEM{1'b0}}),
      .s_axis_elem_tready(elem_tready),
      .s_axis_elem_tdata ({N_ELEM * 32{1'b0}}),
      .s_axis_elem_tuser ({N_ELEM{1'b0}}),
      .s_apb_psel        (1'b0),
      .s_apb_penable     (1'b0),
      .s_apb_pwrite      (1'b0),
      .s_apb_paddr       (12'd0),
      .s_apb_pwdata      (32'd0),
      .s_apb_pstrb       (4'd0),
      .s_apb_pprot       (3'd0),
      .s_apb_pready      (apb_pready),
      .s_apb_prdata      (apb_prdata),
      .s_apb_pslverr     (apb_pslverr),
      .s_axi_awid        (4'd0),
      .s_axi_awaddr      (17'd0),
      .s_axi_awlen       (8'd0),
      .s_axi_awsize      (3'd0),
      .s_axi_awburst     (2'd0),
      .s_axi_awvalid     (1'b0),
      .s_axi_awready     (axi_awready),
      .s_axi_wdata       (128'd0),
      .s_axi_wstrb       (16'd0),
      .s_axi_wlast       (1'b0),
      .s_axi_wvalid      (1'b0),
      .s_axi_wready      (axi_wready),
      .s_axi_bid         (axi_bid),
      .s_axi_bresp       (axi_bresp),
      .s_axi_bvalid      (axi_bvalid),
      .s_axi_bready      (1'b1),
      .s_axi_arid        (4'd0),
      .s_axi_araddr      (17'd0),
      .s_axi_arlen       (8'd0),
      .s_axi_arsize      (3'd0),
      .s_axi_arburst     (2'd0),
      .s_axi_arvalid     (1'b0),
      .s_axi_arready     (axi_arready),
      .s_axi_rid         (axi_rid),
      .s_axi_rdata       (axi_rdata),
      .s_axi_rresp       (axi_rresp),
      .s_axi_rlast       (axi_rlast),
      .s_axi_rvalid      (axi_rvalid),
      .s_axi_rready      (1'b1),
      .m_axis_beam_tvalid(beam_tvalid),
      .m_axis_beam_tready({N_USER{1'b1}}),
      .m_axis_beam_tdata (beam_tdata),
      .m_axis_beam_tlast (beam_tlast),
      .m_axis_beam_tuser (beam_tuser),
      .irq_o             (irq)
  );

  // Compare one output with its expected value, or only require it known
  task automatic expect_value(input string name, input logic [255:0] value,
                              input logic [255:0] expected, input bit known_only);
    checks++;
    if ((^value) === 1'bx) begin
      errors++;
      if (errors <= 20) $display("reset x: cycle %0d, %s is unknown (%h)", cycle, name, value);
    end else if (!known_only && value !== expected) begin
      errors++;
      if (errors <= 20) begin
        $display("reset x: cycle %0d, %s is %h, expected %h", cycle, name, value, expected);
      end
    end
  endtask

  // Check every control output; before INIT_DONE also its value from the reset table
  task automatic check_outputs(input bit before_done, input bit ready_due);
    bit known_only;
    bit ready_known_only;
    known_only = !before_done;
    ready_known_only = !(before_done || ready_due);
    expect_value("s_axis_elem_tready", elem_tready, ready_due ? {N_ELEM{1'b1}} : '0,
                 ready_known_only);
    expect_value("s_apb_pready", apb_pready, '0, known_only);
    expect_value("s_apb_pslverr", apb_pslverr, '0, known_only);
    expect_value("s_apb_prdata", apb_prdata, '0, known_only);
    expect_value("s_axi_awready", axi_awready, ready_due, ready_known_only);
    expect_value("s_axi_wready", axi_wready, '0, known_only);
    expect_value("s_axi_bvalid", axi_bvalid, '0, known_only);
    expect_value("s_axi_bid", axi_bid, '0, known_only);
    expect_value("s_axi_bresp", axi_bresp, '0, known_only);
    expect_value("s_axi_arready", axi_arready, ready_due, ready_known_only);
    expect_value("s_axi_rvalid", axi_rvalid, '0, known_only);
    expect_value("s_axi_rid", axi_rid, '0, known_only);
    expect_value("s_axi_rdata", axi_rdata, '0, known_only);
    expect_value("s_axi_rresp", axi_rresp, RESP_SLVERR, known_only);
    expect_value("s_axi_rlast", axi_rlast, 1'b1, known_only);
    expect_value("m_axis_beam_tvalid", beam_tvalid, '0, known_only);
    expect_value("m_axis_beam_tlast", beam_tlast, '0, known_only);
    expect_value("m_axis_beam_tuser", beam_tuser, '0, known_only);
    expect_value("irq_o", irq, '0, known_only);
  endtask

  initial begin
    $display("reset x: flops start unknown, reset low for %0d cycles", RESET_CYCLES);
    $display("reset x: checked outputs s_axis_elem_tready s_apb_pready s_apb_pslverr",
             " s_apb_prdata s_axi_awready s_axi_wready s_axi_bvalid s_axi_bid s_axi_bresp",
             " s_axi_arready s_axi_rvalid s_axi_rid s_axi_rdata s_axi_rresp s_axi_rlast",
             " m_axis_beam_tvalid m_axis_beam_tlast m_axis_beam_tuser irq_o");

    // Assert reset from the first edge and check from the second cycle
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      cycle++;
      if (cycle > 1) check_outputs(1'b1, 1'b0);
    end

    // Release and check through the sweep and after it
    rst_n = 1'b1;
    $display("reset x: reset released at cycle %0d", cycle);
    for (int run = 1; run <= RUN_CYCLES; run++) begin
      @(negedge clk);
      cycle++;
      if (run <= SWEEP_CYCLES) check_outputs(1'b1, 1'b0);
      else check_outputs(1'b0, run == READY_CYCLE);
      if (run % 50 == 0) $display("reset x: %0d cycles after release, %0d errors", run, errors);
    end

    $display("reset x: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
