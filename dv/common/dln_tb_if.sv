// Testbench interfaces

interface dln_sys_if (
    input logic clk
);
  // Power up in reset: the falling edge at time zero resets the block before the first clock
  // edge, as the bound unit checkers assume
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  logic sync;
  bit checks_on = 1'b0;
  logic irq;
  longint unsigned cycle = 0;

  // Count cycles
  always @(posedge clk) cycle <= cycle + 1;
endinterface

interface dln_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

interface dln_axi_if (
    input logic clk
);
  logic [  3:0] awid;
  logic [ 16:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         awvalid;
  logic         awready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  3:0] arid;
  logic [ 16:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         arvalid;
  logic         arready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

// Sized for the largest build, the testbench connects the low lanes
interface dln_lane_if (
    input logic clk
);
  logic [31:0]       tvalid;
  logic [31:0]       tready;
  logic [31:0][31:0] tdata;
  logic [31:0]       tuser;
endinterface

interface dln_beam_if (
    input logic clk
);
  logic [3:0]       tvalid;
  logic [3:0]       tready;
  logic [3:0][31:0] tdata;
  logic [3:0]       tlast;
  logic [3:0][73:0] tuser;
endinterface
