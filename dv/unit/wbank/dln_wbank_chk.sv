// Weight bank protocol and invariant checker

module dln_wbank_chk
  import dln_pkg::*;
#(
    parameter  int unsigned N_ELEM  = 32,
    parameter  int unsigned N_USER  = 4,
    parameter  int unsigned N_AUX   = 8,
    localparam int unsigned N_BEAM  = N_USER + N_AUX,
    localparam int unsigned N_TGT   = N_USER + 3,
    localparam int unsigned BEAM_W  = $clog2(N_BEAM),
    localparam int unsigned GROUP_W = 3,
    localparam int unsigned ROW_W   = 32 * N_ELEM,
    localparam int unsigned ENTRY_W = 2 * N_TGT + TIME_W + GEN_W + EPOCH_W + N_AUX + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [APB_DATA_W-1:0] s_apb_pwdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr,

    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,

    input logic irq_o,
    input logic wbank_init_done,

    input dln_pend_t            wbank_ingress_pend_cal,
    input dln_pend_t            wbank_ingress_pend_mask,
    input logic                 ingress_wbank_cal_applied,
    input logic                 ingress_wbank_mask_applied,
    input dln_pend_t [N_USER:0] wbank_comb_pend,
    input logic      [N_USER:0] comb_wbank_applied,
    input logic                 ingress_wbank_release,

    input logic [  N_TGT-1:0]              commit_pending,
    input logic [  N_TGT-1:0]              commit_accept,
    input logic [  N_TGT-1:0]              loader_commit_open,
    input logic [  N_TGT-1:0][ENTRY_W-1:0] commit_entries,
    input logic                            loader_tables_wr_en,
    input logic                            loader_tables_wr_cal,
    input logic [ BEAM_W-1:0]              loader_tables_wr_beam,
    input logic [GROUP_W-1:0]              loader_tables_wr_group,
    input logic [   N_USER:0]              comb_wbank_bank,

    input logic [ SLOT_W:0] table_wr_addr,
    input logic [ROW_W-1:0] table_wr_mask,
    input logic [ROW_W-1:0] table_wr_data
);

  localparam int unsigned TGT_AUX = N_USER;
  localparam int unsigned TGT_CAL = N_USER + 1;
  localparam int unsigned SWEEP_CYCLES = dln_wbank_pkg::INIT_SWEEP_CYCLES;

  logic             burst_open_q;
  logic [      7:0] burst_len_q;
  logic [      8:0] burst_beats_q;
  logic             read_open_q;
  logic [      7:0] read_len_q;
  logic [      8:0] read_beats_q;
  logic [      5:0] sweep_q;
  logic             entries_disjoint;
  logic             write_target_pending;
  logic             write_active_bank;
  logic [ROW_W-1:0] beat_mask;

  // Track the open write and read bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q  <= 1'b0;
      burst_len_q   <= '0;
      burst_beats_q <= '0;
    end else begin
      if (s_axi_awvalid && s_axi_awready) begin
        burst_open_q  <= 1'b1;
        burst_len_q   <= s_axi_awlen;
        burst_beats_q <= '0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        burst_beats_q <= burst_beats_q + 9'd1;
      end
      if (s_axi_bvalid && s_axi_bready) begin
        burst_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= 1'b0;
      read_len_q   <= '0;
      read_beats_q <= '0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        read_open_q  <= 1'b1;
        read_len_q   <= s_axi_arlen;
        read_beats_q <= '0;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        read_beats_q <= read_beats_q + 9'd1;
        if (s_axi_rlast) begin
          read_open_q <= 1'b0;
        end
      end
    end
  end

  // Count the clearing sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else if (!wbank_init_done) begin
      sweep_q <= sweep_q + 6'd1;
    end
  end

  // No target in two entries; the targets lead each entry word
  always_comb begin
    entries_disjoint = 1'b1;
    for (int i = 0; i < N_TGT; i++) begin
      for (int j = i + 1; j < N_TGT; j++) begin
        if ((commit_entries[i][ENTRY_W-1-:N_TGT] & commit_entries[j][ENTRY_W-1-:N_TGT]) != '0) begin
          entries_disjoint = 1'b0;
        end
      end
    end
  end

  // Target of a shadow write
  always_comb begin
    if (loader_tables_wr_cal) begin
      write_target_pending = commit_pending[TGT_CAL];
    end else if (32'(loader_tables_wr_beam) < N_USER) begin
      write_target_pending = commit_pending[loader_tables_wr_beam];
    end else begin
      write_target_pending = commit_pending[TGT_AUX];
    end
  end

  // Bank the beamformer reads for the beam being written, and the elements of the beat
  always_comb begin
    if (32'(loader_tables_wr_beam) < N_USER) begin
      write_active_bank = comb_wbank_bank[loader_tables_wr_beam];
    end else begin
      write_active_bank = comb_wbank_bank[N_USER];
    end
  end

  assign beat_mask = ROW_W'({AXI_DATA_W{1'b1}}) << (AXI_DATA_W * loader_tables_wr_group);

  // Reset and clearing sweep
  a_sweep_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wbank_init_done |-> sweep_q < SWEEP_CYCLES);
  a_sweep_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweep_q == SWEEP_CYCLES |-> wbank_init_done);
  a_quiet_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !wbank_init_done |-> !s_apb_pready && !s_axi_awready && !s_axi_wready &&
                                        !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // APB master rules
  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);
  a_apb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_apb_psel && s_apb_penable && !s_apb_pready |=>
                   s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // APB slave rules
  a_apb_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready);
  a_apb_no_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_apb_psel && s_apb_penable && !s_apb_pready && wbank_init_done |=>
                   s_apb_pready);

  // AXI master rules
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_awvalid && !s_axi_awready |=>
                   s_axi_awvalid && $stable(
      s_axi_awaddr
  ) && $stable(
      s_axi_awlen
  ) && $stable(
      s_axi_awsize
  ) && $stable(
      s_axi_awburst
  ) && $stable(
      s_axi_awid
  ));
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_wvalid && !s_axi_wready |=>
                   s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ) && $stable(
      s_axi_wlast
  ));
  a_w_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_wvalid && s_axi_wready |->
                   s_axi_wlast == (burst_beats_q == {1'b0, burst_len_q}));
  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_arvalid && !s_axi_arready |=>
                   s_axi_arvalid && $stable(
      s_axi_araddr
  ) && $stable(
      s_axi_arlen
  ) && $stable(
      s_axi_arid
  ));

  // AXI slave rules
  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_bvalid && !s_axi_bready |=>
                   s_axi_bvalid && $stable(
      s_axi_bresp
  ) && $stable(
      s_axi_bid
  ));
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_rvalid && !s_axi_rready |=>
                   s_axi_rvalid && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ) && $stable(
      s_axi_rid
  ));
  a_one_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_open_q |-> !s_axi_awready);
  a_w_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !burst_open_q |-> !s_axi_wready);
  a_w_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_open_q && s_axi_wready |-> burst_beats_q <= {1'b0, burst_len_q});
  a_b_after_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_bvalid |-> burst_open_q && burst_beats_q == {1'b0, burst_len_q} + 9'd1);
  a_b_after_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_bvalid |-> !loader_tables_wr_en);
  a_b_resp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_bvalid |-> s_axi_bresp != 2'b01);
  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_open_q |-> !s_axi_arready);
  a_r_only_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_rvalid |-> read_open_q);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s_axi_rvalid |-> s_axi_rlast == (read_beats_q == {1'b0, read_len_q}));

  // Commit invariants
  a_entries_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entries_disjoint);
  a_accept_not_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_accept & loader_commit_open) == '0);
  a_accept_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_accept & commit_pending) == '0);
  a_shadow_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   loader_tables_wr_en |-> !write_target_pending);
  // Table writes: the sweep clears whole words, a beat writes its own four
  // elements and nothing else, and only in the shadow half
  a_sweep_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !wbank_init_done |-> table_wr_mask == '1 && table_wr_data == '0);
  a_beat_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbank_init_done && loader_tables_wr_en && !loader_tables_wr_cal |->
                   table_wr_mask == beat_mask);
  a_beat_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbank_init_done && loader_tables_wr_en && !loader_tables_wr_cal |->
                   table_wr_addr[SLOT_W] != write_active_bank);
  a_mask_never_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !loader_commit_open[N_TGT-1]);
  a_cal_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ingress_wbank_cal_applied |-> wbank_ingress_pend_cal.valid);
  a_mask_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ingress_wbank_mask_applied |-> wbank_ingress_pend_mask.valid);

  a_pend_cal_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbank_ingress_pend_cal.valid |-> commit_pending[TGT_CAL]);
  a_pend_mask_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbank_ingress_pend_mask.valid |-> commit_pending[N_TGT-1]);

  for (genvar i = 0; i <= N_USER; i++) begin : g_comb
    a_comb_applied :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     comb_wbank_applied[i] |-> wbank_comb_pend[i].valid);
    a_pend_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     wbank_comb_pend[i].valid |-> commit_pending[i]);
  end

  // Skip the first edge: a reset that is low from time zero has had no edge to act on yet
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  a_irq_reset :
  assert property (@(posedge clk_i) started_q && !rst_ni |-> !irq_o);

endmodule
