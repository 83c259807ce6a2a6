// Whole register map of a build: reset values, access rules, holes

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_RC,
  ACCESS_W1C,
  ACCESS_REQUEST
} ctl_access_e;

typedef struct {
  bit [11:0] addr;
  string name;
  ctl_access_e access;
  bit [31:0] reset_value;
  bit [31:0] writable;
} ctl_reg_t;

virtual class ctl_map extends adp_base;
  localparam bit [11:0] REG_LANE_MARK_PERIOD = 12'h058;
  localparam bit [11:0] REG_AUX_CHANGED = 12'h05C;
  localparam bit [11:0] REG_POWER_FRAMES = 12'h0A8;
  localparam bit [11:0] REG_POWER_TAG = 12'h0AC;
  localparam bit [11:0] REG_POWER_MAIN = 12'h1A0;
  localparam bit [11:0] REG_POWER_CANC = 12'h1A4;
  localparam bit [11:0] REG_MISSED_MARKS = 12'h400;
  localparam int unsigned IRQ_BITS = 11;

  ctl_reg_t regs[$];
  int reg_index[bit [11:0]];
  longint access_cycles = -1;

  local function void add(bit [11:0] addr, string name, ctl_access_e access,
                          bit [31:0] reset_value = 0, bit [31:0] writable = 0);
    ctl_reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.access = access;
    entry.reset_value = reset_value;
    entry.writable = writable;
    reg_index[addr] = regs.size();
    regs.push_back(entry);
  endfunction

  function bit [31:0] elem_bits();
    return (env.n_elem == 32) ? 32'hFFFF_FFFF : ((32'd1 << env.n_elem) - 1);
  endfunction

  function bit [31:0] aux_bits();
    return (32'd1 << env.n_aux) - 1;
  endfunction

  // The map as the specification lists it, for this build
  function void build_map();
    bit [31:0] adapt_bits = 32'h0000_0FF1 | (aux_bits() << ADAPT_AUX_LSB);
    regs.delete();
    reg_index.delete();
    add(REG_ID, "ID", ACCESS_RO, ID_VALUE);
    add(REG_BUILD, "BUILD", ACCESS_RO, {8'd32, 8'(env.n_aux), 8'(env.n_user), 8'(env.n_elem)});
    add(REG_STATUS, "STATUS", ACCESS_RO, 32'h1);
    add(REG_LANE_EN, "LANE_EN", ACCESS_RW, elem_bits(), elem_bits());
    add(REG_SYNC_TIME_LO, "SYNC_TIME_LO", ACCESS_RW, 0, 32'hFFFF_FFF0);
    add(REG_SYNC_TIME_HI, "SYNC_TIME_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
    add(REG_LINK_DROP_CYCLES, "LINK_DROP_CYCLES", ACCESS_RW, 64, 32'h0000_FFFF);
    add(REG_TIME_LO, "TIME_LO", ACCESS_RO);
    add(REG_TIME_HI, "TIME_HI", ACCESS_RO);
    add(REG_COMMIT_TIME_LO, "COMMIT_TIME_LO", ACCESS_RW, 0, 32'hFFFF_FFFF);
    add(REG_COMMIT_TIME_HI, "COMMIT_TIME_HI", ACCESS_RW, 0, 32'hFFFF_FFFF);
    add(REG_COMMIT, "COMMIT", ACCESS_REQUEST);
    add(REG_CANCEL, "CANCEL", ACCESS_REQUEST);
    add(REG_COMMIT_STATUS, "COMMIT_STATUS", ACCESS_RO);
    add(REG_PENDING, "PENDING", ACCESS_RO);
    add(REG_AXI_OPEN, "AXI_OPEN", ACCESS_RO);
    add(REG_EPOCH_USER, "EPOCH_USER", ACCESS_RO);
    add(REG_EPOCH_OTHER, "EPOCH_OTHER", ACCESS_RO);
    add(REG_MASK_SHADOW, "MASK_SHADOW", ACCESS_RW, 0, elem_bits());
    add(REG_MASK_ACTIVE, "MASK_ACTIVE", ACCESS_RO);
    add(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_W1C);
    add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 0, (32'd1 << IRQ_BITS) - 1);
    add(REG_LANE_MARK_PERIOD, "LANE_MARK_PERIOD", ACCESS_RW, 0, 32'h0000_FFFF);
    add(REG_AUX_CHANGED, "AUX_CHANGED", ACCESS_RW, aux_bits(), aux_bits());
    for (int b = 0; b < env.n_user; b++)
      add(REG_ADAPT_CTRL + 12'(4 * b), $sformatf("ADAPT_CTRL[%0d]", b), ACCESS_RW, 0, adapt_bits);
    add(REG_DELTA, "DELTA", ACCESS_RW, DELTA_RESET, 32'h03FF_FFFF);
    add(REG_R_FLOOR, "R_FLOOR", ACCESS_RW, R_FLOOR_RESET, 32'h03FF_FFFF);
    add(REG_POWER_FRAMES, "POWER_FRAMES", ACCESS_RW, 10, 32'h0000_000F);
    add(REG_POWER_TAG, "POWER_TAG", ACCESS_RO);
    for (int u = 0; u < env.n_user; u++)
      add(REG_SOLVER_STATUS + 12'(4 * u), $sformatf("SOLVER_STATUS[%0d]", u), ACCESS_RO);
    for (int b = 0; b < env.n_user + env.n_aux; b++)
      add(REG_COMB_SAT + 12'(4 * b), $sformatf("COMB_SAT[%0d]", b), ACCESS_RC);
    for (int u = 0; u < env.n_user; u++) begin
      add(REG_CANC_SAT + 12'(4 * u), $sformatf("CANC_SAT[%0d]", u), ACCESS_RC);
      add(REG_OUT_DROP + 12'(4 * u), $sformatf("OUT_DROP[%0d]", u), ACCESS_RC);
      add(REG_SKIPS + 12'(4 * u), $sformatf("SKIPS[%0d]", u), ACCESS_RC);
      add(REG_FAULTS + 12'(4 * u), $sformatf("FAULTS[%0d]", u), ACCESS_RC);
      add(REG_HELD + 12'(4 * u), $sformatf("HELD[%0d]", u), ACCESS_RC);
      add(REG_POSTS + 12'(4 * u), $sformatf("POSTS[%0d]", u), ACCESS_RC);
      add(REG_POWER_MAIN + 12'(8 * u), $sformatf("POWER_MAIN[%0d]", u), ACCESS_RO);
      add(REG_POWER_CANC + 12'(8 * u), $sformatf("POWER_CANC[%0d]", u), ACCESS_RO);
    end
    for (int e = 0; e < env.n_elem; e++) begin
      add(env.lane_reg(REG_GAPS, e), $sformatf("GAPS[%0d]", e), ACCESS_RC);
      add(env.lane_reg(REG_UNDERRUNS, e), $sformatf("UNDERRUNS[%0d]", e), ACCESS_RC);
      add(env.lane_reg(REG_OVERRUNS, e), $sformatf("OVERRUNS[%0d]", e), ACCESS_RC);
      add(env.lane_reg(REG_LINK_DROPS, e), $sformatf("LINK_DROPS[%0d]", e), ACCESS_RC);
      add(REG_MISSED_MARKS + 12'(4 * e), $sformatf("MISSED_MARKS[%0d]", e), ACCESS_RC);
    end
  endfunction

  function bit mapped(bit [11:0] addr);
    return reg_index.exists(addr);
  endfunction

  // One access, checking PSLVERR and that it took the expected number of cycles
  task timed_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                    output bit slverr, input int extra_cycles = 0);
    longint cycles;
    env.apb.access(write, addr, wdata, rdata, slverr);
    cycles = longint'(env.apb.done_cycle) - longint'(env.apb.setup_cycle);
    if (access_cycles < 0 && extra_cycles == 0) access_cycles = cycles;
    if (access_cycles >= 0)
      dln_report::check_eq(cycles, access_cycles + extra_cycles, $sformatf(
                           "cycles of the APB %s of 0x%03h", write ? "write" : "read", addr));
  endtask

  // Every register of the build at its reset value, without PSLVERR or wait states
  task check_map_reset(string when);
    bit [31:0] value;
    bit slverr;
    if (regs.size() == 0) build_map();
    dln_report::note($sformatf("%s: %0d registers at their reset values", when, regs.size()));
    foreach (regs[i]) begin
      timed_access(0, regs[i].addr, 0, value, slverr);
      dln_report::check_eq(slverr, 0, $sformatf("%s: PSLVERR of a read of %s", when, regs[i].name
                           ));
      // Every problem skips its snapshot of an invalid frame, so SKIPS counts from the first round
      if (regs[i].name.substr(0, 4) == "SKIPS") continue;
      dln_report::check_eq(value, regs[i].reset_value, $sformatf("%s: %s", when, regs[i].name));
    end
    void'(dln_report::check(env.sys.irq === 1'b0, {when, ": irq_o low"}));
  endtask

  // Every word address outside the map reads zero and errs, and writes change nothing
  task check_holes(string when);
    bit [31:0] value;
    bit slverr;
    int holes = 0;
    if (regs.size() == 0) build_map();
    for (int word = 0; word < 1024; word++) begin
      bit [11:0] addr = 12'(4 * word);
      if (mapped(addr)) continue;
      holes++;
      timed_access(1, addr, 32'hFFFF_FFFF, value, slverr);
      dln_report::check_eq(slverr, 1, $sformatf("%s: PSLVERR of a write to hole 0x%03h", when, addr
                           ));
      timed_access(0, addr, 0, value, slverr);
      dln_report::check_eq(slverr, 1, $sformatf("%s: PSLVERR of a read of hole 0x%03h", when, addr
                           ));
      dln_report::check_eq(value, 0, $sformatf("%s: read of hole 0x%03h", when, addr));
    end
    dln_report::note($sformatf("%s: %0d word addresses outside the map", when, holes));
    dln_report::measure("regs_holes", real'(holes));
  endtask

  // Misaligned addresses of mapped registers count as unmapped
  task check_misaligned(string when);
    bit [11:0] targets[$] = '{REG_IRQ_ENABLE, REG_MASK_SHADOW, REG_LINK_DROP_CYCLES, REG_ID};
    bit [31:0] value;
    bit slverr;
    foreach (targets[i]) begin
      for (int offset = 1; offset < 4; offset++) begin
        bit [11:0] addr = targets[i] + 12'(offset);
        env.apb.write(addr, 32'h0000_00FF, slverr);
        dln_report::check_eq(slverr, 1, $sformatf("%s: PSLVERR of a write to 0x%03h", when, addr));
        env.apb.read(addr, value, slverr);
        dln_report::check_eq(slverr, 1, $sformatf("%s: PSLVERR of a read of 0x%03h", when, addr));
        dln_report::check_eq(value, 0, $sformatf("%s: read of 0x%03h", when, addr));
      end
    end
  endtask
endclass
