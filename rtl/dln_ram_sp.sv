// Single-port RAM wrapper

module dln_ram_sp
  import dln_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              wr_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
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
    // Write or registered read
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (wr_i) begin
          mem_q[addr_i] <= wr_data_i;
        end else begin
          rd_data_o <= mem_q[addr_i];
        end
      end
    end
  end else begin : g_macro
`ifdef DLN_RAM_MACROS
    localparam int unsigned SHAPE = dln_macro_best(MACRO_SRAM, DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = dln_macro_depth(MACRO_SRAM, SHAPE);
    localparam int unsigned TILE_WIDTH = dln_macro_width(MACRO_SRAM, SHAPE);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned N_ROW = dln_tiles(DEPTH, TILE_DEPTH);
    localparam int unsigned N_COL = dln_tiles(WIDTH, TILE_WIDTH);
    localparam int unsigned ROW_W = (N_ROW > 1) ? $clog2(N_ROW) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PAD_W = N_COL * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0]            addr_full;
    logic [      PAD_W-1:0]            wr_data_pad;
    logic [      N_ROW-1:0][PAD_W-1:0] rd_data_row;
    logic [      ROW_W-1:0]            rd_row_q;

    assign addr_full   = FULL_ADDR_W'(addr_i);
    assign wr_data_pad = PAD_W'(wr_data_i);

    // Remember which row answers the read
    always_ff @(posedge clk_i) begin
      if (en_i && !wr_i) begin
        rd_row_q <= addr_full[TILE_ADDR_W+:ROW_W];
      end
    end

    assign rd_data_o = WIDTH'(rd_data_row[rd_row_q]);

    // Place the tiles, rows by the address MSBs and columns by the data bits
    for (genvar r = 0; r < N_ROW; r++) begin : g_row
      logic row_en;

      assign row_en = en_i && (addr_full[TILE_ADDR_W+:ROW_W] == ROW_W'(r));

      for (genvar c = 0; c < N_COL; c++) begin : g_col
        if (SHAPE == 0) begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (wr_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 1) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (wr_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (SHAPE == 2) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (wr_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_en),
              .we_in  (wr_i),
              .addr_in(addr_full[TILE_ADDR_W-1:0]),
              .wd_in  (wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rd_data_row[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end
`endif
  end

endmodule
