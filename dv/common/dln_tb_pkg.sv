// Testbench bus and outside-world models

package dln_tb_pkg;
  import dln_pkg::*;

  // Register map
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_BUILD = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_LANE_EN = 12'h00C;
  localparam bit [11:0] REG_SYNC_TIME_LO = 12'h010;
  localparam bit [11:0] REG_SYNC_TIME_HI = 12'h014;
  localparam bit [11:0] REG_LINK_DROP_CYCLES = 12'h018;
  localparam bit [11:0] REG_TIME_LO = 12'h01C;
  localparam bit [11:0] REG_TIME_HI = 12'h020;
  localparam bit [11:0] REG_COMMIT_TIME_LO = 12'h024;
  localparam bit [11:0] REG_COMMIT_TIME_HI = 12'h028;
  localparam bit [11:0] REG_COMMIT = 12'h02C;
  localparam bit [11:0] REG_CANCEL = 12'h030;
  localparam bit [11:0] REG_COMMIT_STATUS = 12'h034;
  localparam bit [11:0] REG_PENDING = 12'h038;
  localparam bit [11:0] REG_AXI_OPEN = 12'h03C;
  localparam bit [11:0] REG_EPOCH_USER = 12'h040;
  localparam bit [11:0] REG_EPOCH_OTHER = 12'h044;
  localparam bit [11:0] REG_MASK_SHADOW = 12'h048;
  localparam bit [11:0] REG_MASK_ACTIVE = 12'h04C;
  localparam bit [11:0] REG_AUX_CHANGED = 12'h05C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h050;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h054;
  localparam bit [11:0] REG_ADAPT_CTRL = 12'h080;
  localparam bit [11:0] REG_COMB_SAT = 12'h100;
  localparam bit [11:0] REG_CANC_SAT = 12'h140;
  localparam bit [11:0] REG_OUT_DROP = 12'h150;
  localparam bit [11:0] REG_GAPS = 12'h200;
  localparam bit [11:0] REG_UNDERRUNS = 12'h204;
  localparam bit [11:0] REG_OVERRUNS = 12'h208;
  localparam bit [11:0] REG_LINK_DROPS = 12'h20C;
  localparam int unsigned LANE_STRIDE = 16;

  localparam bit [31:0] ID_VALUE = 32'h444C_4E10;

  // STATUS fields
  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_ALIGNING = 1;
  localparam int unsigned STATUS_RUNNING = 2;

  // Commit and cancel target bits
  localparam int unsigned TGT_AUX = 8;
  localparam int unsigned TGT_CAL = 9;
  localparam int unsigned TGT_MASK = 10;
  localparam int unsigned EPOCH_LSB = 16;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_COMMIT_ERR = 0;
  localparam int unsigned IRQ_CANCEL_ERR = 1;
  localparam int unsigned IRQ_SYNC_CANCEL = 2;
  localparam int unsigned IRQ_ALIGN_FAIL = 3;
  localparam int unsigned IRQ_LINK_DROP = 4;
  localparam int unsigned IRQ_LANE_ERR = 5;
  localparam int unsigned IRQ_COMB_SAT = 6;
  localparam int unsigned IRQ_CANC_SAT = 7;
  localparam int unsigned IRQ_OUT_DROP = 8;
  localparam int unsigned IRQ_AXI_ERR = 9;

  // Weight loader regions
  localparam bit [16:0] AXI_USER_BASE = 17'h00000;
  localparam bit [16:0] AXI_AUX_BASE = 17'h08000;
  localparam bit [16:0] AXI_CAL_BASE = 17'h10000;
  localparam int unsigned AXI_REGION_BYTES = 4096;
  localparam bit [1:0] AXI_BURST_FIXED = 2'b00;
  localparam bit [1:0] AXI_BURST_INCR = 2'b01;
  localparam bit [1:0] AXI_BURST_WRAP = 2'b10;

  localparam int unsigned BLOCK_LEN = 16;
  localparam bit [31:0] UNITY_Q14 = 32'h0000_4000;

  // Complex helpers
  typedef struct {
    real re;
    real im;
  } dln_cplx_t;

  function automatic bit [31:0] cpx_pack(int re, int im);
    bit [15:0] re16 = 16'(re);
    bit [15:0] im16 = 16'(im);
    return {im16, re16};
  endfunction

  function automatic int cpx_re(bit [31:0] word);
    return int'($signed(word[15:0]));
  endfunction

  function automatic int cpx_im(bit [31:0] word);
    return int'($signed(word[31:16]));
  endfunction

  function automatic longint sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int round_to_int(real value);
    return (value >= 0.0) ? int'($floor(value + 0.5)) : -int'($floor(-value + 0.5));
  endfunction

  // Convert a real weight to Q2.14 with saturation
  function automatic bit [31:0] weight_q14(real re, real im);
    return
        cpx_pack(int'(sat16(round_to_int(re * 16384.0))), int'(sat16(round_to_int(im * 16384.0))));
  endfunction

  // Pass and fail bookkeeping shared by every test
  class dln_report;
    static int errors = 0;
    static int checks = 0;
    static int max_messages = 60;
    static longint unsigned cycle_now = 0;
    static longint unsigned cycle_limit = 400000;

    static function void note(string msg);
      $display("[%0d] %s", cycle_now, msg);
    endfunction

    static function void error(string msg);
      errors++;
      if (errors <= max_messages) $display("[%0d] ERROR %s", cycle_now, msg);
      else if (errors == max_messages + 1)
        $display("[%0d] ERROR further errors not shown", cycle_now);
    endfunction

    static function bit check(bit ok, string msg);
      checks++;
      if (!ok) error(msg);
      return ok;
    endfunction

    static function void check_eq(longint unsigned seen, longint unsigned expected, string what);
      checks++;
      if (seen != expected)
        error($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    endfunction

    static function void measure(string name, real value);
      $display("MEASURE %s %0.3f", name, value);
    endfunction
  endclass

  // Seeded generator, independent of the simulator's own streams
  class dln_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      bit [63:0] value = next();
      if (limit == 0) return 0;
      return int'(value[63:32] % limit);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function real uniform();
      bit [63:0] value = next();
      return real'(value >> 11) / 9007199254740992.0;
    endfunction

    // Box-Muller, one value per call
    function real gauss();
      real u1 = uniform();
      real u2 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.141592653589793 * u2);
    endfunction
  endclass

  // APB4 master
  class dln_apb_master;
    virtual dln_apb_if vif;
    virtual dln_sys_if sys;
    semaphore lock;
    int timeout_cycles = 20000;
    longint unsigned setup_cycle;
    longint unsigned done_cycle;

    function new(virtual dln_apb_if vif, virtual dln_sys_if sys);
      this.vif = vif;
      this.sys = sys;
      lock = new(1);
    endfunction

    task idle();
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite <= 1'b0;
      vif.paddr <= '0;
      vif.pwdata <= '0;
      vif.pstrb <= '0;
      vif.pprot <= '0;
    endtask

    // One access; the setup phase is driven in the cycle after the call's first edge
    task access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                 output bit [31:0] rdata, output bit slverr);
      int waited = 0;
      lock.get();
      @(posedge vif.clk);
      setup_cycle = sys.cycle + 1;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= wdata;
      vif.pstrb <= write ? 4'hF : 4'h0;
      vif.pprot <= 3'b000;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waited++;
        if (waited > timeout_cycles) begin
          dln_report::error($sformatf("APB access to 0x%03h never completed", addr));
          break;
        end
      end
      done_cycle = sys.cycle;
      rdata = vif.prdata;
      slverr = vif.pslverr;
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      lock.put();
    endtask

    task write(input bit [11:0] addr, input bit [31:0] data, output bit slverr);
      bit [31:0] unused;
      access (1'b1, addr, data, unused, slverr);
    endtask

    task read(input bit [11:0] addr, output bit [31:0] data, output bit slverr);
      access (1'b0, addr, '0, data, slverr);
    endtask

    // Accesses that must not raise PSLVERR
    task wr(input bit [11:0] addr, input bit [31:0] data);
      bit slverr;
      write(addr, data, slverr);
      void'(dln_report::check(
          !slverr, $sformatf("APB write 0x%03h = 0x%08h raised PSLVERR", addr, data)
      ));
    endtask

    task rd(input bit [11:0] addr, output bit [31:0] data);
      bit slverr;
      read(addr, data, slverr);
      void'(dln_report::check(!slverr, $sformatf("APB read 0x%03h raised PSLVERR", addr)));
    endtask
  endclass

  // AXI4 write and read master
  class dln_axi_master;
    virtual dln_axi_if vif;
    virtual dln_sys_if sys;
    semaphore write_lock;
    semaphore read_lock;
    dln_rng rng;
    int w_idle_percent = 0;
    int timeout_cycles = 20000;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
    bit [3:0] last_bid;
    bit abort;

    function new(virtual dln_axi_if vif, virtual dln_sys_if sys, dln_rng rng);
      this.vif   = vif;
      this.sys   = sys;
      this.rng   = rng;
      write_lock = new(1);
      read_lock  = new(1);
    endfunction

    task idle();
      vif.awid <= '0;
      vif.awaddr <= '0;
      vif.awlen <= '0;
      vif.awsize <= '0;
      vif.awburst <= '0;
      vif.awvalid <= 1'b0;
      vif.wdata <= '0;
      vif.wstrb <= '0;
      vif.wlast <= 1'b0;
      vif.wvalid <= 1'b0;
      vif.bready <= 1'b0;
      vif.arid <= '0;
      vif.araddr <= '0;
      vif.arlen <= '0;
      vif.arsize <= '0;
      vif.arburst <= '0;
      vif.arvalid <= 1'b0;
      vif.rready <= 1'b0;
    endtask

    local task drive_aw(bit [3:0] id, bit [16:0] addr, int beats, bit [2:0] size, bit [1:0] burst);
      int waited = 0;
      @(posedge vif.clk);
      vif.awid <= id;
      vif.awaddr <= addr;
      vif.awlen <= 8'(beats - 1);
      vif.awsize <= size;
      vif.awburst <= burst;
      vif.awvalid <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.awready === 1'b1 || abort) break;
        if (++waited > timeout_cycles) begin
          dln_report::error("AXI write address never accepted");
          break;
        end
      end
      aw_cycle = sys.cycle;
      vif.awvalid <= 1'b0;
    endtask

    local task drive_w(const ref bit [127:0] data[$], const ref bit [15:0] strb[$]);
      int beat = 0;
      int waited = 0;
      @(posedge vif.clk);
      while (beat < data.size() && !abort) begin
        // Idle only between beats: a presented beat stays until it is taken
        if (waited == 0 && w_idle_percent > 0 && rng.chance(w_idle_percent)) begin
          vif.wvalid <= 1'b0;
          @(posedge vif.clk);
          continue;
        end
        vif.wvalid <= 1'b1;
        vif.wdata  <= data[beat];
        vif.wstrb  <= strb[beat];
        vif.wlast  <= (beat == data.size() - 1);
        @(posedge vif.clk);
        if (vif.wready === 1'b1) begin
          beat++;
          waited = 0;
        end else if (++waited > timeout_cycles) begin
          dln_report::error($sformatf("AXI write beat %0d never accepted", beat));
          break;
        end
      end
      vif.wvalid <= 1'b0;
      vif.wlast  <= 1'b0;
    endtask

    local task wait_b(output bit [1:0] resp, output bit lost);
      int waited = 0;
      lost = 0;
      @(posedge vif.clk);
      vif.bready <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.bvalid === 1'b1) break;
        if (abort) begin
          resp = AXI_RESP_DECERR;
          lost = 1;
          vif.bready <= 1'b0;
          return;
        end
        if (++waited > timeout_cycles) begin
          dln_report::error("AXI write response never came");
          resp = AXI_RESP_DECERR;
          lost = 1;
          vif.bready <= 1'b0;
          return;
        end
      end
      b_cycle = sys.cycle;
      resp = vif.bresp;
      last_bid = vif.bid;
      vif.bready <= 1'b0;
    endtask

    // Write one burst; data and strobes give the beats
    task write_burst(input bit [16:0] addr, input bit [127:0] data[$], input bit [15:0] strb[$],
                     output bit [1:0] resp, input bit [3:0] id = 4'h1,
                     input bit [1:0] burst = AXI_BURST_INCR, input bit [2:0] size = 3'd4);
      bit [1:0] response;
      bit lost;
      write_lock.get();
      fork
        drive_aw(id, addr, data.size(), size, burst);
        drive_w(data, strb);
        wait_b(response, lost);
      join
      resp = response;
      if (!lost && last_bid != id)
        dln_report::error($sformatf("AXI BID 0x%0h for a burst with AWID 0x%0h", last_bid, id));
      write_lock.put();
    endtask

    // Read one burst, returning every RRESP and the data
    task read_burst(input bit [16:0] addr, input int beats, output bit [1:0] resp[$],
                    output bit [127:0] data[$], input bit [3:0] id = 4'h2);
      int waited = 0;
      read_lock.get();
      resp.delete();
      data.delete();
      @(posedge vif.clk);
      vif.arid <= id;
      vif.araddr <= addr;
      vif.arlen <= 8'(beats - 1);
      vif.arsize <= 3'd4;
      vif.arburst <= AXI_BURST_INCR;
      vif.arvalid <= 1'b1;
      vif.rready <= 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.arready === 1'b1) vif.arvalid <= 1'b0;
        if (vif.rvalid === 1'b1) begin
          resp.push_back(vif.rresp);
          data.push_back(vif.rdata);
          if (vif.rid != id)
            dln_report::error($sformatf("AXI RID 0x%0h for ARID 0x%0h", vif.rid, id));
          if (vif.rlast === 1'b1) break;
        end
        if (++waited > timeout_cycles + 4 * beats) begin
          dln_report::error("AXI read never finished");
          break;
        end
      end
      vif.arvalid <= 1'b0;
      vif.rready  <= 1'b0;
      read_lock.put();
    endtask
  endclass

  // JESD204C transport-layer model, one sample stream per lane
  //
  // Lane e presents its sample n (the link index) in link cycle n + skew[e]. A gap keeps
  // tvalid low for that sample, which is then lost, as on a real link without backpressure.
  class dln_lane_model;
    virtual dln_lane_if vif;
    virtual dln_sys_if sys;
    int n_lanes;
    int length;
    bit [31:0] samples[MAX_ELEM][];
    bit hole[MAX_ELEM][];
    bit mark[MAX_ELEM][];
    byte state[MAX_ELEM][];
    int skew[MAX_ELEM];
    bit silent[MAX_ELEM];
    int refused[MAX_ELEM];

    // Slips: from link time slip_at on, the lane runs slip_shift samples later (a pause whose
    // beats come late, nothing lost) or, for a negative shift, earlier (skipped samples)
    longint slip_at[MAX_ELEM][$];
    int slip_shift[MAX_ELEM][$];

    bit active;
    bit start_request;
    bit stop_request;
    longint link_time;
    longint unsigned start_cycle;

    // Marked beats seen accepted: lane, link index, cycle
    int mark_lane[$];
    int mark_index[$];
    longint unsigned mark_cycle[$];

    local int presented_index[MAX_ELEM];
    local bit presented_valid[MAX_ELEM];
    local bit presented_mark[MAX_ELEM];

    localparam byte STATE_NONE = 0;
    localparam byte STATE_ACCEPTED = 1;
    localparam byte STATE_GAP = 2;
    localparam byte STATE_REFUSED = 3;

    function new(virtual dln_lane_if vif, virtual dln_sys_if sys, int n_lanes);
      this.vif = vif;
      this.sys = sys;
      this.n_lanes = n_lanes;
      resize(4096);
    endfunction

    function void resize(int samples_per_lane);
      length = samples_per_lane;
      for (int e = 0; e < MAX_ELEM; e++) begin
        samples[e] = new[length];
        hole[e] = new[length];
        mark[e] = new[length];
        state[e] = new[length];
        skew[e] = 0;
        silent[e] = 1'b0;
        refused[e] = 0;
        slip_at[e].delete();
        slip_shift[e].delete();
      end
    endfunction

    // Complex Gaussian noise with the given rms per part, clipped to 16 bits
    function void fill_noise(int lane, real rms, dln_rng rng);
      for (int n = 0; n < length; n++) begin
        int re = int'(sat16(round_to_int(rms * rng.gauss())));
        int im = int'(sat16(round_to_int(rms * rng.gauss())));
        samples[lane][n] = cpx_pack(re, im);
      end
    endfunction

    function void fill_all_noise(real rms, dln_rng rng);
      for (int e = 0; e < n_lanes; e++) fill_noise(e, rms, rng);
    endfunction

    // Mark one link index on every lane
    function void mark_all(int index);
      for (int e = 0; e < n_lanes; e++) mark[e][index] = 1'b1;
    endfunction

    function void add_gap(int lane, int first, int count);
      for (int n = first; n < first + count && n < length; n++) hole[lane][n] = 1'b1;
    endfunction

    function bit accepted(int lane, longint index);
      if (index < 0 || index >= length) return 1'b0;
      return state[lane][index] == STATE_ACCEPTED;
    endfunction

    // Link time at which lane presents its sample index, -1 for a skipped sample
    function longint link_of(int lane, longint index);
      longint shift = 0;
      longint link;
      foreach (slip_at[lane][i]) begin
        if (slip_at[lane][i] > index + skew[lane] + shift) break;
        shift += slip_shift[lane][i];
      end
      link = index + skew[lane] + shift;
      return (index_at_link(lane, link) == index) ? link : -1;
    endfunction

    // Sample index that lane presents at a link time, -1 in a pause or before the start
    function longint index_at_link(int lane, longint link);
      longint shift = 0;
      foreach (slip_at[lane][i]) begin
        if (slip_at[lane][i] > link) break;
        if (slip_shift[lane][i] > 0 && link < slip_at[lane][i] + slip_shift[lane][i]) return -1;
        shift += slip_shift[lane][i];
      end
      return (link - skew[lane] - shift >= 0) ? link - skew[lane] - shift : -1;
    endfunction

    function longint index_at(int lane, longint cycle);
      return index_at_link(lane, cycle - longint'(start_cycle));
    endfunction

    // Hold lane back for a number of cycles before its sample index; the beats come late
    function void add_pause(int lane, int index, int cycles);
      slip_at[lane].push_back(link_of(lane, index));
      slip_shift[lane].push_back(cycles);
    endfunction

    // Drop a number of samples from index on without an idle cycle; the lane runs early
    function void add_skip(int lane, int index, int count);
      slip_at[lane].push_back(link_of(lane, index));
      slip_shift[lane].push_back(-count);
    endfunction

    // Cycle in which lane presents its sample index
    function longint unsigned present_cycle(int lane, longint index);
      return start_cycle + longint'(link_of(lane, index));
    endfunction

    function int refused_total();
      int total = 0;
      for (int e = 0; e < n_lanes; e++) total += refused[e];
      return total;
    endfunction

    function void clear_refused();
      for (int e = 0; e < MAX_ELEM; e++) refused[e] = 0;
    endfunction

    task idle();
      vif.tvalid <= '0;
      vif.tdata  <= '0;
      vif.tuser  <= '0;
    endtask

    // Begin presenting link index 0 on the next cycle
    function void start();
      start_request = 1'b1;
    endfunction

    function void stop();
      stop_request = 1'b1;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        observe(sys.cycle);
        if (start_request) begin
          active = 1'b1;
          start_request = 1'b0;
          link_time = 0;
          start_cycle = sys.cycle + 1;
        end else if (active) begin
          link_time++;
        end
        if (stop_request) begin
          active = 1'b0;
          stop_request = 1'b0;
        end
        drive();
      end
    endtask

    local function void observe(longint unsigned cycle);
      if (!active) return;
      for (int e = 0; e < n_lanes; e++) begin
        int n = presented_index[e];
        if (n < 0 || n >= length) continue;
        if (presented_valid[e]) begin
          if (vif.tready[e] === 1'b1) begin
            state[e][n] = STATE_ACCEPTED;
            if (presented_mark[e]) begin
              mark_lane.push_back(e);
              mark_index.push_back(n);
              mark_cycle.push_back(cycle);
            end
          end else begin
            state[e][n] = STATE_REFUSED;
            refused[e]++;
          end
        end else begin
          state[e][n] = STATE_GAP;
        end
      end
    endfunction

    local function void drive();
      logic [31:0] valid = '0;
      logic [31:0] user = '0;
      for (int e = 0; e < n_lanes; e++) begin
        int n = int'(index_at_link(e, link_time));
        presented_index[e] = n;
        presented_valid[e] = 1'b0;
        presented_mark[e]  = 1'b0;
        if (!active || silent[e] || n < 0 || n >= length) begin
          presented_index[e] = -1;
          continue;
        end
        if (hole[e][n]) continue;
        presented_valid[e] = 1'b1;
        presented_mark[e] = mark[e][n];
        valid[e] = 1'b1;
        user[e] = mark[e][n];
        vif.tdata[e] <= samples[e][n];
      end
      vif.tvalid <= valid;
      vif.tuser  <= user;
    endfunction
  endclass

  // One output block as seen on a beam port
  typedef struct {
    longint unsigned tag;
    byte unsigned epoch;
    bit trans;
    bit disc;
    bit [31:0] data[BLOCK_LEN];
    longint unsigned present_cycle[BLOCK_LEN];
    longint unsigned accept_cycle[BLOCK_LEN];
  } dln_block_t;

  // Modem sink with seeded tready stalls, and the beam output monitor
  class dln_beam_model;
    virtual dln_beam_if vif;
    virtual dln_sys_if sys;
    dln_rng rng;
    int n_beams;
    int ready_percent[MAX_USER];
    int stall_max[MAX_USER];
    dln_block_t blocks[MAX_USER][$];
    int beats_seen[MAX_USER];

    local int stall_left[MAX_USER];
    local int hold_off[MAX_USER];
    local bit waiting[MAX_USER];
    local bit [106:0] waiting_value[MAX_USER];
    local longint unsigned waiting_since[MAX_USER];
    local dln_block_t building[MAX_USER];
    local int building_beats[MAX_USER];

    function new(virtual dln_beam_if vif, virtual dln_sys_if sys, int n_beams, dln_rng rng);
      this.vif = vif;
      this.sys = sys;
      this.n_beams = n_beams;
      this.rng = rng;
      for (int b = 0; b < MAX_USER; b++) begin
        ready_percent[b] = 100;
        stall_max[b] = 0;
      end
    endfunction

    function void clear();
      for (int b = 0; b < MAX_USER; b++) begin
        blocks[b].delete();
        beats_seen[b] = 0;
        building_beats[b] = 0;
        waiting[b] = 1'b0;
      end
    endfunction

    // Ready with the given percentage; stall runs of 1 to stall_max cycles when stall_max > 0
    function void set_stalls(int beam, int percent, int max_run = 0);
      ready_percent[beam] = percent;
      stall_max[beam] = max_run;
      stall_left[beam] = 0;
    endfunction

    // Hold tready low for a number of cycles, then go back to the stall pattern
    function void stall_once(int beam, int cycles);
      hold_off[beam] = cycles;
    endfunction

    task idle();
      vif.tready <= '0;
    endtask

    task run();
      forever begin
        @(posedge vif.clk);
        observe(sys.cycle);
        drive_ready();
      end
    endtask

    local function void drive_ready();
      logic [3:0] ready = '0;
      for (int b = 0; b < n_beams; b++) begin
        if (hold_off[b] > 0) begin
          hold_off[b]--;
        end else if (ready_percent[b] >= 100) begin
          ready[b] = 1'b1;
        end else if (stall_max[b] > 0) begin
          if (stall_left[b] > 0) begin
            stall_left[b]--;
          end else if (!rng.chance(ready_percent[b])) begin
            stall_left[b] = int'(rng.below(stall_max[b]));
          end else begin
            ready[b] = 1'b1;
          end
        end else begin
          ready[b] = rng.chance(ready_percent[b]);
        end
      end
      vif.tready <= ready;
    endfunction

    local function void observe(longint unsigned cycle);
      if (sys.rst_n !== 1'b1 || !sys.checks_on) begin
        for (int b = 0; b < n_beams; b++) begin
          waiting[b] = 1'b0;
          building_beats[b] = 0;
        end
        return;
      end
      for (int b = 0; b < n_beams; b++) begin
        bit valid = vif.tvalid[b] === 1'b1;
        bit ready = vif.tready[b] === 1'b1;
        bit [106:0] value = {vif.tlast[b], vif.tuser[b], vif.tdata[b]};
        if (valid) begin
          if (!waiting[b]) begin
            waiting[b] = 1'b1;
            waiting_value[b] = value;
            waiting_since[b] = cycle;
          end else if (waiting_value[b] !== value) begin
            dln_report::error($sformatf("beam %0d changed its beat while stalled", b));
            waiting_value[b] = value;
          end
          if (ready) begin
            accept(b, cycle);
            waiting[b] = 1'b0;
          end
        end else if (waiting[b]) begin
          dln_report::error($sformatf("beam %0d dropped tvalid before the handshake", b));
          waiting[b] = 1'b0;
        end
      end
    endfunction

    local function void accept(int beam, longint unsigned cycle);
      bit [31:0] data = vif.tdata[beam];
      dln_beam_user_t user = dln_beam_user_t'(vif.tuser[beam]);
      bit last = vif.tlast[beam];
      int index = building_beats[beam];
      beats_seen[beam]++;

      // Start a block on its first beat
      if (index == 0) begin
        building[beam].tag   = user.time_at;
        building[beam].epoch = user.epoch;
        building[beam].trans = user.trans;
        building[beam].disc  = user.disc;
        if (user.time_at[3:0] != 0)
          dln_report::error(
              $sformatf(
              "beam %0d block starts at time %0d, not a multiple of 16", beam, user.time_at));
      end else begin
        if (user.time_at != building[beam].tag + index)
          dln_report::error($sformatf(
                            "beam %0d beat %0d of block %0d has time %0d",
                            beam,
                            index,
                            building[beam].tag,
                            user.time_at
                            ));
        if (user.epoch != building[beam].epoch || user.trans != building[beam].trans ||
            user.disc != building[beam].disc)
          dln_report::error(
              $sformatf(
              "beam %0d block %0d changes EPOCH, TRANS or DISC inside", beam, building[beam].tag));
      end
      building[beam].data[index] = data;
      building[beam].present_cycle[index] = waiting_since[beam];
      building[beam].accept_cycle[index] = cycle;

      // Close the block on tlast
      if (last != (index == BLOCK_LEN - 1))
        dln_report::error(
            $sformatf(
            "beam %0d tlast=%0b on beat %0d of block %0d", beam, last, index, building[beam].tag));
      if (last || index == BLOCK_LEN - 1) begin
        blocks[beam].push_back(building[beam]);
        building_beats[beam] = 0;
      end else begin
        building_beats[beam] = index + 1;
      end
    endfunction
  endclass

endpackage
