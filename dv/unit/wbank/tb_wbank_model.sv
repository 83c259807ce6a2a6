// Reference model of the firmware ports

module tb_wbank_model
  import dln_pkg::*;
  import dln_wbank_pkg::*;
  import dln_qrd_pkg::*;
#(
    parameter  int unsigned N_ELEM = 32,
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    parameter  string       NAME   = "large",
    localparam int unsigned N_BEAM = N_USER + N_AUX
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pslverr,

    input logic [  AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic [           2:0] awsize,
    input logic [           1:0] awburst,
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  AXI_ID_W-1:0] bid,
    input logic [           1:0] bresp,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  AXI_ID_W-1:0] arid,
    input logic [           7:0] arlen,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  AXI_ID_W-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,

    input logic irq,

    input dln_timebase_t              time_base,
    input logic                       sync_event,
    input logic                       release_event,
    input logic                       aligning,
    input logic                       cal_sel,
    input logic                       cal_applied,
    input logic                       mask_applied,
    input logic          [N_ELEM-1:0] mask_active,
    input logic          [N_ELEM-1:0] ev_gap,
    input logic          [N_ELEM-1:0] ev_underrun,
    input logic          [N_ELEM-1:0] ev_overrun,
    input logic          [N_ELEM-1:0] ev_link_drop,
    input logic          [N_BEAM-1:0] ev_comb_sat,
    input logic          [N_USER-1:0] ev_canc_sat,
    input logic          [N_USER-1:0] ev_out_drop,
    input logic          [N_USER-1:0] ev_skip,
    input dln_qrd_stat_t [N_USER-1:0] solver_stat,
    input logic          [  N_USER:0] comb_bank,
    input logic          [  N_USER:0] comb_applied,

    input logic        [TIME_W-1:0]             dut_sync_time,
    input logic        [N_ELEM-1:0]             dut_lane_en,
    input logic        [      15:0]             dut_link_drop_cycles,
    input dln_wgt_t    [       1:0][N_ELEM-1:0] dut_cal,
    input dln_pend_t                            dut_pend_cal,
    input dln_pend_t                            dut_pend_mask,
    input logic        [N_ELEM-1:0]             dut_mask_next,
    input dln_pend_t   [  N_USER:0]             dut_comb_pend,
    input logic        [ N_AUX-1:0]             dut_aux_changed,
    input dln_change_t                          dut_change,
    input logic        [N_USER-1:0]             dut_bypass,

    input logic [N_USER-1:0][             3:0] dut_snap_input_shift,
    input logic [N_USER-1:0][       N_AUX-1:0] dut_snap_aux_sel,
    input logic [N_USER-1:0]                   dut_snap_reset,
    input logic [N_USER-1:0][QRD_LAMBDA_W-1:0] dut_qrd_lambda_shift,
    input logic [      25:0]                   dut_qrd_delta,
    input logic [      25:0]                   dut_qrd_r_floor,

    input logic [N_USER-1:0][31:0] power_main,
    input logic [N_USER-1:0][31:0] power_canc,
    input logic [      31:0]       power_tag,
    input logic [       3:0]       dut_power_frames,
    input logic                    dut_power_restart
);

  localparam logic [10:0] USER_BITS = 11'((1 << N_USER) - 1);
  localparam logic [10:0] TARGET_BITS = USER_BITS | 11'h700;
  localparam int unsigned BIT_AUX = 8;
  localparam int unsigned BIT_CAL = 9;
  localparam int unsigned BIT_MASK = 10;
  localparam int unsigned N_IRQ_BITS = 11;
  localparam logic [31:0] ADAPT_FIELDS = 32'h0000_0FF1 | (32'((1 << N_AUX) - 1) << 16);

  typedef struct {
    logic [10:0]       targets;
    logic [10:0]       waiting;
    logic [63:0]       time_at;
    logic [3:0]        gen;
    logic [7:0]        epoch;
    bit                reached;
    logic [N_ELEM-1:0] mask;
    logic [N_AUX-1:0]  aux_changed;
  } entry_t;

  // Specification state
  entry_t                           entries                 [     $];
  logic            [          10:0] open_targets;
  logic            [           7:0] epoch                   [    11];
  logic            [    N_ELEM-1:0] lane_en;
  logic            [          63:0] sync_time;
  logic            [          15:0] link_drop;
  logic            [          15:0] mark_period;
  logic            [          31:0] time_hi;
  logic            [          63:0] commit_time;
  logic            [          31:0] commit_word;
  logic            [          31:0] cancel_word;
  logic            [           3:0] commit_code;
  logic            [           3:0] cancel_code;
  logic            [           3:0] sync_code;
  logic            [    N_ELEM-1:0] mask_shadow;
  logic            [     N_AUX-1:0] aux_changed;
  dln_change_t                      change_due;
  logic            [N_IRQ_BITS-1:0] irq_status;
  logic            [N_IRQ_BITS-1:0] irq_enable;
  logic            [          31:0] adapt                   [N_USER];
  logic            [          25:0] delta;
  logic            [          25:0] r_floor;
  logic            [           3:0] power_frames;
  logic            [    N_USER-1:0] reset_due;
  longint unsigned                  lane_count              [N_ELEM] [     4];
  longint unsigned                  comb_sat_count          [N_BEAM];
  longint unsigned                  canc_sat_count          [N_USER];
  longint unsigned                  out_drop_count          [N_USER];
  longint unsigned                  skips_count             [N_USER];
  longint unsigned                  faults_count            [N_USER];
  longint unsigned                  held_count              [N_USER];
  longint unsigned                  posts_count             [N_USER];
  bit              [          31:0] table_word              [    ];
  logic            [          31:0] cal_word                [     2] [N_ELEM];

  // Write burst in flight
  bit                               aw_active;
  logic            [AXI_ADDR_W-1:0] aw_addr;
  logic            [           7:0] aw_len;
  logic            [           2:0] aw_size;
  logic            [           1:0] aw_burst;
  logic            [  AXI_ID_W-1:0] aw_id;
  logic            [          10:0] aw_target;
  bit                               aw_pending_hit;
  bit                               aw_strobe_bad;
  int unsigned                      aw_beats;
  logic            [AXI_DATA_W-1:0] aw_data                 [     $];
  logic            [           1:0] aw_resp;
  bit                               aw_resp_known;

  // Read burst in flight
  bit                               ar_active;
  int unsigned                      ar_left;
  logic            [  AXI_ID_W-1:0] ar_id;

  // Results seen, for the tests to inspect
  int unsigned                      errors;
  int unsigned                      commit_codes            [    16];
  int unsigned                      cancel_codes            [    16];
  int unsigned                      burst_resps             [     4];
  int unsigned                      sync_cancels;
  int unsigned                      bursts_written;
  int unsigned                      cov_commit_meets_aw;
  int unsigned                      cov_commit_meets_sync;
  int unsigned                      cov_commit_meets_apply;
  int unsigned                      cov_cancel_at_t;
  int unsigned                      cov_release_meets_apply;
  int unsigned                      cov_lead_exact;
  int unsigned                      cov_lead_short;
  int unsigned                      cov_read_meets_event;
  int unsigned                      cov_clear_meets_event;
  int unsigned                      adapt_resets;
  int unsigned                      cov_change_pulses;
  int unsigned                      cov_aux_partial;
  logic            [           3:0] last_commit_code;
  logic            [           3:0] last_cancel_code;
  logic            [          31:0] last_read;
  logic            [           1:0] last_bresp;
  logic            [N_IRQ_BITS-1:0] irq_cleared;
  logic            [N_IRQ_BITS-1:0] irq_events;

  function automatic void fail(input string what);
    errors++;
    $display("[%s] MODEL MISMATCH at %0t: %s", NAME, $time, what);
  endfunction

  // Reset values
  function automatic void reset_state();
    entries.delete();
    open_targets   = '0;
    epoch          = '{default: '0};
    lane_en        = '1;
    sync_time      = '0;
    link_drop      = 16'd64;
    mark_period    = '0;
    time_hi        = '0;
    commit_time    = '0;
    commit_word    = '0;
    cancel_word    = '0;
    commit_code    = '0;
    cancel_code    = '0;
    sync_code      = '0;
    mask_shadow    = '0;
    aux_changed    = '1;
    change_due     = '0;
    irq_status     = '0;
    irq_enable     = '0;
    adapt          = '{default: '0};
    delta          = 26'h400;
    r_floor        = 26'h800;
    power_frames   = 4'd10;
    reset_due      = '0;
    skips_count    = '{default: 0};
    faults_count   = '{default: 0};
    held_count     = '{default: 0};
    posts_count    = '{default: 0};
    lane_count     = '{default: 0};
    comb_sat_count = '{default: 0};
    canc_sat_count = '{default: 0};
    out_drop_count = '{default: 0};
    table_word     = new[N_BEAM * 2 * N_SUB * MAX_ELEM];
    cal_word       = '{default: 32'h0000_4000};
    aw_active      = 0;
    ar_active      = 0;
  endfunction

  // Nothing is checked before the first reset
  bit reset_seen;

  initial begin
    errors     = 0;
    reset_seen = 0;
    reset_state();
  end

  // Table words in one flat array: beam, bank, subband, element
  function automatic int unsigned table_index(input int unsigned beam, input int unsigned bank,
                                              input int unsigned subband, input int unsigned elem);
    return ((beam * 2 + bank) * N_SUB + subband) * MAX_ELEM + elem;
  endfunction

  function automatic logic [31:0] table_at(input int unsigned beam, input int unsigned bank,
                                           input int unsigned subband, input int unsigned elem);
    return table_word[table_index(beam, bank, subband, elem)];
  endfunction

  function automatic logic [10:0] pending_targets();
    logic [10:0] result = '0;
    foreach (entries[i]) result |= entries[i].targets;
    return result;
  endfunction

  function automatic logic [31:0] sat_count(input longint unsigned value);
    return (value > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : value[31:0];
  endfunction

  function automatic bit running_now();
    return time_base.running && !sync_event;
  endfunction

  function automatic bit reached_now(input entry_t entry);
    return entry.reached ||
           ((time_base.running || sync_event) && (entry.gen == time_base.gen) &&
            (time_base.now >= entry.time_at));
  endfunction

  // Register decode: returns 1 and the value if the address is in the map
  function automatic bit read_reg(input logic [11:0] addr, output logic [31:0] value);
    int unsigned index;
    value = '0;
    if (addr[1:0] != 0) return 0;
    case (addr)
      12'h000: value = 32'h444C_4E10;
      12'h004: value = {8'd32, 8'(N_AUX), 8'(N_USER), 8'(N_ELEM)};
      12'h008: value = {24'd0, time_base.gen, 1'b0, time_base.running, aligning, 1'b1};
      12'h00C: value = 32'(lane_en);
      12'h010: value = sync_time[31:0];
      12'h014: value = sync_time[63:32];
      12'h018: value = 32'(link_drop);
      12'h01C: value = time_base.now[31:0];
      12'h020: value = time_hi;
      12'h024: value = commit_time[31:0];
      12'h028: value = commit_time[63:32];
      12'h02C: value = commit_word;
      12'h030: value = cancel_word;
      12'h034: value = {20'd0, sync_code, cancel_code, commit_code};
      12'h038: value = 32'(pending_targets());
      12'h03C: value = 32'(open_targets);
      12'h040: for (int u = 0; u < N_USER; u++) value[8*u+:8] = epoch[u];
      12'h044: value = {8'd0, epoch[BIT_MASK], epoch[BIT_CAL], epoch[BIT_AUX]};
      12'h048: value = 32'(mask_shadow);
      12'h04C: value = 32'(mask_active);
      12'h05C: value = 32'(aux_changed);
      12'h050: value = 32'(irq_status);
      12'h054: value = 32'(irq_enable);
      12'h058: value = 32'(mark_period);
      12'h0A0: value = 32'(delta);
      12'h0A4: value = 32'(r_floor);
      12'h0A8: value = 32'(power_frames);
      12'h0AC: value = power_tag;
      default: begin
        if (addr >= 12'h1A0 && addr < 12'h1A0 + 8 * N_USER) begin
          value = addr[2] ? power_canc[(addr-12'h1A0)/8] : power_main[(addr-12'h1A0)/8];
        end else if (addr >= 12'h080 && addr < 12'h080 + 4 * N_USER) begin
          value = adapt[(addr-12'h080)/4];
        end else if (addr >= 12'h0B0 && addr < 12'h0B0 + 4 * N_USER) begin
          value = {30'd0, solver_stat[(addr-12'h0B0)/4].waiting,
                   solver_stat[(addr-12'h0B0)/4].fault};
        end else if (addr >= 12'h160 && addr < 12'h160 + 4 * N_USER) begin
          value = sat_count(skips_count[(addr-12'h160)/4]);
        end else if (addr >= 12'h170 && addr < 12'h170 + 4 * N_USER) begin
          value = sat_count(faults_count[(addr-12'h170)/4]);
        end else if (addr >= 12'h180 && addr < 12'h180 + 4 * N_USER) begin
          value = sat_count(held_count[(addr-12'h180)/4]);
        end else if (addr >= 12'h190 && addr < 12'h190 + 4 * N_USER) begin
          value = sat_count(posts_count[(addr-12'h190)/4]);
        end else if (addr >= 12'h100 && addr < 12'h100 + 4 * N_BEAM) begin
          value = sat_count(comb_sat_count[(addr-12'h100)/4]);
        end else if (addr >= 12'h140 && addr < 12'h140 + 4 * N_USER) begin
          value = sat_count(canc_sat_count[(addr-12'h140)/4]);
        end else if (addr >= 12'h150 && addr < 12'h150 + 4 * N_USER) begin
          value = sat_count(out_drop_count[(addr-12'h150)/4]);
        end else if (addr >= 12'h200 && addr < 12'h200 + 16 * N_ELEM) begin
          index = (addr - 12'h200) / 16;
          value = sat_count(lane_count[index][(addr/4)%4]);
        end else begin
          return 0;
        end
      end
    endcase
    return 1;
  endfunction

  // Clear a counter after a read; the event of the same cycle is counted afterwards
  function automatic void clear_on_read(input logic [11:0] addr);
    int unsigned index;
    bit          has_event = 0;
    if (addr >= 12'h100 && addr < 12'h100 + 4 * N_BEAM) begin
      index = (addr - 12'h100) / 4;
      comb_sat_count[index] = 0;
      has_event = ev_comb_sat[index];
    end else if (addr >= 12'h140 && addr < 12'h140 + 4 * N_USER) begin
      index = (addr - 12'h140) / 4;
      canc_sat_count[index] = 0;
      has_event = ev_canc_sat[index];
    end else if (addr >= 12'h150 && addr < 12'h150 + 4 * N_USER) begin
      index = (addr - 12'h150) / 4;
      out_drop_count[index] = 0;
      has_event = ev_out_drop[index];
    end else if (addr >= 12'h160 && addr < 12'h160 + 4 * N_USER) begin
      index = (addr - 12'h160) / 4;
      skips_count[index] = 0;
      has_event = ev_skip[index];
    end else if (addr >= 12'h170 && addr < 12'h170 + 4 * N_USER) begin
      index = (addr - 12'h170) / 4;
      faults_count[index] = 0;
      has_event = solver_stat[index].fault_event;
    end else if (addr >= 12'h180 && addr < 12'h180 + 4 * N_USER) begin
      index = (addr - 12'h180) / 4;
      held_count[index] = 0;
      has_event = solver_stat[index].held_event;
    end else if (addr >= 12'h190 && addr < 12'h190 + 4 * N_USER) begin
      index = (addr - 12'h190) / 4;
      posts_count[index] = 0;
      has_event = solver_stat[index].post_event;
    end else if (addr >= 12'h200 && addr < 12'h200 + 16 * N_ELEM) begin
      index = (addr - 12'h200) / 16;
      lane_count[index][(addr/4)%4] = 0;
      case ((addr / 4) % 4)
        0: has_event = ev_gap[index];
        1: has_event = ev_underrun[index];
        2: has_event = ev_overrun[index];
        default: has_event = ev_link_drop[index];
      endcase
    end
    if (has_event) cov_read_meets_event++;
  endfunction

  // Commit checks in the specified order
  function automatic logic [3:0] commit_check(input logic [10:0] targets, input logic [63:0] t);
    logic [64:0] limit;
    limit = {1'b0, time_base.now} + 65'd64;
    if (!running_now()) return 4'd6;
    if (targets == 0) return 4'd5;
    if (t[3:0] != 0) return 4'd1;
    if ({1'b0, t} < limit) return 4'd2;
    if ((targets & pending_targets()) != 0) return 4'd3;
    if ((targets & open_targets) != 0) return 4'd4;
    return 4'd0;
  endfunction

  // Target of a write address
  function automatic logic [10:0] target_of(input logic [AXI_ADDR_W-1:0] addr);
    int unsigned index = addr[14:12];
    if (addr < 17'h0_8000) return (index < N_USER) ? 11'(1 << index) : '0;
    if (addr < 17'h1_0000) return (index < N_AUX) ? 11'(1 << BIT_AUX) : '0;
    if (addr < 17'h1_1000) return 11'(1 << BIT_CAL);
    return '0;
  endfunction

  function automatic bit byte_present(input longint unsigned addr);
    if (addr < 4096 * N_USER) return 1;
    if (addr >= 32'h8000 && addr < 32'h8000 + 4096 * N_AUX) return 1;
    if (addr >= 32'h10000 && addr < 32'h11000) return 1;
    return 0;
  endfunction

  // First and last byte that a write burst addresses, by its type
  function automatic void burst_bytes(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      output longint unsigned first, output longint unsigned last);
    longint unsigned beats = longint'(len) + 1;
    longint unsigned transfer = longint'(1) << size;
    longint unsigned aligned = (longint'(addr) / transfer) * transfer;
    longint unsigned window = beats * transfer;
    first = addr;
    if (burst == 2'b00) begin
      last = aligned + transfer - 1;
    end else if (burst == 2'b10 && (beats == 2 || beats == 4 || beats == 8 || beats == 16)) begin
      first = (longint'(addr) / window) * window;
      last  = first + window - 1;
    end else begin
      last = aligned + window - 1;
    end
  endfunction

  // Response that the address and form of a burst earn, before commits and strobes
  function automatic logic [1:0] burst_decode(input logic [AXI_ADDR_W-1:0] addr,
                                              input logic [7:0] len, input logic [2:0] size,
                                              input logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    burst_bytes(addr, len, size, burst, first, last);
    for (longint unsigned a = first; a <= last; a++) begin
      if (!byte_present(a)) return AXI_RESP_DECERR;
    end
    if (burst != 2'b01 || size != 3'd4 || addr[3:0] != 0) return AXI_RESP_SLVERR;
    if ((first >> 12) != (last >> 12)) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  // Response of the burst in flight once its last beat is in
  function automatic logic [1:0] burst_response();
    logic [1:0] decoded = burst_decode(aw_addr, aw_len, aw_size, aw_burst);
    if (decoded != AXI_RESP_OKAY) return decoded;
    if (aw_pending_hit) return AXI_RESP_SLVERR;
    if (aw_strobe_bad) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  // Write an accepted burst into the shadow bank of its target
  function automatic void burst_write();
    int unsigned offset;
    int unsigned word;
    int unsigned beam;
    int unsigned bank;
    bit          is_cal = aw_addr >= 17'h1_0000;
    beam = aw_addr[14:12];
    if (aw_addr >= 17'h0_8000 && !is_cal) beam = N_USER + beam;
    if (is_cal) begin
      bank = !cal_sel;
    end else begin
      bank = !comb_bank[(beam<N_USER)?beam : N_USER];
    end
    for (int unsigned j = 0; j < aw_data.size(); j++) begin
      for (int unsigned i = 0; i < 4; i++) begin
        offset = int'(aw_addr[11:0]) + 16 * j + 4 * i;
        word   = offset / 4;
        if (is_cal) begin
          if (word < N_ELEM) cal_word[bank][word] = aw_data[j][32*i+:32];
        end else if (word % 32 < N_ELEM) begin
          table_word[table_index(beam, bank, word/32, word%32)] = aw_data[j][32*i+:32];
        end
      end
    end
    bursts_written++;
  endfunction

  // Compare one pending view with the model
  function automatic void check_pend(input dln_pend_t pend, input int unsigned bit_index,
                                     input string what);
    bit found = 0;
    foreach (entries[i]) begin
      if (entries[i].waiting[bit_index]) begin
        found = 1;
        if (pend.valid !== 1'b1 || pend.time_at != entries[i].time_at ||
            pend.gen != entries[i].gen || pend.epoch != entries[i].epoch) begin
          fail($sformatf(
               "%s pend {%0b T=%0d gen=%0d ep=%0d} expected {%0b T=%0d gen=%0d ep=%0d}",
               what,
               pend.valid,
               pend.time_at,
               pend.gen,
               pend.epoch,
               1'b1,
               entries[i].time_at,
               entries[i].gen,
               entries[i].epoch
               ));
        end
        if (bit_index == BIT_MASK && dut_mask_next != entries[i].mask) begin
          fail($sformatf("mask copy %h expected %h", dut_mask_next, entries[i].mask));
        end
      end
    end
    if (!found && pend.valid) fail($sformatf("%s pend valid with nothing pending", what));
  endfunction

  // The auxiliary change mask of the entry waiting on the set, zero without one
  function automatic void check_aux_changed();
    logic [N_AUX-1:0] expected = '0;
    foreach (entries[i]) begin
      if (entries[i].waiting[BIT_AUX]) expected = entries[i].aux_changed;
    end
    if (dut_aux_changed !== expected) begin
      fail($sformatf("auxiliary change mask %b expected %b", dut_aux_changed, expected));
    end
  endfunction

  // Outputs that follow the model state
  function automatic void check_outputs();
    for (int u = 0; u < N_USER; u++) check_pend(dut_comb_pend[u], u, $sformatf("user %0d", u));
    check_pend(dut_comb_pend[N_USER], BIT_AUX, "aux");
    check_pend(dut_pend_cal, BIT_CAL, "cal");
    check_pend(dut_pend_mask, BIT_MASK, "mask");
    check_aux_changed();
    if (dut_change.valid !== change_due.valid ||
        (change_due.valid && (dut_change.time_at !== change_due.time_at ||
                              dut_change.gen !== change_due.gen))) begin
      fail($sformatf(
           "calibration or mask switch report {%0b T=%0d gen=%0d} expected {%0b T=%0d gen=%0d}",
           dut_change.valid,
           dut_change.time_at,
           dut_change.gen,
           change_due.valid,
           change_due.time_at,
           change_due.gen
           ));
    end
    if (irq !== |(irq_status & irq_enable)) fail($sformatf("irq_o %b", irq));
    if (dut_sync_time !== sync_time) fail("sync time output");
    if (dut_lane_en !== lane_en) fail("lane enable output");
    if (dut_link_drop_cycles !== link_drop) fail("link drop output");
    if (dut_power_frames !== power_frames) fail("power frames output");
    if (dut_power_restart !== (psel && penable && pready && pwrite && paddr == 12'h0A8)) begin
      fail($sformatf("power restart %b", dut_power_restart));
    end
    for (int u = 0; u < N_USER; u++) begin
      if (dut_bypass[u] !== !adapt[u][0]) fail($sformatf("bypass %0d", u));
      if (dut_snap_aux_sel[u] !== adapt[u][16+:N_AUX]) fail($sformatf("snapshot aux sel %0d", u));
      if (dut_snap_input_shift[u] !== adapt[u][11:8]) fail($sformatf("input shift %0d", u));
      if (dut_qrd_lambda_shift[u] !== adapt[u][7:4]) fail($sformatf("lambda shift %0d", u));
    end
    if (dut_snap_reset !== reset_due) begin
      fail($sformatf("adapt reset pulse %b expected %b", dut_snap_reset, reset_due));
    end
    if (dut_qrd_delta !== delta) fail($sformatf("delta %h expected %h", dut_qrd_delta, delta));
    if (dut_qrd_r_floor !== r_floor) begin
      fail($sformatf("R_FLOOR output %h expected %h", dut_qrd_r_floor, r_floor));
    end
    if (!aw_active) begin
      for (int k = 0; k < 2; k++) begin
        for (int e = 0; e < N_ELEM; e++) begin
          if (dut_cal[k][e] !== cal_word[k][e]) begin
            fail($sformatf(
                 "cal bank %0d element %0d %h expected %h", k, e, dut_cal[k][e], cal_word[k][e]));
          end
        end
      end
    end
    if (aw_active && awready) fail("awready high while a burst is open");
    if (!aw_active && wready) fail("wready high with no burst open");
    if (ar_active && arready) fail("arready high while a read is answered");
  endfunction

  // APB transfer completing this cycle
  function automatic void apb_step(input logic [10:0] applied, output bit commit_accepted,
                                   output entry_t new_entry);
    logic [31:0] expected;
    bit          mapped;
    bit          expect_error;
    logic [10:0] targets;
    logic [ 3:0] code;
    commit_accepted = 0;
    new_entry = '{default: '0};
    mapped = read_reg(paddr, expected);
    if (!pwrite) begin
      last_read = prdata;
      if (prdata !== expected) begin
        fail($sformatf("read %03h = %08h expected %08h", paddr, prdata, expected));
      end
      if (pslverr !== !mapped) fail($sformatf("read %03h pslverr %b", paddr, pslverr));
      if (mapped) begin
        if (paddr == 12'h01C) time_hi = time_base.now[63:32];
        clear_on_read(paddr);
      end
      return;
    end
    expect_error = !mapped;
    targets = pwdata[10:0] & TARGET_BITS;
    case (paddr)
      12'h00C: lane_en = pwdata[N_ELEM-1:0];
      12'h010: sync_time[31:0] = {pwdata[31:4], 4'd0};
      12'h014: sync_time[63:32] = pwdata;
      12'h018: link_drop = pwdata[15:0];
      12'h058: mark_period = pwdata[15:0];
      12'h024: commit_time[31:0] = pwdata;
      12'h028: commit_time[63:32] = pwdata;
      12'h02C: begin
        commit_word = pwdata;
        code = commit_check(targets, commit_time);
        commit_code = code;
        last_commit_code = code;
        commit_codes[code]++;
        sync_code = 0;
        if (code == 2 && commit_time == time_base.now + 63) cov_lead_short++;
        if (code == 0 && commit_time == time_base.now + 64) cov_lead_exact++;
        if (code == 3 && (applied & targets) != 0) cov_commit_meets_apply++;
        if (sync_event) cov_commit_meets_sync++;
        if (code != 0) begin
          irq_status[IRQ_COMMIT_ERR] = 1;
          expect_error = 1;
        end else begin
          commit_accepted       = 1;
          new_entry.targets     = targets;
          new_entry.waiting     = targets;
          new_entry.time_at     = commit_time;
          new_entry.gen         = time_base.gen;
          new_entry.epoch       = pwdata[23:16];
          new_entry.reached     = 0;
          new_entry.mask        = mask_shadow;
          new_entry.aux_changed = aux_changed;
          if (targets[BIT_AUX] && aux_changed != '1) cov_aux_partial++;
        end
      end
      12'h030: begin
        bit named = 0;
        bit late = 0;
        cancel_word = pwdata;
        for (int i = entries.size() - 1; i >= 0; i--) begin
          if ((entries[i].targets & targets) != 0) begin
            named = 1;
            if (reached_now(entries[i])) begin
              late = 1;
              if (time_base.now == entries[i].time_at) cov_cancel_at_t++;
            end else begin
              entries.delete(i);
            end
          end
        end
        code = !named ? 4'd10 : late ? 4'd9 : 4'd8;
        cancel_code = code;
        last_cancel_code = code;
        cancel_codes[code]++;
        if (code != 8) begin
          irq_status[IRQ_CANCEL_ERR] = 1;
          expect_error = 1;
        end
      end
      12'h048: mask_shadow = pwdata[N_ELEM-1:0];
      12'h05C: aux_changed = pwdata[N_AUX-1:0];
      12'h050: begin
        irq_cleared = pwdata[N_IRQ_BITS-1:0];
        irq_status  = irq_status & ~pwdata[N_IRQ_BITS-1:0];
      end
      12'h054: irq_enable = pwdata[N_IRQ_BITS-1:0];
      12'h0A0: delta = pwdata[25:0];
      12'h0A4: r_floor = pwdata[25:0];
      12'h0A8: power_frames = pwdata[3:0];
      default: begin
        if (mapped && paddr >= 12'h080 && paddr < 12'h080 + 4 * N_USER) begin
          adapt[(paddr-12'h080)/4] = pwdata & ADAPT_FIELDS;
          if (pwdata[1]) begin
            reset_due[(paddr-12'h080)/4] = 1'b1;
            adapt_resets++;
          end
        end
      end
    endcase
    if (pslverr !== expect_error) begin
      fail($sformatf(
           "write %03h = %08h pslverr %b expected %b", paddr, pwdata, pslverr, expect_error));
    end
  endfunction

  // Per-cycle model, sampled between edges
  always @(negedge clk) begin
    logic   [10:0] applied;
    logic   [10:0] accepted_targets;
    logic   [10:0] cancelled;
    logic   [10:0] pending_before;
    bit            commit_accepted;
    entry_t        new_entry;
    bit            apb_done;
    bit            aw_fire;
    if (!rst_n) begin
      reset_state();
      reset_seen = 1;
    end else if (init_done && reset_seen) begin
      check_outputs();
      reset_due = '0;
      change_due = '0;

      applied = '0;
      for (int u = 0; u <= N_USER; u++) begin
        if (comb_applied[u]) applied[(u<N_USER)?u : BIT_AUX] = 1;
      end
      applied[BIT_CAL] = cal_applied;
      applied[BIT_MASK] = mask_applied;

      // Register access. A write address in the same cycle sees the
      // entries as they were before a cancel or an application.
      pending_before = pending_targets();
      commit_accepted = 0;
      irq_cleared = '0;
      apb_done = psel && penable && pready;
      if (apb_done) apb_step(applied, commit_accepted, new_entry);
      accepted_targets = commit_accepted ? new_entry.targets : '0;

      // Write address: a commit accepted in this cycle counts as pending
      aw_fire = awvalid && awready;
      if (aw_fire) begin
        if (aw_active) fail("second write address accepted while a burst is open");
        if (apb_done && pwrite && paddr == 12'h02C && (target_of(awaddr) & pwdata[10:0]) != 0) begin
          cov_commit_meets_aw++;
        end
        aw_active      = 1;
        aw_addr        = awaddr;
        aw_len         = awlen;
        aw_size        = awsize;
        aw_burst       = awburst;
        aw_id          = awid;
        aw_target      = target_of(awaddr);
        aw_pending_hit = (aw_target & (pending_before | accepted_targets)) != 0;
        aw_strobe_bad  = 0;
        aw_beats       = 0;
        aw_resp_known  = 0;
        aw_data.delete();
      end

      // Write beats; the last one decides the response
      if (wvalid && wready) begin
        if (!aw_active || aw_resp_known) begin
          fail("write beat accepted outside a burst");
        end else begin
          aw_data.push_back(wdata);
          if (wstrb != '1) aw_strobe_bad = 1;
          aw_beats++;
          if (aw_beats == aw_len + 1) begin
            aw_resp       = burst_response();
            aw_resp_known = 1;
            if (aw_resp != AXI_RESP_OKAY) irq_status[IRQ_AXI_ERR] = 1;
          end
        end
      end

      // Write response
      if (bvalid && bready) begin
        if (!aw_active || !aw_resp_known) begin
          fail("write response without a complete burst");
        end else begin
          last_bresp = bresp;
          burst_resps[bresp]++;
          if (bresp !== aw_resp || bid !== aw_id) begin
            fail($sformatf(
                 "bresp %0d bid %0d expected %0d %0d (addr %05h len %0d)",
                 bresp,
                 bid,
                 aw_resp,
                 aw_id,
                 aw_addr,
                 aw_len
                 ));
          end
          if (aw_resp == AXI_RESP_OKAY) burst_write();
          aw_active = 0;
        end
      end

      // Read bursts
      if (arvalid && arready) begin
        if (ar_active) fail("read address accepted during a read");
        ar_active = 1;
        ar_left   = arlen + 1;
        ar_id     = arid;
      end else if (rvalid && rready) begin
        if (!ar_active) begin
          fail("read beat without a read");
        end else begin
          ar_left--;
          if (rresp !== AXI_RESP_SLVERR || rdata !== '0 || rid !== ar_id ||
              rlast !== (ar_left == 0)) begin
            fail($sformatf(
                 "read beat resp %0d last %b id %0d, %0d beats left", rresp, rlast, rid, ar_left));
          end
          if (ar_left == 0) ar_active = 0;
        end
      end

      // Targets applied at the ingress and the beamformer
      for (int t = 0; t < 11; t++) begin
        if (applied[t]) begin
          bit found = 0;
          foreach (entries[i]) begin
            if (entries[i].waiting[t]) begin
              found = 1;
              entries[i].waiting[t] = 0;
              epoch[t] = entries[i].epoch;
              if ((t == BIT_CAL || t == BIT_MASK) && !change_due.valid) begin
                change_due = '{valid: 1'b1, gen: entries[i].gen, time_at: entries[i].time_at};
                cov_change_pulses++;
              end
            end
          end
          if (!found) fail($sformatf("target bit %0d applied with nothing pending", t));
        end
      end
      for (int i = entries.size() - 1; i >= 0; i--) begin
        if (entries[i].waiting == 0) entries.delete(i);
      end

      if (release_event && applied != 0) cov_release_meets_apply++;

      // Re-sync: at the pulse drop entries not yet at T; the others complete after the release
      cancelled = '0;
      for (int i = entries.size() - 1; i >= 0; i--) begin
        if (sync_event && !reached_now(entries[i])) begin
          cancelled |= entries[i].targets;
          entries.delete(i);
        end
      end
      if (cancelled != 0) begin
        sync_code = 4'd7;
        irq_status[IRQ_SYNC_CANCEL] = 1;
        sync_cancels++;
      end
      foreach (entries[i]) begin
        if (reached_now(entries[i])) entries[i].reached = 1;
      end

      // The new entry joins after this cycle's applications and cancellations
      if (commit_accepted) entries.push_back(new_entry);

      // Open targets change after this cycle's checks
      if (bvalid && bready) open_targets = '0;
      if (aw_fire) open_targets = aw_target;

      // Counters
      for (int e = 0; e < N_ELEM; e++) begin
        lane_count[e][0] += ev_gap[e];
        lane_count[e][1] += ev_underrun[e];
        lane_count[e][2] += ev_overrun[e];
        lane_count[e][3] += ev_link_drop[e];
      end
      for (int b = 0; b < N_BEAM; b++) comb_sat_count[b] += ev_comb_sat[b];
      for (int u = 0; u < N_USER; u++) begin
        canc_sat_count[u] += ev_canc_sat[u];
        out_drop_count[u] += ev_out_drop[u];
        skips_count[u] += ev_skip[u];
        faults_count[u] += solver_stat[u].fault_event;
        held_count[u] += solver_stat[u].held_event;
        posts_count[u] += solver_stat[u].post_event;
      end

      // Sticky status; an event in the clearing cycle leaves its bit set
      irq_events = '0;
      irq_events[IRQ_ALIGN_FAIL] = aligning && |ev_overrun;
      irq_events[IRQ_LINK_DROP] = |ev_link_drop;
      irq_events[IRQ_LANE_ERR] = |ev_underrun || (!aligning && |ev_overrun);
      irq_events[IRQ_COMB_SAT] = |ev_comb_sat;
      irq_events[IRQ_CANC_SAT] = |ev_canc_sat;
      irq_events[IRQ_OUT_DROP] = |ev_out_drop;
      for (int u = 0; u < N_USER; u++) begin
        if (solver_stat[u].fault_event) irq_events[IRQ_SOLVER_FAULT] = 1;
      end
      if ((irq_events & irq_cleared) != 0) cov_clear_meets_event++;
      irq_status |= irq_events;
    end
  end

endmodule
