// Simple dual-port RAM wrapper

module dln_ram_1r1w
  import dln_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    // Bits with a clear mask keep their old value, and an open port writes whole words
    input  logic [ WIDTH-1:0] wr_mask_i = '1,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

`ifdef DLN_RAM_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH >= RAM_MACRO_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // The array stays at module level, where testbenches read it, and is left
  // unused when the macros hold the data
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem_q[DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  if (!USE_MACRO) begin : g_flop
    // Write port
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= (wr_data_i & wr_mask_i) | (mem_q[wr_addr_i] & ~wr_mask_i);
      end
    end

    // Registered read; a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end else begin : g_macro
`ifdef DLN_RAM_MACROS
    localparam int unsigned SHAPE = dln_macro_best(MACRO_REGFILE, DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = dln_macro_depth(MACRO_REGFILE, SHAPE);
    localparam int unsigned TILE_WIDTH = dln_macro_width(MACRO_REGFILE, SHAPE);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned N_ROW = dln_tiles(DEPTH, TILE_DEPTH);
    localparam int unsigned N_COL = dln_tiles(WIDTH, TILE_WIDTH);
    localparam int unsigned ROW_W = (N_ROW > 1) ? $clog2(N_ROW) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PAD_W = N_COL * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0]            wr_addr_full;
    logic [FULL_ADDR_W-1:0]            rd_addr_full;
    logic [      PAD_W-1:0]            wr_data_pad;
    logic [      PAD_W-1:0]            wr_mask_pad;
    logic [      N_ROW-1:0][PAD_W-1:0] rd_data_row;
    logic [      ROW_W-1:0]            rd_row_q;

    assign wr_addr_full = FULL_ADDR_W'(wr_addr_i);
    assign rd_addr_full = FULL_ADDR_W'(rd_addr_i);
    assign wr_data_pad  = PAD_W'(wr_data_i);
    assign wr_mask_pad  = PAD_W'(wr_mask_i);

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_row_q <= rd_addr_full[TILE_ADDR_W+:ROW_W];
      end
    end

    assign rd_data_o = WIDTH'(rd_data_row[rd_row_q]);

    // Place the tiles, rows by the address MSBs and columns by the data bits
    for (genvar r = 0; r < N_ROW; r++) begin : g_row
      logic row_wr_en;
      logic row_rd_en;

      assign row_wr_en = wr_en_i && (wr_addr_full[TILE_ADDR_W+:ROW_W] == ROW_W'(r));
      assign row_rd_en = rd_en_i && (rd_addr_full[TILE_ADDR_W+:ROW_W] == ROW_W'(r));

      for (genvar c = 0; c < N_COL; c++) begin : g_col
        if (SHAPE == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_rd_en),
              .raddr_in (rd_addr_full[TILE_ADDR_W-1:0]),
              .rdata_out(rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk_i),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[TILE_ADDR_W-1:0]),
              .wdata_in (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wr_mask_pad[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
`endif
  end


endmodule
