// Bypass rename, RN0 to RN2
//
// We take a rename group in RN0, give its stores SRQ entries at the tail and
// note where each load's nearest older store sits. RN1 turns a predictor hit
// into the predicted store's SSN and SRQ slot and reads that entry. RN2 compares
// the store with SSN_commit and SSN_drained, checks the pair and the sharing
// count, and returns the outcome and ROB payload of every op. The SRQ is written
// at the end of RN0, so an RN1 read already sees the stores of its own group and
// of every older group, and no forwarding between groups is needed.

module obl_bypass_rename
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned SRQ_ENTRIES = obl_pkg::SRQ_ENTRIES,
    parameter int unsigned PREG_COUNT  = obl_pkg::PREG_COUNT,
    parameter int unsigned CKPT_COUNT  = obl_pkg::CKPT_COUNT
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             core_lsu_rename_valid_rn0,
    input  obl_rename_group_t                                core_lsu_rename_group_rn0,
    output logic                                             lsu_core_rename_ready_rn0,
    output obl_rename_result_group_t                         lsu_core_rename_result_rn2,
    output logic                                             ren_ssn_fire_rn0,
    input  obl_ssn_t                 [     RENAME_WIDTH-1:0] ssn_ren_slot_ssn_rn0,
    input  obl_ssn_t                                         ssn_rename_ssn,
    input  obl_ssn_t                                         ssn_commit_ssn,
    input  obl_ssn_t                                         sb_drained_ssn,
    input  obl_pred_result_t         [     RENAME_WIDTH-1:0] pred_ren_result_rn1,
    input  logic                                             pred_ren_stall,
    input  logic                                             pred_ren_busy,
    // Only valid and the checkpoint id matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_squash_t                                      core_lsu_squash,
    input  obl_flush_t                                       cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obl_free_t                [       FREE_WIDTH-1:0] cmt_ren_release_c8,
    input  obl_free_t                [COMMIT_LOAD_LANES-1:0] cmt_ren_bypass_retire_c8,
    input  logic                     [                  1:0] cmt_all_store_retire_c8,
    output obl_free_t                [       FREE_WIDTH-1:0] lsu_core_free,
    output logic                                             ren_csr_stall,
    output logic                     [                  1:0] ren_csr_bypass_direct,
    output logic                     [                  1:0] ren_csr_bypass_extract,
    output logic                     [                  1:0] ren_csr_delayed
);

  localparam int unsigned CKPT_INDEX_W = $clog2(CKPT_COUNT);
  localparam int unsigned SRQ_POINTER_W = $clog2(SRQ_ENTRIES);

  typedef logic [SLOT_W-1:0] obl_count_t;
  typedef logic [SRQ_POINTER_W-1:0] obl_srq_pointer_t;

  // RN0
  logic                                   active_q;
  logic                                   kill;
  logic               [ RENAME_WIDTH-1:0] rn0_is_store;
  logic               [ RENAME_WIDTH-1:0] rn0_is_load;
  obl_count_t         [ RENAME_WIDTH-1:0] rn0_stores_before;
  obl_count_t                             rn0_group_stores;
  logic               [ RENAME_LOADS-1:0] rn0_load_valid;
  obl_slot_t          [ RENAME_LOADS-1:0] rn0_load_slot;
  obl_srq_pointer_t   [ RENAME_LOADS-1:0] rn0_load_base;
  obl_count_t         [ RENAME_LOADS-1:0] rn0_load_stores_before;
  logic               [RENAME_STORES-1:0] rn0_store_valid;
  obl_slot_t          [RENAME_STORES-1:0] rn0_store_slot;
  obl_srq_entry_t     [RENAME_STORES-1:0] rn0_store_entry;
  logic               [   CKPT_COUNT-1:0] rn0_ckpt_save;
  obl_count_t         [   CKPT_COUNT-1:0] rn0_ckpt_stores;
  obl_ssn_t                               in_flight;
  logic                                   srq_room;
  logic                                   fire;
  obl_srq_pointer_t                       srq_tail;

  // RN1
  logic                                   rn1_valid_q;
  obl_rename_group_t                      rn1_group_q;
  obl_ssn_t           [ RENAME_WIDTH-1:0] rn1_ssn_q;
  logic               [ RENAME_LOADS-1:0] rn1_load_valid_q;
  obl_slot_t          [ RENAME_LOADS-1:0] rn1_load_slot_q;
  obl_srq_pointer_t   [ RENAME_LOADS-1:0] rn1_load_base_q;
  obl_count_t         [ RENAME_LOADS-1:0] rn1_load_stores_before_q;
  obl_slot_t          [RENAME_STORES-1:0] rn1_store_slot_q;
  obl_srq_pointer_t   [ RENAME_LOADS-1:0] rn1_read_index;
  obl_srq_entry_t     [ RENAME_LOADS-1:0] rn1_read_entry;
  obl_load_probe_t    [ RENAME_LOADS-1:0] rn1_probe;
  logic               [ RENAME_LOADS-1:0] rn1_hit;
  obl_dist_t          [ RENAME_LOADS-1:0] rn1_distance;
  obl_conf_t          [ RENAME_LOADS-1:0] rn1_confidence;

  // RN2
  obl_ssn_t                               rn2_drained_ssn_q;
  logic                                   rn2_valid_q;
  logic                                   rn2_live;
  obl_rename_group_t                      rn2_group_q;
  obl_ssn_t           [ RENAME_WIDTH-1:0] rn2_ssn_q;
  obl_load_probe_t    [ RENAME_LOADS-1:0] rn2_probe_q;
  obl_share_count_t   [ RENAME_LOADS-1:0] rn2_live_count;
  logic               [ RENAME_LOADS-1:0] rn2_candidate;
  logic               [ RENAME_LOADS-1:0] rn2_share_full;
  obl_load_decision_t [ RENAME_LOADS-1:0] rn2_decision;
  logic               [ RENAME_LOADS-1:0] rn2_bypass;
  obl_preg_t          [ RENAME_LOADS-1:0] rn2_bypass_tag;
  obl_slot_t          [ RENAME_LOADS-1:0] rn2_bypass_slot;
  logic               [ RENAME_WIDTH-1:0] rn2_alloc_valid;
  obl_preg_t          [ RENAME_WIDTH-1:0] rn2_alloc_tag;
  logic               [   CKPT_COUNT-1:0] rn2_ckpt_save;
  obl_slot_t          [   CKPT_COUNT-1:0] rn2_ckpt_slot;
  obl_outcome_e       [ RENAME_WIDTH-1:0] rn2_outcome;

  // Slot of the youngest store older than a load, from the tail and the number
  // of the group's stores ahead of the load
  function automatic obl_srq_pointer_t srq_offset(obl_srq_pointer_t index, obl_count_t stores);
    logic [SRQ_POINTER_W:0] sum;
    if (stores == '0) begin
      sum = (index == '0) ? (SRQ_POINTER_W + 1)'(SRQ_ENTRIES - 1) : {1'b0, index} - 1'b1;
    end else begin
      sum = {1'b0, index} + (SRQ_POINTER_W + 1)'(stores) - 1'b1;
      if (sum >= (SRQ_POINTER_W + 1)'(SRQ_ENTRIES)) begin
        sum = sum - (SRQ_POINTER_W + 1)'(SRQ_ENTRIES);
      end
    end
    return sum[SRQ_POINTER_W-1:0];
  endfunction

  assign kill = core_lsu_squash.valid || cmt_all_flush_c8.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (!active_q) begin
      active_q <= 1'b1;
    end
  end

  // RN0 group decode
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn0_is_store[k] = core_lsu_rename_group_rn0[k].valid &&
                        (core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_STORE ||
                         core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_SC ||
                         core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_AMO);
      rn0_is_load[k]  = core_lsu_rename_group_rn0[k].valid &&
                        core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_LOAD;
      rn0_stores_before[k] = '0;
      for (int j = 0; j < k; j++) begin
        rn0_stores_before[k] += obl_count_t'(rn0_is_store[j]);
      end
    end
    rn0_group_stores = rn0_stores_before[RENAME_WIDTH-1] +
                       obl_count_t'(rn0_is_store[RENAME_WIDTH-1]);
  end

  // Slot of each load and store rank
  always_comb begin
    obl_count_t loads_seen;
    obl_count_t stores_seen;
    loads_seen             = '0;
    stores_seen            = '0;
    rn0_load_valid         = '0;
    rn0_load_slot          = '0;
    rn0_load_stores_before = '0;
    rn0_store_valid        = '0;
    rn0_store_slot         = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      for (int r = 0; r < RENAME_LOADS; r++) begin
        if (rn0_is_load[k] && loads_seen == obl_count_t'(r)) begin
          rn0_load_valid[r]         = 1'b1;
          rn0_load_slot[r]          = obl_slot_t'(k);
          rn0_load_stores_before[r] = rn0_stores_before[k];
        end
      end
      for (int s = 0; s < RENAME_STORES; s++) begin
        if (rn0_is_store[k] && stores_seen == obl_count_t'(s)) begin
          rn0_store_valid[s] = 1'b1;
          rn0_store_slot[s]  = obl_slot_t'(k);
        end
      end
      loads_seen += obl_count_t'(rn0_is_load[k]);
      stores_seen += obl_count_t'(rn0_is_store[k]);
    end
  end

  // SRQ slot of the nearest older store of each load
  always_comb begin
    for (int r = 0; r < RENAME_LOADS; r++) begin
      rn0_load_base[r] = srq_offset(srq_tail, rn0_load_stores_before[r]);
    end
  end

  // SRQ entries of the group's stores
  always_comb begin
    for (int s = 0; s < RENAME_STORES; s++) begin
      rn0_store_entry[s].data_tag = core_lsu_rename_group_rn0[rn0_store_slot[s]].data_tag;
      rn0_store_entry[s].size = core_lsu_rename_group_rn0[rn0_store_slot[s]].attr.size;
      rn0_store_entry[s].offset   =
          core_lsu_rename_group_rn0[rn0_store_slot[s]].imm[GRANULE_OFFSET_W-1:0];
      rn0_store_entry[s].kind = core_lsu_rename_group_rn0[rn0_store_slot[s]].attr.kind;
      rn0_store_entry[s].is_fp = core_lsu_rename_group_rn0[rn0_store_slot[s]].attr.is_fp;
    end
  end

  // Branch checkpoints, the youngest slot wins
  always_comb begin
    rn0_ckpt_save   = '0;
    rn0_ckpt_stores = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (fire && core_lsu_rename_group_rn0[k].valid && core_lsu_rename_group_rn0[k].ckpt_valid) begin
        rn0_ckpt_save[core_lsu_rename_group_rn0[k].ckpt_id[CKPT_INDEX_W-1:0]] = 1'b1;
        rn0_ckpt_stores[core_lsu_rename_group_rn0[k].ckpt_id[CKPT_INDEX_W-1:0]] =
            rn0_stores_before[k] + obl_count_t'(rn0_is_store[k]);
      end
    end
  end

  // Ready and fire
  assign in_flight = ssn_rename_ssn - ssn_commit_ssn;
  assign srq_room = in_flight + SSN_W'(rn0_group_stores) <= SSN_W'(SRQ_ENTRIES);

  // A stalled or sweeping predictor makes no lookup, and the stall leaves its
  // training queues the RAM cycles they need to drain.
  assign lsu_core_rename_ready_rn0 = active_q && !kill && srq_room && !pred_ren_stall &&
                                     !pred_ren_busy;
  assign fire = core_lsu_rename_valid_rn0 && lsu_core_rename_ready_rn0;
  assign ren_ssn_fire_rn0 = fire;
  assign ren_csr_stall = core_lsu_rename_valid_rn0 && !lsu_core_rename_ready_rn0;

  obl_srq #(
      .SRQ_ENTRIES(SRQ_ENTRIES),
      .CKPT_COUNT (CKPT_COUNT)
  ) u_srq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_valid (rn0_store_valid & {RENAME_STORES{fire}}),
      .alloc_entry (rn0_store_entry),
      .ckpt_save   (rn0_ckpt_save),
      .ckpt_stores (rn0_ckpt_stores),
      .restore     (core_lsu_squash.valid),
      .restore_ckpt(core_lsu_squash.ckpt_id[CKPT_INDEX_W-1:0]),
      .flush       (cmt_all_flush_c8.valid),
      .retire_count(cmt_all_store_retire_c8),
      .read_index  (rn1_read_index),
      .read_entry  (rn1_read_entry),
      .tail        (srq_tail)
  );

  // RN1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_valid_q <= 1'b0;
    end else begin
      rn1_valid_q <= fire;
    end
  end

  // The RN1 group loads every cycle, because RN2 takes it only behind
  // rn1_valid_q and an enable would put a mux on each of its 1,000 bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_group_q              <= '0;
      rn1_ssn_q                <= '0;
      rn1_load_valid_q         <= '0;
      rn1_load_slot_q          <= '0;
      rn1_load_base_q          <= '0;
      rn1_load_stores_before_q <= '0;
      rn1_store_slot_q         <= '0;
    end else begin
      rn1_group_q              <= core_lsu_rename_group_rn0;
      rn1_ssn_q                <= ssn_ren_slot_ssn_rn0;
      rn1_load_valid_q         <= rn0_load_valid;
      rn1_load_slot_q          <= rn0_load_slot;
      rn1_load_base_q          <= rn0_load_base;
      rn1_load_stores_before_q <= rn0_load_stores_before;
      rn1_store_slot_q         <= rn0_store_slot;
    end
  end

  // RN1 predicted store and SRQ slot
  always_comb begin
    for (int r = 0; r < RENAME_LOADS; r++) begin
      // A load without a destination register is never bypassed, because no
      // mapping of it would ever release a shared reference.
      rn1_hit[r]        = pred_ren_result_rn1[rn1_load_slot_q[r]].hit &&
                          rn1_group_q[rn1_load_slot_q[r]].dest_valid;
      rn1_distance[r] = pred_ren_result_rn1[rn1_load_slot_q[r]].distance;
      rn1_confidence[r] = pred_ren_result_rn1[rn1_load_slot_q[r]].confidence;
    end
  end

  always_comb begin
    for (int r = 0; r < RENAME_LOADS; r++) begin
      logic [SRQ_POINTER_W:0] index_diff;

      // A distance past the SRQ size names a retired store, so the read is moot
      index_diff = {1'b0, rn1_load_base_q[r]} - {1'b0, rn1_distance[r][SRQ_POINTER_W-1:0]};
      if (index_diff[SRQ_POINTER_W]) begin
        index_diff = index_diff + (SRQ_POINTER_W + 1)'(SRQ_ENTRIES);
      end
      if (rn1_distance[r] >= DIST_W'(SRQ_ENTRIES)) begin
        rn1_read_index[r] = '0;
      end else begin
        rn1_read_index[r] = index_diff[SRQ_POINTER_W-1:0];
      end
    end
  end

  always_comb begin
    for (int r = 0; r < RENAME_LOADS; r++) begin
      logic [STORE_RANK_W-1:0] store_rank;
      store_rank = STORE_RANK_W'(rn1_load_stores_before_q[r] - obl_count_t'(1) -
                                 obl_count_t'(rn1_distance[r]));

      rn1_probe[r].valid = rn1_load_valid_q[r];
      rn1_probe[r].slot = rn1_load_slot_q[r];
      rn1_probe[r].predicted = rn1_load_valid_q[r] && rn1_hit[r];
      rn1_probe[r].confidence = rn1_confidence[r];
      rn1_probe[r].pred_ssn = rn1_ssn_q[rn1_load_slot_q[r]] - SSN_W'(rn1_distance[r]);
      rn1_probe[r].in_group = DIST_W'(rn1_load_stores_before_q[r]) > rn1_distance[r];
      rn1_probe[r].store_slot = rn1_store_slot_q[store_rank];
      rn1_probe[r].store = rn1_read_entry[r];
    end
  end

  // RN2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn2_valid_q <= 1'b0;
    end else begin
      rn2_valid_q <= rn1_valid_q && !kill;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn2_group_q <= '0;
      rn2_ssn_q   <= '0;
      rn2_probe_q <= '0;
    end else if (rn1_valid_q) begin
      rn2_group_q <= rn1_group_q;
      rn2_ssn_q   <= rn1_ssn_q;
      rn2_probe_q <= rn1_probe;
    end
  end

  assign rn2_live = rn2_valid_q && !kill;

  // RN2 compares with SSN_drained as it stood a cycle earlier, because the path
  // from the SB head through the decision into the sharing counters is too long
  // for one cycle. SSN_drained never moves back, so a store that drained in the
  // last cycle only turns its normal load into a delayed one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn2_drained_ssn_q <= '0;
    end else begin
      rn2_drained_ssn_q <= sb_drained_ssn;
    end
  end

  // RN2 decisions. A load counts the earlier loads of its group that would
  // share the same register, so the live count never passes its maximum.
  for (genvar r = 0; r < RENAME_LOADS; r++) begin : g_decide
    obl_size_e                         load_size;
    logic                              load_is_fp;
    logic       [GRANULE_OFFSET_W-1:0] load_offset;
    obl_count_t                        earlier;

    assign load_size   = rn2_group_q[rn2_probe_q[r].slot].attr.size;
    assign load_is_fp  = rn2_group_q[rn2_probe_q[r].slot].attr.is_fp;
    assign load_offset = rn2_group_q[rn2_probe_q[r].slot].imm[GRANULE_OFFSET_W-1:0];

    always_comb begin
      earlier = '0;
      for (int j = 0; j < r; j++) begin
        earlier += obl_count_t'(rn2_candidate[j] &&
                                rn2_probe_q[j].store.data_tag == rn2_probe_q[r].store.data_tag);
      end
    end

    assign rn2_share_full[r] = {1'b0, rn2_live_count[r]} + (SHARE_COUNT_W + 1)'(earlier) >=
                               (SHARE_COUNT_W + 1)'(SHARE_LIVE_MAX);

    obl_rename_decide u_decide (
        .probe      (rn2_probe_q[r]),
        .load_size  (load_size),
        .load_is_fp (load_is_fp),
        .load_offset(load_offset),
        .commit_ssn (ssn_commit_ssn),
        .drained_ssn(rn2_drained_ssn_q),
        .share_full (rn2_share_full[r]),
        .candidate  (rn2_candidate[r]),
        .decision   (rn2_decision[r])
    );

    assign rn2_bypass[r]      = rn2_live && rn2_decision[r].bypass;
    assign rn2_bypass_tag[r]  = rn2_decision[r].bypass_tag;
    assign rn2_bypass_slot[r] = rn2_probe_q[r].slot;
  end

  // Results
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      obl_rename_result_t result;
      result                    = '0;

      result.valid              = rn2_live && rn2_group_q[k].valid;
      result.outcome            = OBL_OUTCOME_NORMAL;
      result.payload.attr       = rn2_group_q[k].attr;
      result.payload.pc         = rn2_group_q[k].pc;
      result.payload.history    = rn2_group_q[k].history;
      result.payload.imm        = rn2_group_q[k].imm;
      result.payload.base_tag   = rn2_group_q[k].base_tag;
      result.payload.data_tag   = rn2_group_q[k].data_tag;
      result.payload.dest_valid = rn2_group_q[k].dest_valid;
      result.payload.dest_tag   = rn2_group_q[k].dest_tag;
      result.payload.prev_tag   = rn2_group_q[k].prev_tag;
      result.payload.ssn        = rn2_ssn_q[k];
      result.payload.outcome    = OBL_OUTCOME_NORMAL;

      for (int r = 0; r < RENAME_LOADS; r++) begin
        if (rn2_probe_q[r].valid && rn2_probe_q[r].slot == obl_slot_t'(k)) begin
          result.outcome          = rn2_decision[r].outcome;
          result.payload.outcome  = rn2_decision[r].outcome;
          result.payload.pred_ssn = rn2_probe_q[r].predicted ? rn2_probe_q[r].pred_ssn : '0;
          if (rn2_decision[r].bypass) begin
            result.bypass_in_group      = rn2_probe_q[r].in_group;
            result.bypass_slot          = rn2_probe_q[r].in_group ? rn2_probe_q[r].store_slot : '0;
            result.bypass_tag           = rn2_decision[r].bypass_tag;
            result.payload.bypass_shift = rn2_decision[r].shift;
          end
          if (rn2_decision[r].outcome == OBL_OUTCOME_DIRECT) begin
            result.payload.dest_tag = rn2_decision[r].bypass_tag;
          end
          if (rn2_decision[r].outcome == OBL_OUTCOME_EXTRACT) begin
            result.payload.extract_valid = 1'b1;
            result.payload.extract_tag   = rn2_decision[r].bypass_tag;
          end
        end
      end

      rn2_outcome[k]                = result.outcome;
      lsu_core_rename_result_rn2[k] = result;
    end
  end

  // Counter updates of the group in RN2
  always_comb begin
    rn2_ckpt_save = '0;
    rn2_ckpt_slot = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn2_alloc_valid[k] = rn2_live && rn2_group_q[k].valid && rn2_group_q[k].dest_valid &&
                           rn2_outcome[k] != OBL_OUTCOME_DIRECT;
      rn2_alloc_tag[k] = rn2_group_q[k].dest_tag;
      if (rn2_live && rn2_group_q[k].valid && rn2_group_q[k].ckpt_valid) begin
        rn2_ckpt_save[rn2_group_q[k].ckpt_id[CKPT_INDEX_W-1:0]] = 1'b1;
        rn2_ckpt_slot[rn2_group_q[k].ckpt_id[CKPT_INDEX_W-1:0]] = obl_slot_t'(k);
      end
    end
  end

  obl_share_counters #(
      .PREG_COUNT(PREG_COUNT),
      .CKPT_COUNT(CKPT_COUNT)
  ) u_share_counters (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bypass_valid (rn2_bypass),
      .bypass_tag   (rn2_bypass_tag),
      .bypass_slot  (rn2_bypass_slot),
      .alloc_valid  (rn2_alloc_valid),
      .alloc_tag    (rn2_alloc_tag),
      .ckpt_save    (rn2_ckpt_save),
      .ckpt_slot    (rn2_ckpt_slot),
      .restore      (core_lsu_squash.valid),
      .restore_ckpt (core_lsu_squash.ckpt_id[CKPT_INDEX_W-1:0]),
      .flush        (cmt_all_flush_c8.valid),
      .release_tag  (cmt_ren_release_c8),
      .retire_bypass(cmt_ren_bypass_retire_c8),
      .query_tag    (rn2_bypass_tag),
      .query_live   (rn2_live_count),
      .free_tag     (lsu_core_free)
  );

  // Event counts
  always_comb begin
    ren_csr_bypass_direct  = '0;
    ren_csr_bypass_extract = '0;
    ren_csr_delayed        = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (lsu_core_rename_result_rn2[k].valid) begin
        ren_csr_bypass_direct += 2'(rn2_outcome[k] == OBL_OUTCOME_DIRECT);
        ren_csr_bypass_extract += 2'(rn2_outcome[k] == OBL_OUTCOME_EXTRACT);
        ren_csr_delayed += 2'(rn2_outcome[k] == OBL_OUTCOME_DELAYED);
      end
    end
  end

endmodule
