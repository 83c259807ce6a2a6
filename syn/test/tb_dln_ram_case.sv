// RAM wrapper check for one size

module tb_dln_ram_case #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32,
    parameter bit SINGLE_PORT = 1'b0,
    parameter bit MASKED = 1'b0,
    parameter int unsigned N_CYCLE = 3000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned PAD_W = (WIDTH + 31) / 32 * 32
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  logic                     wr_en;
  logic        [ADDR_W-1:0] wr_addr;
  logic        [ WIDTH-1:0] wr_data;
  logic        [ WIDTH-1:0] wr_mask;
  logic                     rd_en;
  logic        [ADDR_W-1:0] rd_addr;
  logic        [ WIDTH-1:0] rd_data;

  logic        [ PAD_W-1:0] random_data;
  logic        [ PAD_W-1:0] random_mask;
  logic        [ WIDTH-1:0] model_q       [DEPTH];
  logic        [ WIDTH-1:0] expect_q;
  logic                     expect_known;
  int unsigned              cycle;
  int unsigned              reads;
  int unsigned              masked_writes;
  string                    kind;

  // Device under test
  if (SINGLE_PORT) begin : g_sp
    dln_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk_i),
        .en_i     (wr_en || rd_en),
        .wr_i     (wr_en),
        .addr_i   (wr_en ? wr_addr : rd_addr),
        .wr_data_i(wr_data),
        .rd_data_o(rd_data)
    );
  end else if (MASKED) begin : g_masked
    dln_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .wr_mask_i(wr_mask),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );
  end else begin : g_1r1w
    // Mask left open, so every write covers the whole word
    dln_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(rd_data)
    );
  end

  // Reference model: registered read of the old word, output held without a read
  always @(posedge clk_i) begin
    if (rd_en) begin
      expect_q     <= model_q[rd_addr];
      expect_known <= 1'b1;
    end
    if (wr_en) begin
      model_q[wr_addr] <= MASKED ? (wr_data & wr_mask) | (model_q[wr_addr] & ~wr_mask) : wr_data;
    end
  end

  initial begin
    wr_en         = 1'b0;
    rd_en         = 1'b0;
    wr_addr       = '0;
    rd_addr       = '0;
    wr_data       = '0;
    wr_mask       = '1;
    expect_known  = 1'b0;
    cycle         = 0;
    reads         = 0;
    masked_writes = 0;
    kind          = SINGLE_PORT ? "single-port" : MASKED ? "1R1W masked" : "1R1W";
    errors_o      = 0;
    done_o        = 1'b0;
  end

  // Compare after each edge, then drive the next cycle
  always @(negedge clk_i) begin
    if (!done_o) begin
      if (expect_known && (rd_data !== expect_q)) begin
        errors_o = errors_o + 1;
        if (errors_o <= 5) begin
          $display("ram check: %0dx%0d %s cycle %0d: read %h, expected %h", DEPTH, WIDTH, kind,
                   cycle, rd_data, expect_q);
        end
      end

      // Fill every word first, then mix random reads and writes
      for (int unsigned i = 0; i < WIDTH; i += 32) begin
        random_data[i+:32] = $urandom;
      end
      wr_data = random_data[WIDTH-1:0];

      // Masks: whole words, one 128-bit beat at a random offset, or random bits
      wr_mask = '1;
      if (MASKED && cycle >= DEPTH) begin
        case ($urandom_range(
            2
        ))
          0: wr_mask = '1;
          1: wr_mask = WIDTH'({128{1'b1}}) << (128 * $urandom_range((WIDTH - 1) / 128));
          default: begin
            for (int unsigned i = 0; i < WIDTH; i += 32) begin
              random_mask[i+:32] = $urandom;
            end
            wr_mask = random_mask[WIDTH-1:0];
          end
        endcase
      end

      if (cycle < DEPTH) begin
        wr_en   = 1'b1;
        wr_addr = ADDR_W'(cycle);
        rd_en   = 1'b0;
      end else begin
        wr_en   = ($urandom_range(2) != 0);
        rd_en   = ($urandom_range(2) != 0);
        wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
        rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
        if (SINGLE_PORT && wr_en && rd_en) begin
          rd_en = 1'b0;
        end
        reads += rd_en ? 1 : 0;
        masked_writes += (wr_en && wr_mask != '1) ? 1 : 0;
      end

      cycle++;
      if (cycle == DEPTH + N_CYCLE + 2) begin
        done_o = 1'b1;
        $display("ram check: %0dx%0d %s, %0d reads, %0d masked writes, %0d errors", DEPTH, WIDTH,
                 kind, reads, masked_writes, errors_o);
        if (MASKED && masked_writes == 0) begin
          errors_o = errors_o + 1;
        end
      end
    end
  end

endmodule
