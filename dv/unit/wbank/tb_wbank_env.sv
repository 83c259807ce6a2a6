// Weight bank test environment for one build

module tb_wbank_env
  import dln_pkg::*;
  import dln_wbank_pkg::*;
  import dln_qrd_pkg::*;
  import tb_wbank_pkg::*;
#(
    parameter  int unsigned        N_ELEM    = 32,
    parameter  int unsigned        N_USER    = 4,
    parameter  int unsigned        N_AUX     = 8,
    parameter  string              NAME      = "large",
    parameter  logic        [63:0] SYNC_TIME = 64'h0000_0001_FFFF_F800,
    parameter  int unsigned        SEED      = 1,
    localparam int unsigned        N_BEAM    = N_USER + N_AUX
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned COMB_LAT = 96;
  localparam logic [31:0] USER_BITS = 32'((1 << N_USER) - 1);
  localparam logic [31:0] BIT_AUX = 32'h100;
  localparam logic [31:0] BIT_CAL = 32'h200;
  localparam logic [31:0] BIT_MASK = 32'h400;
  localparam logic [31:0] ALL_TARGETS = USER_BITS | BIT_AUX | BIT_CAL | BIT_MASK;

  // Unit ports other than the firmware bus
  logic                                                         rst_n;
  logic                                                         irq;
  logic                                                         init_done;
  dln_timebase_t                                                time_base;
  logic          [    TIME_W-1:0]                               sync_time;
  logic          [    N_ELEM-1:0]                               lane_en;
  logic          [          15:0]                               link_drop_cycles;
  dln_wgt_t      [           1:0][      N_ELEM-1:0]             cal;
  dln_pend_t                                                    pend_cal;
  dln_pend_t                                                    pend_mask;
  logic          [    N_ELEM-1:0]                               mask_next;
  logic                                                         rd_en;
  logic          [    SLOT_W-1:0]                               rd_slot;
  logic          [      N_USER:0]                               rd_bank;
  dln_wgt_t      [    N_BEAM-1:0][      N_LANE-1:0][N_ELEM-1:0] weight;
  dln_pend_t     [      N_USER:0]                               comb_pend;
  logic          [     N_AUX-1:0]                               comb_aux_changed;
  dln_change_t                                                  snap_change;
  logic          [    N_USER-1:0]                               bypass;
  logic          [    N_USER-1:0][             3:0]             input_shift;
  logic          [    N_USER-1:0][       N_AUX-1:0]             snap_aux_sel;
  logic          [    N_USER-1:0]                               adapt_reset;
  logic          [    N_USER-1:0][QRD_LAMBDA_W-1:0]             lambda_shift;
  logic          [QRD_DIAG_W-1:0]                               delta;
  logic          [QRD_DIAG_W-1:0]                               r_floor;

  // Ingress model
  logic                                                         req_sync;
  logic                                                         req_release;
  logic                                                         ing_started_q;
  logic                                                         ing_running_q;
  logic                                                         ing_aligning_q;
  logic                                                         ing_sync_q;
  logic                                                         ing_release_q;
  logic          [     GEN_W-1:0]                               ing_gen_q;
  logic          [    TIME_W-1:0]                               ing_now_q;
  logic                                                         ing_cal_sel_q;
  logic                                                         ing_cal_applied_q;
  logic                                                         ing_mask_applied_q;
  logic          [    N_ELEM-1:0]                               ing_mask_active_q;

  // Beamformer model
  typedef struct packed {
    logic              started;
    logic [GEN_W-1:0]  gen;
    logic [TIME_W-1:0] now;
  } frame_t;

  frame_t                     comb_pipe_q         [COMB_LAT];
  logic          [  N_USER:0] comb_bank_q;
  logic          [  N_USER:0] comb_applied_q;
  logic          [SLOT_W-1:0] comb_slot_q;
  logic                       peek;
  logic                       peek_bank;
  logic          [SLOT_W-1:0] peek_slot;

  // Event sources
  int unsigned                event_rate;
  logic          [N_ELEM-1:0] ev_gap;
  logic          [N_ELEM-1:0] ev_underrun;
  logic          [N_ELEM-1:0] ev_overrun;
  logic          [N_ELEM-1:0] ev_link_drop;
  logic          [N_BEAM-1:0] ev_comb_sat;
  logic          [N_USER-1:0] ev_canc_sat;
  logic          [N_USER-1:0] ev_out_drop;
  logic          [N_USER-1:0] ev_skip;
  dln_qrd_stat_t [N_USER-1:0] ev_stat;

  // Power meter results, changed now and then
  logic          [N_USER-1:0][31:0] power_main;
  logic          [N_USER-1:0][31:0] power_canc;
  logic          [      31:0]       power_tag;
  logic          [       3:0]       power_frames;
  logic                             power_restart;
  logic          [N_ELEM-1:0] force_overrun;

  int unsigned                local_errors;
  int unsigned                seed;
  int unsigned                random_ops;
  bit                         table_check_request;
  int unsigned                table_mismatches;

  tb_wbank_bus bus (.clk(clk));
  tb_wbank_driver drv;

  dln_wbank #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX)
  ) u_dut (
      .clk_i                         (clk),
      .rst_ni                        (rst_n),
      .s_apb_psel                    (bus.psel),
      .s_apb_penable                 (bus.penable),
      .s_apb_pwrite                  (bus.pwrite),
      .s_apb_paddr                   (bus.paddr),
      .s_apb_pwdata                  (bus.pwdata),
      .s_apb_pstrb                   (bus.pstrb),
      .s_apb_pprot                   (bus.pprot),
      .s_apb_pready                  (bus.pready),
      .s_apb_prdata                  (bus.prdata),
      .s_apb_pslverr                 (bus.pslverr),
      .s_axi_awid                    (bus.awid),
      .s_axi_awaddr                  (bus.awaddr),
      .s_axi_awlen                   (bus.awlen),
      .s_axi_awsize                  (bus.awsize),
      .s_axi_awburst                 (bus.awburst),
      .s_axi_awvalid                 (bus.awvalid),
      .s_axi_awready                 (bus.awready),
      .s_axi_wdata                   (bus.wdata),
      .s_axi_wstrb                   (bus.wstrb),
      .s_axi_wlast                   (bus.wlast),
      .s_axi_wvalid                  (bus.wvalid),
      .s_axi_wready                  (bus.wready),
      .s_axi_bid                     (bus.bid),
      .s_axi_bresp                   (bus.bresp),
      .s_axi_bvalid                  (bus.bvalid),
      .s_axi_bready                  (bus.bready),
      .s_axi_arid                    (bus.arid),
      .s_axi_araddr                  (bus.araddr),
      .s_axi_arlen                   (bus.arlen),
      .s_axi_arsize                  (bus.arsize),
      .s_axi_arburst                 (bus.arburst),
      .s_axi_arvalid                 (bus.arvalid),
      .s_axi_arready                 (bus.arready),
      .s_axi_rid                     (bus.rid),
      .s_axi_rdata                   (bus.rdata),
      .s_axi_rresp                   (bus.rresp),
      .s_axi_rlast                   (bus.rlast),
      .s_axi_rvalid                  (bus.rvalid),
      .s_axi_rready                  (bus.rready),
      .irq_o                         (irq),
      .wbank_init_done               (init_done),
      .ingress_wbank_time            (time_base),
      .ingress_wbank_sync_event      (ing_sync_q),
      .ingress_wbank_aligning        (ing_aligning_q),
      .ingress_wbank_cal_sel         (ing_cal_sel_q),
      .ingress_wbank_cal_applied     (ing_cal_applied_q),
      .ingress_wbank_mask_applied    (ing_mask_applied_q),
      .ingress_wbank_mask_active     (ing_mask_active_q),
      .ingress_wbank_gap             (ev_gap),
      .ingress_wbank_underrun        (ev_underrun),
      .ingress_wbank_overrun         (ev_overrun),
      .ingress_wbank_link_drop       (ev_link_drop),
      .wbank_ingress_sync_time       (sync_time),
      .wbank_ingress_lane_en         (lane_en),
      .wbank_ingress_link_drop_cycles(link_drop_cycles),
      .wbank_ingress_cal             (cal),
      .wbank_ingress_pend_cal        (pend_cal),
      .wbank_ingress_pend_mask       (pend_mask),
      .wbank_ingress_mask_next       (mask_next),
      .comb_wbank_rd_en              (rd_en),
      .comb_wbank_rd_slot            (rd_slot),
      .comb_wbank_bank               (rd_bank),
      .wbank_comb_weight             (weight),
      .wbank_comb_pend               (comb_pend),
      .wbank_comb_aux_changed        (comb_aux_changed),
      .comb_wbank_applied            (comb_applied_q),
      .comb_wbank_sat                (ev_comb_sat),
      .wbank_canc_bypass             (bypass),
      .canc_wbank_sat                (ev_canc_sat),
      .wbank_snap_input_shift        (input_shift),
      .wbank_snap_aux_sel            (snap_aux_sel),
      .wbank_snap_reset              (adapt_reset),
      .wbank_snap_change             (snap_change),
      .snap_wbank_skip               (ev_skip),
      .wbank_qrd_lambda_shift        (lambda_shift),
      .wbank_qrd_delta               (delta),
      .wbank_qrd_r_floor             (r_floor),
      .qrd_wbank_stat                (ev_stat),
      .sfb_wbank_drop                (ev_out_drop),
      .wbank_power_frames            (power_frames),
      .wbank_power_restart           (power_restart),
      .power_wbank_main              (power_main),
      .power_wbank_canc              (power_canc),
      .power_wbank_tag               (power_tag)
  );

  tb_wbank_model #(
      .N_ELEM(N_ELEM),
      .N_USER(N_USER),
      .N_AUX (N_AUX),
      .NAME  (NAME)
  ) u_model (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .psel                (bus.psel),
      .penable             (bus.penable),
      .pwrite              (bus.pwrite),
      .paddr               (bus.paddr),
      .pwdata              (bus.pwdata),
      .pready              (bus.pready),
      .prdata              (bus.prdata),
      .pslverr             (bus.pslverr),
      .awid                (bus.awid),
      .awaddr              (bus.awaddr),
      .awlen               (bus.awlen),
      .awsize              (bus.awsize),
      .awburst             (bus.awburst),
      .awvalid             (bus.awvalid),
      .awready             (bus.awready),
      .wdata               (bus.wdata),
      .wstrb               (bus.wstrb),
      .wvalid              (bus.wvalid),
      .wready              (bus.wready),
      .bid                 (bus.bid),
      .bresp               (bus.bresp),
      .bvalid              (bus.bvalid),
      .bready              (bus.bready),
      .arid                (bus.arid),
      .arlen               (bus.arlen),
      .arvalid             (bus.arvalid),
      .arready             (bus.arready),
      .rid                 (bus.rid),
      .rdata               (bus.rdata),
      .rresp               (bus.rresp),
      .rlast               (bus.rlast),
      .rvalid              (bus.rvalid),
      .rready              (bus.rready),
      .irq                 (irq),
      .time_base           (time_base),
      .sync_event          (ing_sync_q),
      .release_event       (ing_release_q),
      .aligning            (ing_aligning_q),
      .cal_sel             (ing_cal_sel_q),
      .cal_applied         (ing_cal_applied_q),
      .mask_applied        (ing_mask_applied_q),
      .mask_active         (ing_mask_active_q),
      .ev_gap              (ev_gap),
      .ev_underrun         (ev_underrun),
      .ev_overrun          (ev_overrun),
      .ev_link_drop        (ev_link_drop),
      .ev_comb_sat         (ev_comb_sat),
      .ev_canc_sat         (ev_canc_sat),
      .ev_out_drop         (ev_out_drop),
      .ev_skip             (ev_skip),
      .solver_stat         (ev_stat),
      .comb_bank           (comb_bank_q),
      .comb_applied        (comb_applied_q),
      .dut_sync_time       (sync_time),
      .dut_lane_en         (lane_en),
      .dut_link_drop_cycles(link_drop_cycles),
      .dut_cal             (cal),
      .dut_pend_cal        (pend_cal),
      .dut_pend_mask       (pend_mask),
      .dut_mask_next       (mask_next),
      .dut_comb_pend       (comb_pend),
      .dut_aux_changed     (comb_aux_changed),
      .dut_change          (snap_change),
      .dut_bypass          (bypass),
      .dut_snap_input_shift(input_shift),
      .dut_snap_aux_sel    (snap_aux_sel),
      .power_main          (power_main),
      .power_canc          (power_canc),
      .power_tag           (power_tag),
      .dut_power_frames    (power_frames),
      .dut_power_restart   (power_restart),
      .dut_snap_reset      (adapt_reset),
      .dut_qrd_lambda_shift(lambda_shift),
      .dut_qrd_delta       (delta),
      .dut_qrd_r_floor     (r_floor)
  );

  // ---------------------------------------------------------------------------
  // Outside world
  // ---------------------------------------------------------------------------

  // Time base: a sync pulse stops it, a release reloads it from SYNC_TIME
  assign time_base = '{running: ing_running_q, gen: ing_gen_q, now: ing_now_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_started_q      <= 1'b0;
      ing_running_q      <= 1'b0;
      ing_aligning_q     <= 1'b0;
      ing_sync_q         <= 1'b0;
      ing_release_q      <= 1'b0;
      ing_gen_q          <= '0;
      ing_now_q          <= '0;
      ing_cal_sel_q      <= 1'b0;
      ing_cal_applied_q  <= 1'b0;
      ing_mask_applied_q <= 1'b0;
      ing_mask_active_q  <= '0;
    end else begin
      ing_sync_q    <= req_sync;
      ing_release_q <= req_release;
      if (req_release) begin
        ing_started_q  <= 1'b1;
        ing_running_q  <= 1'b1;
        ing_aligning_q <= 1'b0;
        ing_gen_q      <= ing_gen_q + 1'b1;
        ing_now_q      <= sync_time;
      end else begin
        if (req_sync) begin
          ing_running_q  <= 1'b0;
          ing_aligning_q <= 1'b1;
        end
        if (ing_started_q) ing_now_q <= ing_now_q + 1'b1;
      end

      // Switch calibration and mask on the sample with time T
      ing_cal_applied_q  <= 1'b0;
      ing_mask_applied_q <= 1'b0;
      if (ing_running_q && pend_cal.valid && pend_cal.gen == ing_gen_q &&
          pend_cal.time_at == ing_now_q) begin
        ing_cal_sel_q     <= !ing_cal_sel_q;
        ing_cal_applied_q <= 1'b1;
      end
      if (ing_running_q && pend_mask.valid && pend_mask.gen == ing_gen_q &&
          pend_mask.time_at == ing_now_q) begin
        ing_mask_active_q  <= mask_next;
        ing_mask_applied_q <= 1'b1;
      end
    end
  end

  // Beamformer: frames arrive COMB_LAT cycles after their samples, old
  // generations included, and switch banks at slot 0 of frame T
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < COMB_LAT; i++) comb_pipe_q[i] <= '0;
      comb_bank_q    <= '0;
      comb_applied_q <= '0;
      comb_slot_q    <= '0;
    end else begin
      comb_pipe_q[0] <= '{started: ing_started_q, gen: ing_gen_q, now: ing_now_q};
      for (int i = 1; i < COMB_LAT; i++) comb_pipe_q[i] <= comb_pipe_q[i-1];
      comb_slot_q    <= comb_slot_q + 1'b1;
      comb_applied_q <= '0;
      if (comb_pipe_q[COMB_LAT-1].started && comb_pipe_q[COMB_LAT-1].now[3:0] == 0) begin
        for (int i = 0; i <= N_USER; i++) begin
          if (comb_pend[i].valid && comb_pend[i].gen == comb_pipe_q[COMB_LAT-1].gen &&
              comb_pend[i].time_at == comb_pipe_q[COMB_LAT-1].now) begin
            comb_bank_q[i]    <= !comb_bank_q[i];
            comb_applied_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  assign rd_en   = 1'b1;
  assign rd_slot = peek ? peek_slot : comb_slot_q;
  assign rd_bank = peek ? {(N_USER + 1) {peek_bank}} : comb_bank_q;

  // Random event pulses at event_rate per thousand cycles per source
  always_ff @(posedge clk) begin
    for (int e = 0; e < N_ELEM; e++) begin
      ev_gap[e]       <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_underrun[e]  <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_overrun[e]   <= force_overrun[e] || ((event_rate != 0) && ($urandom % 1000 < event_rate));
      ev_link_drop[e] <= (event_rate != 0) && ($urandom % 1000 < event_rate);
    end
    for (int b = 0; b < N_BEAM; b++) begin
      ev_comb_sat[b] <= (event_rate != 0) && ($urandom % 1000 < event_rate);
    end
    for (int u = 0; u < N_USER; u++) begin
      ev_canc_sat[u] <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_out_drop[u] <= (event_rate != 0) && ($urandom % 1000 < event_rate);
    end
  end

  // Power results change together, as at a report
  always @(posedge clk) begin
    if (!rst_n) begin
      power_main <= '0;
      power_canc <= '0;
      power_tag  <= '0;
    end else if ($urandom % 64 == 0) begin
      for (int u = 0; u < N_USER; u++) begin
        power_main[u] <= $urandom;
        power_canc[u] <= $urandom;
      end
      power_tag <= $urandom;
    end
  end

  // Solver events, and a fault level that toggles now and then
  always @(posedge clk) begin
    for (int u = 0; u < N_USER; u++) begin
      ev_skip[u]             <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_stat[u].fault_event <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_stat[u].held_event  <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      ev_stat[u].post_event  <= (event_rate != 0) && ($urandom % 1000 < event_rate);
      if (!rst_n) begin
        ev_stat[u].fault   <= 1'b0;
        ev_stat[u].waiting <= 1'b0;
      end else begin
        if (event_rate != 0 && ($urandom % 1000 < event_rate)) begin
          ev_stat[u].fault <= !ev_stat[u].fault;
        end
        if (event_rate != 0 && ($urandom % 1000 < event_rate)) begin
          ev_stat[u].waiting <= !ev_stat[u].waiting;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  function automatic void check(input bit condition, input string what);
    if (!condition) begin
      local_errors++;
      $display("[%s] CHECK FAILED at %0t: %s", NAME, $time, what);
    end
  endfunction

  // Beam region addresses
  function automatic logic [16:0] user_addr(input int unsigned beam);
    return 17'(beam * 4096);
  endfunction

  function automatic logic [16:0] aux_addr(input int unsigned beam);
    return 17'(32'h8000 + beam * 4096);
  endfunction

  // Read every word of both banks through the beamformer port and compare.
  // One process does the reading so that the loop is compiled once.
  initial begin
    table_check_request = 0;
    peek = 1'b0;
    forever begin
      wait (table_check_request);
      table_mismatches = 0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int slot = 0; slot < N_SLOT; slot++) begin
          @(posedge clk);
          peek      <= 1'b1;
          peek_bank <= bank[0];
          peek_slot <= SLOT_W'(slot);
          @(posedge clk);
          @(negedge clk);
          compare_slot(bank, slot);
        end
      end
      @(posedge clk);
      peek <= 1'b0;
      table_check_request = 0;
    end
  end

  function automatic void compare_slot(input int bank, input int slot);
    logic [SUB_W-1:0] subband;
    logic [   31:0] expected;
    for (int b = 0; b < N_BEAM; b++) begin
      for (int l = 0; l < N_LANE; l++) begin
        subband = dln_subband(SLOT_W'(slot), LANE_W'(l));
        for (int e = 0; e < N_ELEM; e++) begin
          expected = u_model.table_at(b, bank, subband, e);
          if (weight[b][l][e] !== expected) begin
            if (table_mismatches < 8) begin
              $display("[%s] table beam %0d bank %0d subband %0d element %0d: %h expected %h",
                       NAME, b, bank, subband, e, weight[b][l][e], expected);
            end
            table_mismatches++;
          end
        end
      end
    end
  endfunction

  task automatic check_tables(input string what);
    table_check_request = 1;
    wait (!table_check_request);
    check(table_mismatches == 0, $sformatf("%s: %0d table words differ", what, table_mismatches));
  endtask

  task automatic wait_until(input logic [63:0] t);
    @(negedge clk);
    while (ing_now_q < t) @(negedge clk);
  endtask

  task automatic wait_idle_commits();
    logic [31:0] value;
    do begin
      repeat (8) @(posedge clk);
      drv.read_reg(REG_PENDING, value);
    end while (value != 0);
  endtask

  // A frame time at least lead samples ahead
  function automatic logic [63:0] ahead(input int unsigned lead);
    return (ing_now_q + 64'(lead) + 64'd15) & ~64'd15;
  endfunction

  task automatic pulse_sync();
    @(posedge clk);
    req_sync <= 1'b1;
    @(posedge clk);
    req_sync <= 1'b0;
  endtask

  task automatic pulse_release();
    @(posedge clk);
    req_release <= 1'b1;
    @(posedge clk);
    req_release <= 1'b0;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset, the clearing sweep and the first accesses after it
  task automatic test_reset(input string what);
    int unsigned        sweep_cycles = 0;
    logic        [31:0] value;
    bit                 error;
    $display("[%s] %s: reset and clearing sweep", NAME, what);
    rst_n <= 1'b0;
    drv.abort();
    req_sync    <= 1'b0;
    req_release <= 1'b0;
    event_rate  <= 0;
    force_overrun <= '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check(
        !bus.pready && !bus.awready && !bus.wready && !bus.arready && !bus.bvalid &&
          !bus.rvalid && !irq && !init_done,
        "ports not quiet in reset");
    @(posedge clk);
    rst_n <= 1'b1;

    // Hold an APB read and a burst from the first cycle
    fork
      drv.load_expect(user_addr(0), 2, -1, AXI_RESP_OKAY, "burst held from reset");
      begin
        drv.apb_read(REG_STATUS, value, error);
        check(!error && value[STATUS_INIT_DONE], "STATUS read during the sweep");
      end
      begin
        @(negedge clk);
        while (!init_done) begin
          sweep_cycles++;
          check(!bus.awready && !bus.wready && !bus.arready, "AXI ready during the sweep");
          check(!(bus.psel && bus.penable && bus.pready), "APB completed during the sweep");
          @(negedge clk);
        end
        check(bus.psel && bus.penable && bus.pready,
              "held APB read did not complete with INIT_DONE");
        check(bus.awready, "awready not high in the first cycle after INIT_DONE");
      end
    join
    check(sweep_cycles == INIT_SWEEP_CYCLES, $sformatf(
          "clearing sweep took %0d cycles, expected %0d", sweep_cycles, INIT_SWEEP_CYCLES));
    check_tables("after the sweep");
  endtask

  // Reset values and read-write fields
  task automatic test_registers();
    logic [31:0] value;
    logic [11:0] rw_regs[$] = '{
        REG_LANE_EN,
        REG_SYNC_TIME_LO,
        REG_SYNC_TIME_HI,
        REG_LINK_DROP_CYCLES,
        REG_COMMIT_TIME_LO,
        REG_COMMIT_TIME_HI,
        REG_MASK_SHADOW,
        REG_AUX_CHANGED,
        REG_IRQ_ENABLE,
        REG_DELTA,
        REG_R_FLOOR,
        REG_POWER_FRAMES
    };
    logic [11:0] ro_regs[$] = '{
        REG_ID,
        REG_BUILD,
        REG_STATUS,
        REG_TIME_LO,
        REG_TIME_HI,
        REG_COMMIT_STATUS,
        REG_PENDING,
        REG_AXI_OPEN,
        REG_EPOCH_USER,
        REG_EPOCH_OTHER,
        REG_MASK_ACTIVE,
        REG_SOLVER_STATUS,
        REG_POWER_TAG,
        REG_POWER,
        REG_POWER + 12'h004
    };
    $display("[%s] registers: reset values, fields, read-only writes", NAME);
    read_all();
    drv.read_reg(REG_ID, value);
    check(value == 32'h444C_4E10, "ID");
    drv.read_reg(REG_BUILD, value);
    check(value == {8'd32, 8'(N_AUX), 8'(N_USER), 8'(N_ELEM)}, "BUILD");
    drv.read_reg(REG_LANE_EN, value);
    check(value == 32'((64'd1 << N_ELEM) - 1), "LANE_EN reset");
    drv.read_reg(REG_LINK_DROP_CYCLES, value);
    check(value == 64, "LINK_DROP_CYCLES reset");
    drv.read_reg(REG_DELTA, value);
    check(value == 32'h400, "DELTA reset");
    drv.read_reg(REG_R_FLOOR, value);
    check(value == 32'h800, "R_FLOOR reset");
    drv.read_reg(REG_POWER_FRAMES, value);
    check(value == 10, "POWER_FRAMES reset");
    drv.read_reg(REG_AUX_CHANGED, value);
    check(value == 32'((1 << N_AUX) - 1), "AUX_CHANGED reset");

    // Random values into every read-write register
    repeat (3) begin
      foreach (rw_regs[i]) drv.write_ok(rw_regs[i], $urandom);
      for (int u = 0; u < N_USER; u++) drv.write_ok(REG_ADAPT_CTRL + 12'(4 * u), $urandom);
      read_all();
    end
    drv.write_ok(REG_IRQ_ENABLE, 0);

    // Writes to read-only registers change nothing and raise no error
    foreach (ro_regs[i]) drv.write_ok(ro_regs[i], $urandom);
    read_all();

    // Leave the solver controls in a known state
    for (int u = 0; u < N_USER; u++) begin
      drv.write_ok(REG_ADAPT_CTRL + 12'(4 * u), 32'h0000_0391 | (32'(u + 1) << 16));
    end
    drv.write_ok(REG_SYNC_TIME_LO, SYNC_TIME[31:0]);
    drv.write_ok(REG_SYNC_TIME_HI, SYNC_TIME[63:32]);
    drv.write_ok(REG_LANE_EN, '1);
  endtask

  // ADAPT_CTRL.RESET pulses the beam's reset once, one cycle after the write, and reads as zero
  task automatic test_adapt_reset();
    logic        [31:0] value;
    logic        [31:0] word;
    int unsigned        pulses   [N_USER];
    int unsigned        expected [N_USER];
    bit                 counting;
    $display("[%s] adapt reset requests", NAME);
    pulses   = '{default: 0};
    expected = '{default: 0};
    counting = 1;
    fork
      while (counting) begin
        @(negedge clk);
        for (int u = 0; u < N_USER; u++) pulses[u] += adapt_reset[u];
      end
      begin
        for (int u = 0; u < N_USER; u++) begin
          word = 32'h0000_0091 | (32'(u + 3) << 8) | (32'($urandom) & (32'((1 << N_AUX) - 1) << 16));
          drv.write_ok(REG_ADAPT_CTRL + 12'(4 * u), word | 32'h2);
          expected[u]++;
          drv.read_reg(REG_ADAPT_CTRL + 12'(4 * u), value);
          check(value == word, $sformatf(
                "ADAPT_CTRL[%0d] %08h after a reset, expected %08h", u, value, word));
          check(input_shift[u] == 4'(u + 3) && snap_aux_sel[u] == word[16+:N_AUX], $sformatf(
                "beam %0d controls after the reset write", u));
        end

        // Writes without the bit, and requests to every beam in turn
        for (int u = 0; u < N_USER; u++) drv.write_ok(REG_ADAPT_CTRL + 12'(4 * u), 32'h0000_0391);
        repeat (3) begin
          int unsigned beam = $urandom % N_USER;
          drv.write_ok(REG_ADAPT_CTRL + 12'(4 * beam), 32'h0000_0393 | (32'(beam + 1) << 16));
          expected[beam]++;
        end
        repeat (4) @(posedge clk);
        counting = 0;
      end
    join
    for (int u = 0; u < N_USER; u++) begin
      check(pulses[u] == expected[u], $sformatf(
            "beam %0d: %0d reset pulses, expected %0d", u, pulses[u], expected[u]));
    end
    for (int u = 0; u < N_USER; u++) begin
      drv.write_ok(REG_ADAPT_CTRL + 12'(4 * u), 32'h0000_0391 | (32'(u + 1) << 16));
    end
  endtask

  // Read every register in the map; the model checks each value
  task automatic read_all();
    logic [31:0] value;
    bit          error;
    for (int a = 0; a <= 12'h054; a += 4) begin
      drv.apb_read(12'(a), value, error);
    end
    drv.apb_read(REG_AUX_CHANGED, value, error);
    for (int u = 0; u < N_USER; u++) drv.apb_read(REG_ADAPT_CTRL + 12'(4 * u), value, error);
    for (int b = 0; b < N_BEAM; b++) drv.apb_read(REG_COMB_SAT + 12'(4 * b), value, error);
    for (int u = 0; u < N_USER; u++) drv.apb_read(REG_CANC_SAT + 12'(4 * u), value, error);
    for (int u = 0; u < N_USER; u++) drv.apb_read(REG_OUT_DROP + 12'(4 * u), value, error);
    drv.apb_read(REG_DELTA, value, error);
    drv.apb_read(REG_R_FLOOR, value, error);
    drv.apb_read(REG_POWER_FRAMES, value, error);
    drv.apb_read(REG_POWER_TAG, value, error);
    for (int u = 0; u < N_USER; u++) begin
      drv.apb_read(REG_POWER + 12'(8 * u), value, error);
      drv.apb_read(REG_POWER + 12'(8 * u + 4), value, error);
    end
    for (int u = 0; u < N_USER; u++) begin
      drv.apb_read(REG_SOLVER_STATUS + 12'(4 * u), value, error);
      drv.apb_read(REG_SKIPS + 12'(4 * u), value, error);
      drv.apb_read(REG_FAULTS + 12'(4 * u), value, error);
      drv.apb_read(REG_HELD + 12'(4 * u), value, error);
      drv.apb_read(REG_POSTS + 12'(4 * u), value, error);
    end
    for (int e = 0; e < N_ELEM; e++) begin
      for (int c = 0; c < 4; c++) drv.apb_read(REG_LANE_STATS + 12'(16 * e + 4 * c), value, error);
    end
  endtask

  // Addresses outside the map answer zero with PSLVERR and write nothing
  task automatic test_unmapped();
    logic [11:0] holes[$] = '{
        12'h060,
        12'h07C,
        12'h09C,
        12'h0A2,
        12'h0C0,
        12'h0FC,
        12'h13C,
        12'h1C0,
        12'h1FC,
        12'h480,
        12'hFFC,
        12'h001,
        12'h00E,
        12'h04A
    };
    logic [31:0] value;
    bit error;
    $display("[%s] unmapped addresses", NAME);
    holes.push_back(REG_ADAPT_CTRL + 12'(4 * N_USER));
    holes.push_back(REG_COMB_SAT + 12'(4 * N_BEAM));
    if (N_USER < 4) begin
      holes.push_back(REG_CANC_SAT + 12'(4 * N_USER));
      holes.push_back(REG_OUT_DROP + 12'(4 * N_USER));
      holes.push_back(REG_SOLVER_STATUS + 12'(4 * N_USER));
      holes.push_back(REG_SKIPS + 12'(4 * N_USER));
      holes.push_back(REG_FAULTS + 12'(4 * N_USER));
      holes.push_back(REG_HELD + 12'(4 * N_USER));
      holes.push_back(REG_POSTS + 12'(4 * N_USER));
      holes.push_back(REG_POWER + 12'(8 * N_USER));
      holes.push_back(REG_POWER + 12'(8 * N_USER + 4));
    end
    if (N_ELEM < 32) holes.push_back(REG_LANE_STATS + 12'(16 * N_ELEM));
    foreach (holes[i]) begin
      drv.apb_read(holes[i], value, error);
      check(error && value == 0, $sformatf("read of unmapped %03h", holes[i]));
      drv.apb_write(holes[i], 32'hFFFF_FFFF, error);
      check(error, $sformatf("write of unmapped %03h", holes[i]));
    end
    read_all();
  endtask

  task automatic test_axi_reads();
    $display("[%s] AXI reads answer SLVERR", NAME);
    drv.axi_read(17'h0_0000, 8'd0);
    drv.axi_read(17'h0_8010, 8'd3);
    drv.axi_read(17'h1_0000, 8'd15);
    drv.axi_read(17'h1_F000, 8'd255);
  endtask

  // Fill every table through the loader
  task automatic test_loads();
    $display("[%s] loads into every target", NAME);
    for (int b = 0; b < N_USER; b++)
      drv.load_expect(user_addr(b), 256, -1, AXI_RESP_OKAY, "user load");
    for (int a = 0; a < N_AUX; a++)
      drv.load_expect(aux_addr(a), 256, -1, AXI_RESP_OKAY, "aux load");
    drv.load_expect(17'h1_0000, 8, -1, AXI_RESP_OKAY, "calibration load");
    drv.load_expect(17'h1_0080, 24, -1, AXI_RESP_OKAY, "calibration words past the elements");
    drv.load_expect(user_addr(N_USER - 1) + 17'h0A0, 37, -1, AXI_RESP_OKAY, "partial region");
    drv.load_expect(aux_addr(N_AUX - 1) + 17'hFF0, 1, -1, AXI_RESP_OKAY, "last beat of a region");
    check_tables("after the loads");
  endtask

  // One burst that must end with its response within a bound
  task automatic load_bounded(input logic [16:0] addr, input int unsigned length,
                              input string what);
    bit          finished = 0;
    int unsigned waited = 0;
    fork
      begin
        drv.load_expect(addr, length, -1, AXI_RESP_OKAY, what);
        finished = 1;
      end
      while (!finished && waited < 2 * BURST_MAX + 200) begin
        @(posedge clk);
        waited++;
      end
    join_any
    check(finished, $sformatf("%s: no write response after %0d cycles", what, waited));
  endtask

  // Beats that cover only part of a table row: each writes its own four
  // elements and leaves the rest of the row as it was
  task automatic test_partial_rows();
    logic [16:0] base;
    int unsigned beam;
    int unsigned first;
    int unsigned length;
    $display("[%s] single beats and bursts that start or end inside a row", NAME);

    // A single beat into every element group of one subband
    beam = $urandom % N_USER;
    for (int g = 0; g < 8; g++) begin
      load_bounded(user_addr(beam) + 17'(7 * 128 + 16 * g), 1, $sformatf("single beat %0d", g));
      check_tables($sformatf("after a single beat to elements %0d to %0d", 4 * g, 4 * g + 3));
    end

    // Elements 4 to 7 alone, on the auxiliary set and on the last subband
    load_bounded(aux_addr(N_AUX - 1) + 17'h010, 1, "single beat, auxiliary elements 4 to 7");
    load_bounded(user_addr(0) + 17'(31 * 128 + 16), 1, "single beat, last subband");
    check_tables("after single beats on the auxiliary set and the last subband");

    // Bursts whose first and last beats fall inside rows, across subbands
    repeat (12) begin
      beam  = $urandom % N_BEAM;
      base  = (beam < N_USER) ? user_addr(beam) : aux_addr(beam - N_USER);
      first = 1 + $urandom % 255;
      if (first % 8 == 0) first++;
      length = 1 + $urandom % (256 - first);
      if ((first + length) % 8 == 0 && length > 1) length--;
      load_bounded(base + 17'(16 * first), length, $sformatf(
                   "beam %0d beats %0d to %0d", beam, first, first + length - 1));
    end
    check_tables("after bursts inside rows");
  endtask

  // Refused bursts write nothing
  task automatic test_burst_errors();
    logic [127:0] beats  [$];
    logic [ 15:0] strobes[$];
    logic [  1:0] resp;
    logic [ 31:0] value;
    $display("[%s] refused bursts", NAME);
    drv.irq_clear_all();

    // Strobes: the shadow keeps what it had whichever beat is partial
    drv.load_expect(user_addr(0), 256, 200, AXI_RESP_SLVERR, "partial beat 200 of 256");
    drv.load_expect(user_addr(0), 256, 0, AXI_RESP_SLVERR, "partial first beat");
    drv.load_expect(aux_addr(0), 256, 255, AXI_RESP_SLVERR, "partial last beat");
    drv.load_expect(17'h1_0000, 8, 7, AXI_RESP_SLVERR, "partial calibration beat");
    drv.read_reg(REG_IRQ_STATUS, value);
    check(value[IRQ_AXI_ERR], "AXI_ERR not set by a refused burst");
    check_tables("after partial strobes");
    drv.irq_clear_all();

    // Regions the build does not have
    if (N_USER < 8) drv.load_expect(user_addr(N_USER), 4, -1, AXI_RESP_DECERR, "absent user beam");
    if (N_AUX < 8) drv.load_expect(aux_addr(N_AUX), 4, -1, AXI_RESP_DECERR, "absent aux beam");
    drv.load_expect(17'h1_1000, 2, -1, AXI_RESP_DECERR, "above the calibration region");
    drv.load_expect(17'h1_F000, 1, -1, AXI_RESP_DECERR, "top of the map");
    drv.load_expect(user_addr(N_USER) - 17'h20, 4, -1, AXI_RESP_DECERR, "run into an absent beam");
    drv.load_expect(17'h1_0FE0, 4, 200, AXI_RESP_DECERR, "decode error wins over strobes");

    // Burst form
    drv.make_burst(4, -1, beats, strobes);
    drv.axi_write(user_addr(0), beats, strobes, 3'd4, 2'b00, resp);
    check(resp == AXI_RESP_SLVERR, "FIXED burst");
    drv.axi_write(user_addr(0), beats, strobes, 3'd4, 2'b10, resp);
    check(resp == AXI_RESP_SLVERR, "WRAP burst");
    drv.axi_write(user_addr(0), beats, strobes, 3'd3, 2'b01, resp);
    check(resp == AXI_RESP_SLVERR, "8-byte beats");
    drv.axi_write(user_addr(0) + 17'h4, beats, strobes, 3'd4, 2'b01, resp);
    check(resp == AXI_RESP_SLVERR, "unaligned address");
    if (N_USER > 1) drv.load_expect(user_addr(1) - 17'h20, 4, -1, AXI_RESP_SLVERR, "two beams");
    drv.load_expect(aux_addr(0) + 17'hFE0, 4, -1, AXI_RESP_SLVERR, "two aux regions");
    drv.read_reg(REG_AXI_OPEN, value);
    check(value == 0, "AXI_OPEN after the bursts");
    check_tables("after refused bursts");
    drv.irq_clear_all();
  endtask

  // One burst of any type, judged by the testbench's own decode of its bytes
  int unsigned expected_count[4];

  task automatic burst_case(input logic [16:0] addr, input int unsigned len, input logic [2:0] size,
                            input logic [1:0] burst, input string what);
    logic [127:0] beats   [$];
    logic [ 15:0] strobes [$];
    logic [  1:0] resp;
    logic [  1:0] expected;
    expected = u_model.burst_decode(addr, 8'(len), size, burst);
    expected_count[expected]++;
    drv.make_burst(len + 1, -1, beats, strobes);
    drv.axi_write(addr, beats, strobes, size, burst, resp);
    check(resp == expected, $sformatf(
          "%s (%05h len %0d size %0d burst %0d): bresp %0d, expected %0d",
          what,
          addr,
          len,
          size,
          burst,
          resp,
          expected
          ));
  endtask

  // FIXED, WRAP, reserved and unaligned bursts at the ends of the present regions
  task automatic test_burst_types();
    logic        [16:0] ends  [3];
    string              names [3];
    logic        [16:0] addr;
    logic        [31:0] value;
    int unsigned        len;
    $display("[%s] bursts of every type at region ends", NAME);
    expected_count = '{default: 0};
    drv.irq_clear_all();
    ends[0]  = user_addr(N_USER - 1) + 17'hFF0;
    ends[1]  = aux_addr(N_AUX - 1) + 17'hFF0;
    ends[2]  = 17'h1_0FF0;
    names[0] = "last user beam";
    names[1] = "last aux region";
    names[2] = "calibration";

    // Last beat of each region, every type
    foreach (ends[i]) begin
      burst_case(ends[i], 3, 3'd4, 2'b10, {names[i], ", WRAP of 4"});
      burst_case(ends[i], 1, 3'd4, 2'b10, {names[i], ", WRAP of 2"});
      burst_case(ends[i], 7, 3'd4, 2'b10, {names[i], ", WRAP of 8"});
      burst_case(ends[i], 15, 3'd4, 2'b10, {names[i], ", WRAP of 16"});
      burst_case(ends[i] + 17'hC, 3, 3'd2, 2'b10, {names[i], ", WRAP of 4 words"});
      burst_case(ends[i], 3, 3'd4, 2'b00, {names[i], ", FIXED of 4"});
      burst_case(ends[i], 2, 3'd4, 2'b00, {names[i], ", FIXED of 3"});
      burst_case(ends[i] + 17'h8, 5, 3'd7, 2'b00, {names[i], ", FIXED of 128 bytes"});
      burst_case(ends[i], 0, 3'd4, 2'b01, {names[i], ", INCR last beat"});
      burst_case(ends[i], 1, 3'd4, 2'b01, {names[i], ", INCR past the end"});
      burst_case(ends[i] + 17'h4, 0, 3'd4, 2'b01, {names[i], ", INCR unaligned"});
      burst_case(ends[i] + 17'h4, 1, 3'd4, 2'b01, {names[i], ", INCR unaligned past the end"});
      burst_case(ends[i] + 17'hE, 0, 3'd2, 2'b01, {names[i], ", INCR unaligned word"});
      burst_case(ends[i] + 17'h9, 0, 3'd3, 2'b01, {names[i], ", INCR unaligned 8 bytes"});
      burst_case(ends[i] + 17'h9, 1, 3'd3, 2'b01, {names[i], ", INCR of 8 bytes past the end"});
      burst_case(ends[i], 0, 3'd4, 2'b11, {names[i], ", reserved type, one beat"});
      burst_case(ends[i], 3, 3'd4, 2'b11, {names[i], ", reserved type past the end"});
      burst_case(ends[i], 2, 3'd4, 2'b10, {names[i], ", WRAP of 3"});
      burst_case(ends[i] - 17'h20, 2, 3'd4, 2'b10, {names[i], ", WRAP of 3 to the end"});
      burst_case(ends[i] - 17'h50, 5, 3'd4, 2'b10, {names[i], ", WRAP of 6 to the end"});
    end

    // Regions the build does not have, every type
    if (N_USER < 8) begin
      burst_case(user_addr(N_USER) + 17'h10, 3, 3'd4, 2'b00, "absent user beam, FIXED");
      burst_case(user_addr(N_USER) + 17'h10, 3, 3'd4, 2'b10, "absent user beam, WRAP");
    end
    if (N_AUX < 8) begin
      burst_case(aux_addr(N_AUX), 7, 3'd4, 2'b10, "absent aux beam, WRAP");
    end
    burst_case(17'h0_7FF0, 3, 3'd4, 2'b10, "below the auxiliary regions, WRAP");
    burst_case(17'h0_7FF0, 1, 3'd4, 2'b01, "into the auxiliary regions, INCR");
    burst_case(17'h1_1000, 2, 3'd4, 2'b00, "above calibration, FIXED");
    burst_case(17'h1_F7F0, 15, 3'd7, 2'b10, "top of the map, WRAP of 2 KiB");
    burst_case(17'h1_FFF0, 255, 3'd7, 2'b01, "past the top of the map, INCR");

    // Random bursts near every 4 KiB boundary of the map
    repeat (120) begin
      addr = 17'((32'h1000 * ($urandom % 18)) + 32'h1_FF00 + ($urandom % 32'h200));
      case ($urandom % 4)
        0: len = 0;
        1: len = (1 << ($urandom % 5)) - 1;
        2: len = $urandom % 24;
        default: len = 1 + ($urandom % 3);
      endcase
      burst_case(addr, len, 3'($urandom), 2'($urandom), "random near a boundary");
    end

    // Refused bursts write nothing, release their targets and raise AXI_ERR
    check(expected_count[AXI_RESP_DECERR] != 0 && expected_count[AXI_RESP_SLVERR] != 0, $sformatf(
          "burst types: %0d DECERR and %0d SLVERR expected",
          expected_count[AXI_RESP_DECERR],
          expected_count[AXI_RESP_SLVERR]
          ));
    $display("[%s] burst types: %0d OKAY, %0d SLVERR, %0d DECERR expected", NAME,
             expected_count[AXI_RESP_OKAY], expected_count[AXI_RESP_SLVERR],
             expected_count[AXI_RESP_DECERR]);
    drv.read_reg(REG_AXI_OPEN, value);
    check(value == 0, "AXI_OPEN after bursts of every type");
    drv.read_reg(REG_IRQ_STATUS, value);
    check(value[IRQ_AXI_ERR], "AXI_ERR not set by refused bursts of every type");
    check_tables("after bursts of every type");
    drv.irq_clear_all();
  endtask

  // Requests while the time base has never run
  task automatic test_no_time();
    $display("[%s] commits before the first alignment", NAME);
    drv.commit_expect(USER_BITS | BIT_AUX, 64'h1000, 8'd1, CODE_NO_TIME, "never aligned");
    drv.commit_expect(BIT_MASK, SYNC_TIME + 64'h1000, 8'd1, CODE_NO_TIME, "never aligned, mask");
    drv.cancel_expect(USER_BITS, CODE_CANCEL_NONE, "cancel with nothing pending");
    drv.expect_pending(0, "after refused commits");
    drv.irq_clear_all();
  endtask

  // Each refusal from a state where the request would otherwise pend
  task automatic test_refusals();
    logic [63:0] t;
    logic [31:0] value;
    logic [ 1:0] resp;
    $display("[%s] commit refusals", NAME);

    drv.commit_expect(0, ahead(512), 8'd2, CODE_NO_TARGET, "no target");
    drv.commit_expect(~ALL_TARGETS & 32'hFFFF, ahead(512), 8'd2, CODE_NO_TARGET, "reserved bits");
    drv.commit_expect(BIT_AUX, ahead(512) + 8, 8'd2, CODE_UNALIGNED, "unaligned");
    drv.commit_expect(BIT_CAL, ahead(0) - 16, 8'd2, CODE_LATE, "in the past");
    drv.commit_expect(BIT_CAL, ahead(16), 8'd2, CODE_LATE, "under the lead");
    drv.commit_expect(BIT_CAL, 64'd48, 8'd2, CODE_LATE, "T below the lead itself");
    drv.commit_expect(0, ahead(0) + 8, 8'd2, CODE_NO_TARGET, "no target before unaligned");

    // Pending target, alone or with a free one
    t = ahead(4000);
    drv.commit_expect(32'h1, t, 8'd3, CODE_OK, "first commit");
    drv.commit_expect(32'h1 | BIT_MASK, t + 64, 8'd4, CODE_PENDING, "beam 0 pending");
    drv.commit_expect(32'h1, t + 8, 8'd4, CODE_UNALIGNED, "unaligned before pending");
    drv.commit_expect(32'h1, ahead(0), 8'd4, CODE_LATE, "late before pending");
    drv.expect_pending(32'h1, "only beam 0 pending");

    // A burst for a pending target is refused and writes nothing
    drv.load_expect(user_addr(0), 16, -1, AXI_RESP_SLVERR, "burst for a pending beam");
    drv.cancel_expect(32'h1, CODE_CANCEL_OK, "cancel beam 0");

    // Open burst: slow data keeps the auxiliary set open
    drv.w_gap_rate = 80;
    fork
      drv.load_expect(aux_addr(0), 64, -1, AXI_RESP_OKAY, "burst held open");
      begin
        do drv.read_reg(REG_AXI_OPEN, value); while (value == 0);
        check(value == BIT_AUX, $sformatf("AXI_OPEN %03h", value));
        drv.commit_expect(BIT_AUX | BIT_CAL, ahead(512), 8'd5, CODE_AXI_OPEN, "aux open");
        drv.commit_expect(BIT_AUX, ahead(512) + 4, 8'd5, CODE_UNALIGNED, "unaligned before open");
        drv.expect_pending(0, "nothing pending after AXI_OPEN");
      end
    join
    drv.w_gap_rate = 10;
    drv.commit_expect(BIT_AUX | BIT_CAL, ahead(512), 8'd5, CODE_OK, "after the burst");
    drv.cancel_expect(BIT_CAL, CODE_CANCEL_OK, "cancel aux and cal");
    drv.expect_pending(0, "after cancel");
    check_tables("after refusals");
    drv.irq_clear_all();
  endtask

  // T exactly COMMIT_MIN_LEAD ahead is accepted, one sample less is late
  task automatic test_lead_boundary();
    logic [63:0] t;
    bit          error;
    $display("[%s] lead boundary", NAME);
    for (int offset = 56; offset < 76; offset++) begin
      t = ahead(200);
      drv.set_commit_time(t);
      wait_until(t - 64'(offset));
      drv.apb_write(REG_COMMIT, BIT_CAL | 32'h0007_0000, error);
      if (!error) drv.cancel_expect(BIT_CAL, CODE_CANCEL_OK, "cancel boundary commit");
    end
    drv.irq_clear_all();
  endtask

  // Commits that apply: bank flips, epochs, and loads into the new shadow
  task automatic test_apply();
    logic [63:0] t;
    logic [31:0] value;
    logic [31:0] everything;
    $display("[%s] commits that apply", NAME);

    // One beam with the auxiliary set, as in a re-point
    t = ahead(300);
    drv.commit_expect(32'h1 | BIT_AUX, t, 8'd7, CODE_OK, "re-point");
    drv.expect_pending(32'h1 | BIT_AUX, "re-point pending");
    wait_idle_commits();
    drv.read_reg(REG_EPOCH_USER, value);
    check(value[7:0] == 7, "EPOCH_USER after the re-point");
    drv.read_reg(REG_EPOCH_OTHER, value);
    check(value[7:0] == 7, "EPOCH_OTHER after the re-point");
    check(comb_bank_q[0] && comb_bank_q[N_USER], "banks did not flip");

    // Reload the new shadow; the active half must not change
    drv.load_expect(user_addr(0), 256, -1, AXI_RESP_OKAY, "load the new shadow");
    drv.load_expect(aux_addr(N_AUX - 1), 256, -1, AXI_RESP_OKAY, "load the new aux shadow");
    drv.load_expect(17'h1_0000, 8, -1, AXI_RESP_OKAY, "load the calibration shadow");
    check_tables("after the flip");

    // Every target in its own entry at once
    t = ahead(400);
    for (int u = 0; u < N_USER; u++) begin
      drv.commit_expect(32'(1 << u), t + 64'(16 * u), 8'(10 + u), CODE_OK, "one entry per beam");
    end
    drv.commit_expect(BIT_AUX, t + 128, 8'd20, CODE_OK, "aux entry");
    drv.commit_expect(BIT_CAL, t + 144, 8'd21, CODE_OK, "cal entry");
    drv.write_ok(REG_MASK_SHADOW, 32'h5A5A_A5A5);
    drv.commit_expect(BIT_MASK, t + 160, 8'd22, CODE_OK, "mask entry");
    drv.expect_pending(ALL_TARGETS, "every target pending");
    wait_idle_commits();
    drv.read_reg(REG_MASK_ACTIVE, value);
    check(value == 32'(32'h5A5A_A5A5 & ((64'd1 << N_ELEM) - 1)), "MASK_ACTIVE");
    read_all();

    // Everything in one entry
    everything = ALL_TARGETS | 32'h00AB_0000;
    drv.commit_expect(everything, ahead(300), 8'hAB, CODE_OK, "all targets in one entry");
    wait_idle_commits();
    read_all();
    check_tables("after the applies");
  endtask

  // A burst meeting a commit for its target, with the write address moved
  // across the cycle in which the COMMIT write completes
  task automatic test_open_burst();
    logic        [63:0] t;
    logic        [31:0] value;
    logic        [ 1:0] resp;
    bit                 error;
    int unsigned        met_before;
    $display("[%s] commits against bursts", NAME);
    drv.w_gap_rate = 0;
    for (int delay = 0; delay < 6; delay++) begin
      int unsigned beam = delay % N_USER;
      t = ahead(1000);
      drv.set_commit_time(t);
      met_before = u_model.cov_commit_meets_aw;
      fork
        drv.apb_write(REG_COMMIT, 32'(1 << beam) | 32'h0030_0000, error);
        begin
          repeat (delay) @(posedge clk);
          drv.load(user_addr(beam), 8, -1, resp);
        end
      join
      if (u_model.cov_commit_meets_aw != met_before) begin
        check(!error && resp == AXI_RESP_SLVERR, "same cycle: the commit must win");
      end
      drv.read_reg(REG_PENDING, value);
      if (value != 0) drv.cancel_expect(value, CODE_CANCEL_OK, "cancel after the race");
    end
    check(u_model.cov_commit_meets_aw != 0, "no commit completed in the cycle of its AW");
    drv.w_gap_rate = 10;
    check_tables("after the races");
    drv.irq_clear_all();
  endtask

  task automatic test_cancel();
    logic [63:0] t;
    logic [31:0] value;
    logic [31:0] beam_a;
    logic [31:0] beam_b;
    bit          error;
    $display("[%s] cancels", NAME);
    beam_a = 32'(1 << (N_USER - 1));
    beam_b = 32'h1;

    // Naming one target of an entry cancels all of it
    drv.commit_expect(beam_b | BIT_AUX | BIT_CAL, ahead(600), 8'd30, CODE_OK, "three targets");
    drv.cancel_expect(BIT_AUX, CODE_CANCEL_OK, "cancel one of three");
    drv.expect_pending(0, "whole entry cancelled");
    drv.cancel_expect(BIT_AUX, CODE_CANCEL_NONE, "cancel again");

    // After T the entry stays and applies whole
    t = ahead(100);
    drv.commit_expect(beam_a | BIT_CAL, t, 8'd31, CODE_OK, "beam and cal");
    wait_until(t + 2);
    drv.expect_pending(beam_a | BIT_CAL, "cal applied, entry waits for the beam's frame");
    drv.cancel_expect(BIT_CAL, CODE_CANCEL_LATE, "cancel of the applied target after T");
    drv.expect_pending(beam_a | BIT_CAL, "late cancel keeps the entry");
    wait_idle_commits();
    drv.read_reg(REG_EPOCH_USER, value);
    check(value[8*(N_USER-1)+:8] == 31, "late-cancelled entry applied");
    drv.read_reg(REG_EPOCH_OTHER, value);
    check(value[15:8] == 31, "calibration epoch");

    // One reached and one future entry in the same cancel
    t = ahead(100);
    drv.commit_expect(beam_a, t, 8'd32, CODE_OK, "reached entry");
    drv.commit_expect(beam_b | BIT_MASK, t + 2000, 8'd33, CODE_OK, "future entry");
    wait_until(t);
    drv.cancel_expect(beam_a | beam_b, CODE_CANCEL_LATE, "mixed cancel");
    drv.expect_pending(beam_a, "future entry gone, reached entry kept");
    wait_idle_commits();

    // Move the cancel across the cycle in which the time base reaches T
    for (int offset = -3; offset < 3; offset++) begin
      t = ahead(200);
      drv.commit_expect(BIT_AUX, t, 8'd34, CODE_OK, "boundary entry");
      wait_until(t + 64'(offset) - 4);
      drv.apb_write(REG_CANCEL, BIT_AUX, error);
      wait_idle_commits();
    end
    check(u_model.cov_cancel_at_t != 0, "no cancel completed at TIME == T");
    drv.irq_clear_all();
  endtask

  // The mask copy is taken when the commit is accepted
  task automatic test_mask_capture();
    logic [63:0] t;
    logic [31:0] value;
    logic [31:0] first;
    logic [31:0] second;
    $display("[%s] mask shadow capture", NAME);
    first  = 32'h0008_0013;
    second = 32'hFFF0_0F00;
    drv.write_ok(REG_MASK_SHADOW, first);
    t = ahead(300);
    drv.commit_expect(BIT_MASK, t, 8'd40, CODE_OK, "mask commit");
    drv.write_ok(REG_MASK_SHADOW, second);
    wait_idle_commits();
    drv.read_reg(REG_MASK_ACTIVE, value);
    check(value == (first & 32'((64'd1 << N_ELEM) - 1)), "mask taken from the old shadow");
    drv.commit_expect(BIT_MASK, ahead(300), 8'd41, CODE_OK, "second mask commit");
    wait_idle_commits();
    drv.read_reg(REG_MASK_ACTIVE, value);
    check(value == (second & 32'((64'd1 << N_ELEM) - 1)), "second mask");
  endtask

  // AUX_CHANGED is copied into an auxiliary entry at acceptance, and calibration and mask
  // switches are reported with their commit time
  task automatic test_aux_changed_capture();
    logic [63:0] t;
    logic [31:0] first;
    logic [31:0] second;
    int unsigned pulses_before;
    $display("[%s] auxiliary change mask capture and switch reports", NAME);
    first  = 32'h0000_00A5 & 32'((1 << N_AUX) - 1);
    second = 32'h0000_005A & 32'((1 << N_AUX) - 1);
    drv.write_ok(REG_AUX_CHANGED, first);
    t = ahead(400);
    drv.commit_expect(BIT_AUX, t, 8'd42, CODE_OK, "auxiliary commit");
    drv.write_ok(REG_AUX_CHANGED, second);
    @(negedge clk);
    check(comb_aux_changed == first[N_AUX-1:0], "change mask taken from the old register value");
    wait_idle_commits();
    @(negedge clk);
    check(comb_aux_changed == '0, "change mask left over after the switch");
    drv.commit_expect(BIT_AUX | 32'h1, ahead(300), 8'd43, CODE_OK, "second auxiliary commit");
    @(negedge clk);
    check(comb_aux_changed == second[N_AUX-1:0], "second change mask");
    wait_idle_commits();
    drv.write_ok(REG_AUX_CHANGED, 0);
    drv.commit_expect(BIT_AUX, ahead(300), 8'd44, CODE_OK, "auxiliary commit changing nothing");
    wait_idle_commits();
    drv.write_ok(REG_AUX_CHANGED, '1);

    // One entry with both, then calibration and mask one frame apart
    pulses_before = u_model.cov_change_pulses;
    t = ahead(300);
    drv.commit_expect(BIT_CAL | BIT_MASK, t, 8'd45, CODE_OK, "calibration and mask together");
    wait_idle_commits();
    t = ahead(300);
    drv.commit_expect(BIT_CAL, t, 8'd46, CODE_OK, "calibration");
    drv.commit_expect(BIT_MASK, t + 16, 8'd47, CODE_OK, "mask one frame later");
    wait_idle_commits();
    check(u_model.cov_change_pulses == pulses_before + 3, $sformatf(
          "%0d switch reports, expected 3", u_model.cov_change_pulses - pulses_before));
  endtask

  // Sync pulses and releases while entries pend
  task automatic test_resync();
    logic        [63:0] t;
    logic        [31:0] value;
    bit                 error;
    int unsigned        met_before;
    logic        [31:0] beam_a;
    logic        [31:0] beam_b;
    $display("[%s] re-sync", NAME);
    beam_a = 32'h1;
    beam_b = 32'(1 << (N_USER - 1));
    drv.irq_clear_all();

    // Entry past T survives the pulse, future entries go
    t = ahead(100);
    drv.commit_expect(beam_a, t, 8'd50, CODE_OK, "entry to reach T");
    drv.commit_expect(beam_b | BIT_MASK, t + 1024, 8'd51, CODE_OK, "future entry");
    drv.commit_expect(BIT_CAL, t + 2048, 8'd52, CODE_OK, "future cal entry");
    wait_until(t + 1);
    pulse_sync();
    drv.read_reg(REG_COMMIT_STATUS, value);
    check(value[11:8] == CODE_SYNC_CANCEL, "SYNC_CODE after the pulse");
    drv.read_reg(REG_IRQ_STATUS, value);
    check(value[IRQ_SYNC_CANCEL], "SYNC_CANCEL interrupt");
    drv.expect_pending(beam_a, "reached entry kept");
    drv.cancel_expect(beam_a, CODE_CANCEL_LATE, "cancel while realigning");
    pulse_sync();
    drv.expect_pending(beam_a, "kept past a second pulse");
    drv.commit_expect(beam_b, ahead(500), 8'd53, CODE_NO_TIME, "commit while realigning");
    drv.read_reg(REG_COMMIT_STATUS, value);
    check(value[11:8] == 0, "SYNC_CODE cleared by a commit request");
    wait_idle_commits();
    drv.read_reg(REG_EPOCH_USER, value);
    check(value[7:0] == 50, "reached entry applied on its own frames");
    pulse_release();
    drv.irq_clear_all();

    // An entry at T when the pulse comes survives a release that overtakes its frame
    t = ahead(100);
    drv.commit_expect(beam_b, t, 8'd54, CODE_OK, "entry overtaken by the release");
    wait_until(t + 2);
    pulse_sync();
    drv.expect_pending(beam_b, "kept at the pulse");
    pulse_release();
    drv.expect_pending(beam_b, "kept at the release");
    drv.read_reg(REG_COMMIT_STATUS, value);
    check(value[11:8] == 0, "no SYNC_CODE for a kept entry");
    wait_idle_commits();
    drv.read_reg(REG_EPOCH_USER, value);
    check(value[8*(N_USER-1)+:8] == 54, "kept entry applied on its own frame after the release");
    drv.irq_clear_all();

    // Move a sync pulse across the cycle in which a COMMIT write completes
    for (int delay = 0; delay < 5; delay++) begin
      met_before = u_model.cov_commit_meets_sync;
      drv.set_commit_time(ahead(1000));
      fork
        drv.apb_write(REG_COMMIT, BIT_AUX | 32'h0060_0000, error);
        begin
          repeat (delay) @(posedge clk);
          pulse_sync();
        end
      join
      if (u_model.cov_commit_meets_sync != met_before) check(error, "the pulse must win");
      pulse_release();
      drv.read_reg(REG_PENDING, value);
      if (value != 0) drv.cancel_expect(value, CODE_CANCEL_OK, "cancel after the race");
    end
    check(u_model.cov_commit_meets_sync != 0, "no commit completed in a sync cycle");
    drv.irq_clear_all();
  endtask

  // Move a release across the cycle in which an old-generation frame T
  // reaches the beamformer: the entry either applies or is cancelled, never both
  task automatic test_release_race();
    logic [63:0] t;
    logic [31:0] epoch_before;
    logic [31:0] epoch_after;
    logic [31:0] status;
    logic        bank_before;
    $display("[%s] release against an old frame at the beamformer", NAME);
    for (int offset = -3; offset <= 3; offset++) begin
      drv.irq_clear_all();
      drv.read_reg(REG_EPOCH_USER, epoch_before);
      bank_before = comb_bank_q[0];
      t = ahead(100);
      drv.commit_expect(32'h1, t, 8'(90 + offset), CODE_OK, "entry for the race");
      wait_until(t + 2);
      pulse_sync();
      wait_until(t + 64'(COMB_LAT) + 64'(offset) - 2);
      pulse_release();
      repeat (COMB_LAT + 8) @(posedge clk);
      drv.expect_pending(0, "after the race");
      drv.read_reg(REG_EPOCH_USER, epoch_after);
      drv.read_reg(REG_IRQ_STATUS, status);
      check(comb_bank_q[0] != bank_before, "entry at T before the pulse did not switch its bank");
      check(epoch_after[7:0] == 8'(90 + offset) && !status[IRQ_SYNC_CANCEL],
            "entry at T before the pulse was not reported applied");
    end
    check(u_model.cov_release_meets_apply != 0, "no application in a release cycle");
    drv.irq_clear_all();
  endtask

  // A commit completing as its target applies sees it still pending
  task automatic test_commit_meets_apply();
    logic        [63:0] t;
    bit                 error;
    int unsigned        attempt = 0;
    $display("[%s] commit in the cycle its target applies", NAME);
    while (u_model.cov_commit_meets_apply == 0 && attempt < 8) begin
      t = ahead(80);
      drv.commit_expect(BIT_CAL, t, 8'd60, CODE_OK, "entry to apply");
      drv.set_commit_time(ahead(1000));
      wait_until(t - 64'(attempt) - 1);
      drv.apb_write(REG_COMMIT, BIT_CAL | 32'h0061_0000, error);
      wait_idle_commits();
      attempt++;
    end
    check(u_model.cov_commit_meets_apply != 0, "no commit met its target applying");
    drv.irq_clear_all();
  endtask

  // Counters, read-to-clear and the interrupt status
  task automatic test_counters();
    logic [31:0] value;
    bit          error;
    $display("[%s] counters and interrupts", NAME);
    drv.write_ok(REG_IRQ_ENABLE, 32'h7FF);
    event_rate <= 20;
    repeat (400) begin
      int unsigned pick = $urandom % 6;
      case (pick)
        0:
        drv.apb_read(REG_LANE_STATS + 12'(16 * ($urandom % N_ELEM) + 4 * ($urandom % 4)), value,
                     error);
        1: drv.apb_read(REG_COMB_SAT + 12'(4 * ($urandom % N_BEAM)), value, error);
        2: drv.apb_read(REG_CANC_SAT + 12'(4 * ($urandom % N_USER)), value, error);
        3:
        drv.apb_read(REG_SKIPS + 12'(16 * ($urandom % 4) + 4 * ($urandom % N_USER)), value, error);
        4: drv.apb_read(REG_SOLVER_STATUS + 12'(4 * ($urandom % N_USER)), value, error);
        default: drv.write_ok(REG_IRQ_STATUS, $urandom);
      endcase
    end
    read_all();
    event_rate <= 0;
    repeat (4) @(posedge clk);
    read_all();
    read_all();
    check(u_model.cov_read_meets_event != 0, "no counter read met its event");
    check(u_model.cov_clear_meets_event != 0, "no status clear met its event");

    // Overruns count as alignment failures only while aligning
    drv.irq_clear_all();
    pulse_sync();
    @(posedge clk);
    force_overrun <= 1;
    @(posedge clk);
    force_overrun <= 0;
    repeat (2) @(posedge clk);
    drv.read_reg(REG_IRQ_STATUS, value);
    check(value[IRQ_ALIGN_FAIL] && !value[IRQ_LANE_ERR], "overrun while aligning");
    pulse_release();
    drv.irq_clear_all();
    force_overrun <= 2;
    @(posedge clk);
    force_overrun <= 0;
    repeat (2) @(posedge clk);
    drv.read_reg(REG_IRQ_STATUS, value);
    check(!value[IRQ_ALIGN_FAIL] && value[IRQ_LANE_ERR], "overrun after release");
    check(irq, "irq_o with an enabled status bit");
    drv.write_ok(REG_IRQ_ENABLE, 32'h1);
    drv.irq_clear_all();
    check(!irq, "irq_o after clearing");
    read_all();
  endtask

  // TIME_LO latches TIME_HI, across a carry out of the low word
  task automatic test_time_latch();
    logic [31:0] low;
    logic [31:0] high;
    $display("[%s] time latch", NAME);
    repeat (12) begin
      drv.read_reg(REG_TIME_LO, low);
      repeat ($urandom % 40) @(posedge clk);
      drv.read_reg(REG_TIME_HI, high);
    end
  endtask

  // Lead check across the carry from the low word into the high word
  task automatic test_time_carry();
    logic [63:0] edge_time;
    $display("[%s] lead check across a 32-bit carry", NAME);
    edge_time = (ing_now_q | 64'hFFFF_FFFF) + 1;
    if (edge_time - ing_now_q > 64'd4000) begin
      $display("[%s] carry too far ahead, skipped", NAME);
      return;
    end
    drv.set_commit_time(edge_time);
    wait_until(edge_time - 300);
    drv.commit_expect(BIT_CAL, edge_time, 8'd70, CODE_OK, "T at the carry");
    drv.cancel_expect(BIT_CAL, CODE_CANCEL_OK, "cancel");
    wait_until(edge_time - 40);
    drv.commit_expect(BIT_CAL, edge_time, 8'd71, CODE_LATE, "T at the carry, late");
    drv.commit_expect(BIT_CAL, edge_time + 16, 8'd71, CODE_LATE, "T past the carry, late");
    wait_until(edge_time + 4);
    drv.commit_expect(BIT_CAL, edge_time + 80, 8'd72, CODE_OK, "after the carry");
    wait_idle_commits();
    drv.irq_clear_all();
  endtask

  // Random mix of requests, bursts, events and re-syncs
  task automatic test_random(input int unsigned operations);
    logic [31:0] value;
    logic [31:0] targets;
    logic [63:0] t;
    logic [ 1:0] resp;
    bit          error;
    bit          loading = 1;
    $display("[%s] random traffic, %0d requests", NAME, operations);
    event_rate <= 3;
    fork
      begin
        while (loading) begin
          int unsigned pick = $urandom % 8;
          logic [16:0] addr;
          if (pick < 4) addr = user_addr($urandom % N_USER);
          else if (pick < 7) addr = aux_addr($urandom % N_AUX);
          else addr = 17'h1_0000;
          addr = addr + 17'(16 * ($urandom % 8));
          drv.load(addr, 1 + $urandom % 24, ($urandom % 6 == 0) ? int'($urandom % 8) : -1, resp);
          repeat ($urandom % 30) @(posedge clk);
        end
      end
      begin
        for (int i = 0; i < operations; i++) begin
          int unsigned pick = $urandom % 16;
          targets = $urandom & ALL_TARGETS;
          if (pick < 7) begin
            t = ahead($urandom % 600);
            if ($urandom % 8 == 0) t = t + 64'($urandom % 16);
            drv.set_commit_time(t);
            drv.apb_write(REG_COMMIT, targets | ($urandom & 32'h00FF_0000), error);
          end else if (pick < 10) begin
            drv.apb_write(REG_CANCEL, targets, error);
          end else if (pick < 11) begin
            drv.apb_write(REG_MASK_SHADOW, $urandom, error);
          end else if (pick < 12) begin
            drv.apb_write(REG_AUX_CHANGED, $urandom, error);
          end else if (pick < 14) begin
            drv.apb_read(12'(4 * ($urandom % 24)), value, error);
          end else if (pick < 15) begin
            int unsigned beam = $urandom % N_USER;
            if ($urandom % 2 == 0) begin
              drv.apb_write(REG_ADAPT_CTRL + 12'(4 * beam), $urandom, error);
            end else begin
              drv.apb_read(12'(32'h160 + 16 * ($urandom % 4) + 4 * beam), value, error);
            end
          end else begin
            repeat ($urandom % 200) @(posedge clk);
            pulse_sync();
            repeat ($urandom % 60) @(posedge clk);
            pulse_release();
          end
        end
        loading = 0;
      end
    join
    event_rate <= 0;
    drv.apb_write(REG_CANCEL, ALL_TARGETS, error);
    wait_idle_commits();
    read_all();
    check_tables("after random traffic");
    drv.irq_clear_all();
  endtask

  // Reset in the middle of a burst with commits pending
  task automatic test_reset_mid_traffic();
    logic [1:0] resp;
    $display("[%s] reset in mid-traffic", NAME);
    drv.commit_expect(32'h1 | BIT_CAL, ahead(3000), 8'd80, CODE_OK, "entry before the reset");
    event_rate <= 50;
    fork
      begin : traffic
        fork
          drv.load(aux_addr(0), 256, -1, resp);
          drv.axi_read(17'h0, 8'd200);
          forever begin
            logic [31:0] value;
            drv.read_reg(REG_LANE_STATS, value);
          end
        join
      end
      begin
        repeat (150) @(posedge clk);
        #3;
        disable traffic;
      end
    join
    test_reset("reset in mid-traffic");
    read_all();
    drv.load_expect(user_addr(0), 4, -1, AXI_RESP_OKAY, "first burst after the reset");
    check_tables("after the reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    done         = 1'b0;
    errors       = 0;
    local_errors = 0;
    drv          = new(bus, NAME);
    if (!$value$plusargs("SEED=%d", seed)) seed = 0;

    // Give the asynchronous reset a falling edge before the first clock
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    void'($urandom(SEED + seed));
    test_reset("power-up");
    test_registers();
    test_adapt_reset();
    test_unmapped();
    test_axi_reads();
    test_no_time();
    test_loads();
    test_partial_rows();
    test_burst_errors();
    test_burst_types();
    pulse_release();
    test_time_carry();
    test_refusals();
    test_lead_boundary();
    test_apply();
    test_open_burst();
    test_cancel();
    test_mask_capture();
    test_aux_changed_capture();
    test_commit_meets_apply();
    test_resync();
    test_release_race();
    test_counters();
    test_time_latch();
    if (!$value$plusargs("RANDOM_OPS=%d", random_ops)) random_ops = 400;
    test_random(random_ops);
    test_reset_mid_traffic();

    // Each refusal code and burst response was seen
    for (int code = 0; code <= 6; code++) begin
      check(u_model.commit_codes[code] != 0, $sformatf("commit code %0d never seen", code));
    end
    for (int code = 8; code <= 10; code++) begin
      check(u_model.cancel_codes[code] != 0, $sformatf("cancel code %0d never seen", code));
    end
    check(
        u_model.burst_resps[AXI_RESP_OKAY] != 0 && u_model.burst_resps[AXI_RESP_SLVERR] != 0 &&
          u_model.burst_resps[AXI_RESP_DECERR] != 0,
        "burst responses");
    check(u_model.cov_lead_exact != 0, "no commit accepted exactly at the lead");
    check(u_model.cov_lead_short != 0, "no commit refused one sample short of the lead");
    check(u_model.sync_cancels != 0, "no sync cancel");
    check(u_model.adapt_resets >= N_USER, "too few adapt reset requests");
    check(u_model.cov_aux_partial != 0, "no auxiliary commit with a partial change mask");
    $display("[%s] met in one cycle: commit and AW %0d, commit and sync %0d, commit and apply %0d",
             NAME, u_model.cov_commit_meets_aw, u_model.cov_commit_meets_sync,
             u_model.cov_commit_meets_apply);
    $display("[%s] boundaries: cancel at T %0d, lead exact %0d, lead short %0d", NAME,
             u_model.cov_cancel_at_t, u_model.cov_lead_exact, u_model.cov_lead_short);
    $display("[%s] events met: counter read %0d, status clear %0d", NAME,
             u_model.cov_read_meets_event, u_model.cov_clear_meets_event);

    errors = local_errors + drv.errors + u_model.errors;
    $display("[%s] done: %0d commits, %0d bursts written, %0d sync cancels, %0d errors", NAME,
             u_model.commit_codes.sum(), u_model.bursts_written, u_model.sync_cancels, errors);
    done = 1'b1;
  end

endmodule
