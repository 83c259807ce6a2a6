// Firmware port drivers

package tb_wbank_pkg;
  import dln_pkg::*;
  import dln_wbank_pkg::*;

  class tb_wbank_driver;
    virtual tb_wbank_bus bus;
    string               name;
    int unsigned         errors;
    int unsigned         w_gap_rate;
    int unsigned         b_delay_max;
    bit                  stop;

    function new(virtual tb_wbank_bus bus_handle, string instance_name);
      bus         = bus_handle;
      name        = instance_name;
      errors      = 0;
      w_gap_rate  = 10;
      b_delay_max = 3;
      stop        = 0;
    endfunction

    // Release every bus task, including those whose caller was disabled
    task abort();
      stop = 1;
      repeat (3) @(posedge bus.clk);
      stop = 0;
      idle();
    endtask

    function void check(bit condition, string what);
      if (!condition) begin
        errors++;
        $display("[%s] CHECK FAILED at %0t: %s", name, $time, what);
      end
    endfunction

    task idle();
      bus.psel    <= 1'b0;
      bus.penable <= 1'b0;
      bus.pwrite  <= 1'b0;
      bus.paddr   <= '0;
      bus.pwdata  <= '0;
      bus.pstrb   <= '0;
      bus.pprot   <= '0;
      bus.awvalid <= 1'b0;
      bus.awid    <= '0;
      bus.awaddr  <= '0;
      bus.awlen   <= '0;
      bus.awsize  <= '0;
      bus.awburst <= '0;
      bus.wvalid  <= 1'b0;
      bus.wdata   <= '0;
      bus.wstrb   <= '0;
      bus.wlast   <= 1'b0;
      bus.bready  <= 1'b0;
      bus.arvalid <= 1'b0;
      bus.arid    <= '0;
      bus.araddr  <= '0;
      bus.arlen   <= '0;
      bus.arsize  <= '0;
      bus.arburst <= '0;
      bus.rready  <= 1'b0;
    endtask

    // One APB transfer: setup, then access until pready
    task apb_access(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] read_data,
                    output bit error);
      @(posedge bus.clk);
      bus.psel    <= 1'b1;
      bus.penable <= 1'b0;
      bus.pwrite  <= write;
      bus.paddr   <= addr;
      bus.pwdata  <= write ? data : $urandom;
      bus.pstrb   <= 4'($urandom);
      bus.pprot   <= 3'($urandom);
      @(posedge bus.clk);
      bus.penable <= 1'b1;
      @(negedge bus.clk);
      while (!bus.pready && !stop) @(negedge bus.clk);
      read_data = bus.prdata;
      error     = bus.pslverr;
      @(posedge bus.clk);
      bus.psel    <= 1'b0;
      bus.penable <= 1'b0;
    endtask

    task apb_write(logic [11:0] addr, logic [31:0] data, output bit error);
      logic [31:0] unused_data;
      apb_access(1'b1, addr, data, unused_data, error);
    endtask

    task apb_read(logic [11:0] addr, output logic [31:0] data, output bit error);
      apb_access(1'b0, addr, '0, data, error);
    endtask

    task write_ok(logic [11:0] addr, logic [31:0] data);
      bit error;
      apb_write(addr, data, error);
      check(!error, $sformatf("write %03h answered PSLVERR", addr));
    endtask

    task read_reg(logic [11:0] addr, output logic [31:0] data);
      bit error;
      apb_read(addr, data, error);
      check(!error, $sformatf("read %03h answered PSLVERR", addr));
    endtask

    // Write address channel
    task axi_aw(logic [16:0] addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                logic [3:0] id);
      @(posedge bus.clk);
      bus.awvalid <= 1'b1;
      bus.awaddr  <= addr;
      bus.awlen   <= len;
      bus.awsize  <= size;
      bus.awburst <= burst;
      bus.awid    <= id;
      @(negedge bus.clk);
      while (!bus.awready && !stop) @(negedge bus.clk);
      @(posedge bus.clk);
      bus.awvalid <= 1'b0;
      bus.awaddr  <= 17'($urandom);
      bus.awlen   <= 8'($urandom);
    endtask

    // Write data channel with random gaps between beats
    task axi_w(logic [127:0] beats[$], logic [15:0] strobes[$]);
      int unsigned sent = 0;
      @(posedge bus.clk);
      while (sent < beats.size() && !stop) begin
        if (w_gap_rate != 0 && ($urandom % 100) < w_gap_rate) begin
          bus.wvalid <= 1'b0;
          @(posedge bus.clk);
          continue;
        end
        bus.wvalid <= 1'b1;
        bus.wdata  <= beats[sent];
        bus.wstrb  <= strobes[sent];
        bus.wlast  <= (sent == beats.size() - 1);
        @(negedge bus.clk);
        while (!bus.wready && !stop) @(negedge bus.clk);
        sent++;
        @(posedge bus.clk);
      end
      bus.wvalid <= 1'b0;
      bus.wlast  <= 1'b0;
    endtask

    // Write response channel
    task axi_b(output logic [1:0] resp);
      repeat ($urandom % (b_delay_max + 1)) @(posedge bus.clk);
      bus.bready <= 1'b1;
      @(negedge bus.clk);
      while (!bus.bvalid && !stop) @(negedge bus.clk);
      resp = bus.bresp;
      @(posedge bus.clk);
      bus.bready <= 1'b0;
    endtask

    // Whole write burst; the data may run ahead of the address
    task axi_write(logic [16:0] addr, logic [127:0] beats[$], logic [15:0] strobes[$],
                   logic [2:0] size, logic [1:0] burst, output logic [1:0] resp);
      logic [3:0] id = 4'($urandom);
      fork
        axi_aw(addr, 8'(beats.size() - 1), size, burst, id);
        axi_w(beats, strobes);
      join
      axi_b(resp);
    endtask

    // Random payload with full strobes, optionally one partial beat
    function void make_burst(int unsigned length, int partial_beat, output logic [127:0] beats[$],
                             output logic [15:0] strobes[$]);
      beats.delete();
      strobes.delete();
      for (int unsigned j = 0; j < length; j++) begin
        beats.push_back({$urandom, $urandom, $urandom, $urandom});
        strobes.push_back((int'(j) == partial_beat) ? 16'hFFEF : 16'hFFFF);
      end
    endfunction

    task load(logic [16:0] addr, int unsigned length, int partial_beat, output logic [1:0] resp);
      logic [127:0] beats  [$];
      logic [ 15:0] strobes[$];
      make_burst(length, partial_beat, beats, strobes);
      axi_write(addr, beats, strobes, AXI_SIZE_BEAT, AXI_BURST_INCR, resp);
    endtask

    task load_expect(logic [16:0] addr, int unsigned length, int partial_beat, logic [1:0] expected,
                     string what);
      logic [1:0] resp;
      load(addr, length, partial_beat, resp);
      check(resp == expected, $sformatf("%s: bresp %0d, expected %0d", what, resp, expected));
    endtask

    // Read burst: ARLEN + 1 beats come back
    task axi_read(logic [16:0] addr, logic [7:0] len);
      int unsigned beats = 0;
      bit          last_seen = 0;
      @(posedge bus.clk);
      bus.arvalid <= 1'b1;
      bus.araddr  <= addr;
      bus.arlen   <= len;
      bus.arsize  <= 3'd4;
      bus.arburst <= 2'b01;
      bus.arid    <= 4'($urandom);
      @(negedge bus.clk);
      while (!bus.arready && !stop) @(negedge bus.clk);
      @(posedge bus.clk);
      bus.arvalid <= 1'b0;
      while (!last_seen && !stop) begin
        bus.rready <= ($urandom % 4) != 0;
        @(negedge bus.clk);
        if (bus.rvalid && bus.rready) begin
          beats++;
          last_seen = bus.rlast;
          check(bus.rresp == AXI_RESP_SLVERR, "read beat not SLVERR");
        end
        @(posedge bus.clk);
      end
      bus.rready <= 1'b0;
      check(beats == len + 1, $sformatf("read of %0d beats returned %0d", len + 1, beats));
    endtask

    // Commit and cancel requests
    task set_commit_time(logic [63:0] t);
      write_ok(REG_COMMIT_TIME_LO, t[31:0]);
      write_ok(REG_COMMIT_TIME_HI, t[63:32]);
    endtask

    task commit_expect(logic [31:0] targets, logic [63:0] t, logic [7:0] epoch,
                       logic [3:0] expected, string what);
      bit          error;
      logic [31:0] status;
      set_commit_time(t);
      apb_write(REG_COMMIT, targets | (32'(epoch) << 16), error);
      read_reg(REG_COMMIT_STATUS, status);
      check(status[3:0] == expected && error == (expected != 0), $sformatf(
            "%s: commit code %0d pslverr %b, expected %0d", what, status[3:0], error, expected));
    endtask

    task cancel_expect(logic [31:0] targets, logic [3:0] expected, string what);
      bit          error;
      logic [31:0] status;
      apb_write(REG_CANCEL, targets, error);
      read_reg(REG_COMMIT_STATUS, status);
      check(status[7:4] == expected && error == (expected != 8), $sformatf(
            "%s: cancel code %0d pslverr %b, expected %0d", what, status[7:4], error, expected));
    endtask

    task expect_pending(logic [31:0] expected, string what);
      logic [31:0] value;
      read_reg(REG_PENDING, value);
      check(value == expected, $sformatf("%s: PENDING %03h, expected %03h", what, value, expected));
    endtask

    task irq_clear_all();
      write_ok(REG_IRQ_STATUS, 32'h7FF);
    endtask

  endclass

endpackage
