// Commit controller

module dln_commit_ctrl
  import dln_pkg::*;
#(
    parameter  int unsigned N_ELEM = 32,
    parameter  int unsigned N_USER = 4,
    parameter  int unsigned N_AUX  = 8,
    localparam int unsigned N_TGT  = N_USER + 3
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                    regfile_commit_req,
    input  logic                    regfile_cancel_req,
    input  logic      [  N_TGT-1:0] regfile_commit_targets,
    input  logic      [EPOCH_W-1:0] regfile_commit_epoch,
    input  logic      [ TIME_W-1:0] regfile_commit_time,
    input  logic      [ N_ELEM-1:0] regfile_commit_mask,
    input  logic      [  N_AUX-1:0] regfile_commit_aux_changed,
    output dln_code_e               commit_regfile_code,
    output dln_code_e               commit_regfile_cancel_code,
    output logic                    commit_regfile_sync_cancel,

    input dln_timebase_t             ingress_wbank_time,
    input logic                      ingress_wbank_sync_event,
    input logic          [N_TGT-1:0] target_commit_applied,
    input logic          [N_TGT-1:0] loader_commit_open,

    output logic        [ N_TGT-1:0]              commit_loader_pending,
    output logic        [ N_TGT-1:0]              commit_loader_accept,
    output dln_pend_t   [ N_TGT-1:0]              commit_target_pend,
    output logic        [ N_TGT-1:0][EPOCH_W-1:0] commit_regfile_epoch,
    output logic        [N_ELEM-1:0]              commit_ingress_mask_next,
    output logic        [ N_AUX-1:0]              commit_comb_aux_changed,
    output dln_change_t                           commit_snap_change
);

  localparam int unsigned N_ENTRY = N_TGT;
  localparam int unsigned ENTRY_W = $clog2(N_ENTRY);
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned TGT_AUX = N_USER;
  localparam int unsigned TGT_CAL = N_USER + 1;
  localparam int unsigned TGT_MASK = N_USER + 2;

  typedef struct packed {
    logic [N_TGT-1:0]   targets;
    logic [N_TGT-1:0]   waiting;
    logic [TIME_W-1:0]  time_at;
    logic [GEN_W-1:0]   gen;
    logic [EPOCH_W-1:0] epoch;
    logic [N_AUX-1:0]   aux_changed;
    logic               reached;
  } entry_t;

  entry_t      [N_ENTRY-1:0]              entry_q;

  logic        [   HALF_W:0]              lead_lo_q;
  logic        [   HALF_W:0]              lead_hi_q;
  logic                                   time_running;
  logic                                   late;

  logic        [N_ENTRY-1:0]              entry_live;
  logic        [N_ENTRY-1:0]              entry_reached;
  logic        [N_ENTRY-1:0]              entry_named;
  logic        [N_ENTRY-1:0]              entry_drop;
  logic        [N_ENTRY-1:0]              entry_sync_drop;
  logic        [N_ENTRY-1:0]              entry_alloc;
  logic        [ENTRY_W-1:0]              free_slot;
  logic                                   accept;

  logic        [ N_ELEM-1:0]              mask_next_q;
  logic        [  N_TGT-1:0][EPOCH_W-1:0] epoch_q;
  logic        [  N_TGT-1:0]              commit_waiting;
  logic        [  N_AUX-1:0]              aux_changed;
  logic                                   change_cal;
  logic                                   change_mask;
  dln_change_t                            change_q;

  // Compare 64-bit times as two 32-bit halves side by side
  function automatic logic time_ge(input logic [TIME_W-1:0] a, input logic [TIME_W-1:0] b);
    logic hi_gt;
    logic hi_eq;
    logic lo_ge;
    hi_gt   = a[TIME_W-1:HALF_W] > b[TIME_W-1:HALF_W];
    hi_eq   = a[TIME_W-1:HALF_W] == b[TIME_W-1:HALF_W];
    lo_ge   = a[HALF_W-1:0] >= b[HALF_W-1:0];
    time_ge = hi_gt || (hi_eq && lo_ge);
  endfunction

  // Form T - COMMIT_MIN_LEAD in two stages. The register file holds a COMMIT
  // write for one wait state, so both halves have settled when it completes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_lo_q <= '0;
      lead_hi_q <= '0;
    end else begin
      lead_lo_q <= {1'b0, regfile_commit_time[HALF_W-1:0]} - (HALF_W + 1)'(COMMIT_MIN_LEAD);
      lead_hi_q <= {1'b0, regfile_commit_time[TIME_W-1:HALF_W]} - (HALF_W + 1)'(lead_lo_q[HALF_W]);
    end
  end

  // A sync pulse stops the time base in its own cycle
  assign time_running = ingress_wbank_time.running && !ingress_wbank_sync_event;

  // Late when the time base is already past T - COMMIT_MIN_LEAD
  assign late = lead_hi_q[HALF_W] || !time_ge(
      {lead_hi_q[HALF_W-1:0], lead_lo_q[HALF_W-1:0]}, ingress_wbank_time.now
  );

  // Entry state seen this cycle
  always_comb begin
    for (int unsigned i = 0; i < N_ENTRY; i++) begin
      entry_live[i] = |entry_q[i].waiting;
      entry_reached[i] = entry_q[i].reached ||
                         ((ingress_wbank_time.running || ingress_wbank_sync_event) &&
                          (entry_q[i].gen == ingress_wbank_time.gen) &&
                          time_ge(ingress_wbank_time.now, entry_q[i].time_at));
      entry_named[i] = |(entry_q[i].targets & regfile_commit_targets);
    end
  end

  // Collect pending targets and each waiting target's view of its entry. A
  // target stays pending until its whole entry retires.
  always_comb begin
    commit_loader_pending = '0;
    commit_waiting = '0;
    commit_target_pend    = '0;
    for (int unsigned i = 0; i < N_ENTRY; i++) begin
      commit_loader_pending = commit_loader_pending | entry_q[i].targets;
      commit_waiting = commit_waiting | entry_q[i].waiting;
      for (int unsigned t = 0; t < N_TGT; t++) begin
        if (entry_q[i].waiting[t]) begin
          commit_target_pend[t].valid   = 1'b1;
          commit_target_pend[t].gen     = commit_target_pend[t].gen | entry_q[i].gen;
          commit_target_pend[t].time_at = commit_target_pend[t].time_at | entry_q[i].time_at;
          commit_target_pend[t].epoch   = commit_target_pend[t].epoch | entry_q[i].epoch;
        end
      end
    end
  end

  // Check a commit request in order
  always_comb begin
    if (!time_running) begin
      commit_regfile_code = CODE_NO_TIME;
    end else if (regfile_commit_targets == '0) begin
      commit_regfile_code = CODE_NO_TARGET;
    end else if (regfile_commit_time[SLOT_W-1:0] != '0) begin
      commit_regfile_code = CODE_UNALIGNED;
    end else if (late) begin
      commit_regfile_code = CODE_LATE;
    end else if ((regfile_commit_targets & commit_loader_pending) != '0) begin
      commit_regfile_code = CODE_PENDING;
    end else if ((regfile_commit_targets & loader_commit_open) != '0) begin
      commit_regfile_code = CODE_AXI_OPEN;
    end else begin
      commit_regfile_code = CODE_OK;
    end
  end

  assign accept               = regfile_commit_req && (commit_regfile_code == CODE_OK);
  assign commit_loader_accept = accept ? regfile_commit_targets : '0;

  // Pick the lowest free entry. An accepted request names only idle
  // targets, so fewer than N_ENTRY entries are live and one is free.
  always_comb begin
    free_slot = '0;
    for (int unsigned i = N_ENTRY; i > 0; i--) begin
      if (!entry_live[i-1]) begin
        free_slot = ENTRY_W'(i - 1);
      end
    end
    entry_alloc = '0;
    if (accept) begin
      entry_alloc[free_slot] = 1'b1;
    end
  end

  // Grade a cancel request
  always_comb begin
    if ((entry_named & entry_live) == '0) begin
      commit_regfile_cancel_code = CODE_CANCEL_NONE;
    end else if ((entry_named & entry_live & entry_reached) != '0) begin
      commit_regfile_cancel_code = CODE_CANCEL_LATE;
    end else begin
      commit_regfile_cancel_code = CODE_CANCEL_OK;
    end
  end

  // Drop entries on cancel and on a sync pulse (entries not yet at T). An
  // entry already at T when the pulse comes completes on the frames of its own
  // generation that are still in the pipeline, even after the release, because
  // the ingress may already have switched its calibration or mask.
  always_comb begin
    for (int unsigned i = 0; i < N_ENTRY; i++) begin
      entry_sync_drop[i] = ingress_wbank_sync_event && entry_live[i] && !entry_reached[i];
      entry_drop[i]      = entry_sync_drop[i] ||
                           (regfile_cancel_req && entry_named[i] && !entry_reached[i]);
    end
  end

  assign commit_regfile_sync_cancel = |entry_sync_drop;

  // Update entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N_ENTRY; i++) begin
        if (entry_alloc[i]) begin
          entry_q[i].targets     <= regfile_commit_targets;
          entry_q[i].waiting     <= regfile_commit_targets;
          entry_q[i].time_at     <= regfile_commit_time;
          entry_q[i].gen         <= ingress_wbank_time.gen;
          entry_q[i].epoch       <= regfile_commit_epoch;
          entry_q[i].aux_changed <= regfile_commit_aux_changed;
          entry_q[i].reached     <= 1'b0;
        end else if (entry_drop[i]) begin
          entry_q[i].targets <= '0;
          entry_q[i].waiting <= '0;
          entry_q[i].reached <= 1'b0;
        end else if (entry_live[i]) begin
          entry_q[i].waiting <= entry_q[i].waiting & ~target_commit_applied;
          entry_q[i].reached <= entry_reached[i];
          if ((entry_q[i].waiting & ~target_commit_applied) == '0) begin
            entry_q[i].targets <= '0;
          end
        end
      end
    end
  end

  // Take the epoch of each target as it applies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N_TGT; t++) begin
        if (target_commit_applied[t] && commit_waiting[t]) begin
          epoch_q[t] <= commit_target_pend[t].epoch;
        end
      end
    end
  end

  // Copy the mask shadow when a mask commit is accepted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_next_q <= '0;
    end else if (accept && regfile_commit_targets[TGT_MASK]) begin
      mask_next_q <= regfile_commit_mask;
    end
  end

  // Give the comb the auxiliary change mask of the entry waiting on the set
  always_comb begin
    aux_changed = '0;
    for (int unsigned i = 0; i < N_ENTRY; i++) begin
      if (entry_q[i].waiting[TGT_AUX]) begin
        aux_changed = aux_changed | entry_q[i].aux_changed;
      end
    end
  end

  // Report calibration and mask switches with their commit time
  assign change_cal  = target_commit_applied[TGT_CAL] && commit_waiting[TGT_CAL];
  assign change_mask = target_commit_applied[TGT_MASK] && commit_waiting[TGT_MASK];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
    end else begin
      change_q.valid <= change_cal || change_mask;
      if (change_cal) begin
        change_q.gen     <= commit_target_pend[TGT_CAL].gen;
        change_q.time_at <= commit_target_pend[TGT_CAL].time_at;
      end else if (change_mask) begin
        change_q.gen     <= commit_target_pend[TGT_MASK].gen;
        change_q.time_at <= commit_target_pend[TGT_MASK].time_at;
      end
    end
  end

  assign commit_regfile_epoch     = epoch_q;
  assign commit_ingress_mask_next = mask_next_q;
  assign commit_comb_aux_changed  = aux_changed;
  assign commit_snap_change       = change_q;

endmodule
