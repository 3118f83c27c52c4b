// Distance-based store-load bypass predictor
//
// We look up the first three loads of a rename group in RN0 in a
// path-insensitive table, indexed by PC, and a path-sensitive one, indexed by
// PC and branch history. In RN1 a path-sensitive hit wins when it is saturated
// or names a nearer store, otherwise the path-insensitive hit does. Retiring
// loads train both tables through a queue per table. A full queue drops
// requests instead of stalling rename, and after a flush rename waits until
// every queued request is written, so a refetched load sees its own training.

module obl_bypass_pred
  import obl_pkg::*;
  import obl_bypass_pred_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      core_lsu_rename_valid_rn0,
    // Only valid, kind, PC and history of each op matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_rename_group_t                         core_lsu_rename_group_rn0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      ren_ssn_fire_rn0,
    input  obl_train_req_t    [COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8,
    // Only the valid bit of the flush and the enable bit of the control register matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_flush_t                                cmt_all_flush_c8,
    input  obl_csr_ctrl_t                             csr_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output obl_pred_result_t  [     RENAME_WIDTH-1:0] pred_ren_result_rn1,
    output logic                                      pred_ren_stall,
    output logic                                      pred_ren_busy
);

  typedef logic [SLOT_W-1:0] load_count_t;

  // Reset sweep
  logic                                        busy_q;
  obl_pred_set_index_t                         sweep_set_q;

  // RN0 lookups
  logic                                        lookup_enable_rn0;
  logic                [     RENAME_WIDTH-1:0] rn0_is_load;
  logic                [      PRED_COPIES-1:0] rn0_load_valid;
  obl_slot_t           [      PRED_COPIES-1:0] rn0_load_slot;
  logic                [      PRED_COPIES-1:0] rn0_lookup;
  obl_pred_set_index_t [      PRED_COPIES-1:0] rn0_insensitive_set;
  obl_pred_tag_t       [      PRED_COPIES-1:0] rn0_insensitive_tag;
  obl_pred_set_index_t [      PRED_COPIES-1:0] rn0_sensitive_set;
  obl_pred_tag_t       [      PRED_COPIES-1:0] rn0_sensitive_tag;

  // RN1 results
  logic                [      PRED_COPIES-1:0] rn1_valid_q;
  obl_slot_t           [      PRED_COPIES-1:0] rn1_slot_q;
  logic                [      PRED_COPIES-1:0] insensitive_hit_rn1;
  logic                [      PRED_COPIES-1:0] insensitive_lost_rn1;
  obl_dist_t           [      PRED_COPIES-1:0] insensitive_distance_rn1;
  obl_conf_t           [      PRED_COPIES-1:0] insensitive_confidence_rn1;
  logic                [      PRED_COPIES-1:0] sensitive_hit_rn1;
  logic                [      PRED_COPIES-1:0] sensitive_lost_rn1;
  logic                [      PRED_COPIES-1:0] sensitive_first_rn1;
  obl_dist_t           [      PRED_COPIES-1:0] sensitive_distance_rn1;
  obl_conf_t           [      PRED_COPIES-1:0] sensitive_confidence_rn1;
  obl_pred_result_t    [      PRED_COPIES-1:0] rn1_load_result;

  // Training
  logic                [COMMIT_LOAD_LANES-1:0] train_valid;
  obl_pred_train_t     [COMMIT_LOAD_LANES-1:0] insensitive_request;
  obl_pred_train_t     [COMMIT_LOAD_LANES-1:0] sensitive_request;
  logic                                        insensitive_empty;
  logic                                        sensitive_empty;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  obl_pred_count_t                             insensitive_count;
  logic                                        insensitive_dropped;
  obl_pred_count_t                             sensitive_count;
  logic                                        sensitive_dropped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        queues_empty;
  logic                                        drain_q;

  // Reset sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b1;
      sweep_set_q <= '0;
    end else if (busy_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == obl_pred_set_index_t'(PRED_SETS - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Stall and busy
  assign queues_empty   = insensitive_empty && sensitive_empty;
  assign pred_ren_stall = drain_q && !queues_empty;
  assign pred_ren_busy  = busy_q;

  // Load slots of the group, LR excluded
  always_comb begin
    load_count_t loads_seen;
    loads_seen     = '0;
    rn0_load_valid = '0;
    rn0_load_slot  = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      rn0_is_load[k] = core_lsu_rename_group_rn0[k].valid &&
                       core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_LOAD;
      for (int j = 0; j < PRED_COPIES; j++) begin
        if (rn0_is_load[k] && loads_seen == load_count_t'(j)) begin
          rn0_load_valid[j] = 1'b1;
          rn0_load_slot[j]  = obl_slot_t'(k);
        end
      end
      loads_seen += load_count_t'(rn0_is_load[k]);
    end
  end

  // RN0 index and tag
  assign lookup_enable_rn0 = core_lsu_rename_valid_rn0 && csr_all_ctrl.predictor_enable &&
                             !busy_q && !pred_ren_stall;

  always_comb begin
    for (int j = 0; j < PRED_COPIES; j++) begin
      obl_vaddr_t   pc;
      obl_history_t history;
      pc                     = core_lsu_rename_group_rn0[rn0_load_slot[j]].pc;
      history                = core_lsu_rename_group_rn0[rn0_load_slot[j]].history;
      rn0_lookup[j]          = lookup_enable_rn0 && rn0_load_valid[j];
      rn0_insensitive_set[j] = obl_pred_pc_set(pc);
      rn0_insensitive_tag[j] = obl_pred_pc_tag(pc);
      rn0_sensitive_set[j]   = obl_pred_pc_set(pc) ^ obl_pred_history_set(history);
      rn0_sensitive_tag[j]   = obl_pred_pc_tag(pc) ^ obl_pred_history_tag(history);
    end
  end

  // RN1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rn1_valid_q <= '0;
      rn1_slot_q  <= '0;
    end else begin
      rn1_valid_q <= rn0_lookup & {PRED_COPIES{ren_ssn_fire_rn0}};
      if (ren_ssn_fire_rn0) begin
        rn1_slot_q <= rn0_load_slot;
      end
    end
  end

  // Tables
  obl_pred_table u_insensitive (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweep                (busy_q),
      .sweep_set            (sweep_set_q),
      .lookup_valid_rn0     (rn0_lookup),
      .lookup_set_rn0       (rn0_insensitive_set),
      .lookup_tag_rn0       (rn0_insensitive_tag),
      .lookup_hit_rn1       (insensitive_hit_rn1),
      .lookup_distance_rn1  (insensitive_distance_rn1),
      .lookup_confidence_rn1(insensitive_confidence_rn1),
      .lookup_lost_rn1      (insensitive_lost_rn1),
      .train_valid          (train_valid),
      .train_request        (insensitive_request),
      .train_priority       (cmt_all_flush_c8.valid),
      .queue_empty          (insensitive_empty),
      .queue_count          (insensitive_count),
      .queue_dropped        (insensitive_dropped)
  );

  obl_pred_table u_sensitive (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .sweep                (busy_q),
      .sweep_set            (sweep_set_q),
      .lookup_valid_rn0     (rn0_lookup),
      .lookup_set_rn0       (rn0_sensitive_set),
      .lookup_tag_rn0       (rn0_sensitive_tag),
      .lookup_hit_rn1       (sensitive_hit_rn1),
      .lookup_distance_rn1  (sensitive_distance_rn1),
      .lookup_confidence_rn1(sensitive_confidence_rn1),
      .lookup_lost_rn1      (sensitive_lost_rn1),
      .train_valid          (train_valid),
      .train_request        (sensitive_request),
      .train_priority       (cmt_all_flush_c8.valid),
      .queue_empty          (sensitive_empty),
      .queue_count          (sensitive_count),
      .queue_dropped        (sensitive_dropped)
  );

  // RN1 choice between the tables. A lookup that lost its port to training is
  // delayed on the nearest older store, which is always safe.
  always_comb begin
    for (int j = 0; j < PRED_COPIES; j++) begin
      sensitive_first_rn1[j] = sensitive_hit_rn1[j] &&
                               (!insensitive_hit_rn1[j] ||
                                sensitive_confidence_rn1[j] == PRED_CONF_MAX ||
                                sensitive_distance_rn1[j] < insensitive_distance_rn1[j]);
      rn1_load_result[j].hit = sensitive_hit_rn1[j] || insensitive_hit_rn1[j];
      rn1_load_result[j].path_sensitive = sensitive_first_rn1[j];
      if (sensitive_first_rn1[j]) begin
        rn1_load_result[j].distance   = sensitive_distance_rn1[j];
        rn1_load_result[j].confidence = sensitive_confidence_rn1[j];
      end else begin
        rn1_load_result[j].distance   = insensitive_distance_rn1[j];
        rn1_load_result[j].confidence = insensitive_confidence_rn1[j];
      end
      if (insensitive_lost_rn1[j] || sensitive_lost_rn1[j]) begin
        rn1_load_result[j] = '{hit: 1'b1, path_sensitive: 1'b0, distance: '0, confidence: '0};
      end
    end
  end

  always_comb begin
    pred_ren_result_rn1 = '0;
    for (int j = 0; j < PRED_COPIES; j++) begin
      if (rn1_valid_q[j]) begin
        pred_ren_result_rn1[rn1_slot_q[j]] = rn1_load_result[j];
      end
    end
  end

  // Training requests that can change an entry
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      logic wrong_bypass;
      wrong_bypass = cmt_pred_train_c8[l].bypassed && !cmt_pred_train_c8[l].bypass_correct;
      // A correct bypass came from a saturated entry with this distance, so it
      // would change nothing and is not queued.
      train_valid[l] = cmt_pred_train_c8[l].valid && !busy_q &&
                       csr_all_ctrl.predictor_enable && !cmt_pred_train_c8[l].bypass_correct &&
                       (cmt_pred_train_c8[l].dependence || wrong_bypass);

      insensitive_request[l].set = obl_pred_pc_set(cmt_pred_train_c8[l].pc);
      insensitive_request[l].tag = obl_pred_pc_tag(cmt_pred_train_c8[l].pc);
      insensitive_request[l].dependence = cmt_pred_train_c8[l].dependence;
      insensitive_request[l].distance = cmt_pred_train_c8[l].distance;
      insensitive_request[l].wrong_bypass = wrong_bypass;

      sensitive_request[l] = insensitive_request[l];
      sensitive_request[l].set = obl_pred_pc_set(cmt_pred_train_c8[l].pc) ^
          obl_pred_history_set(cmt_pred_train_c8[l].history);
      sensitive_request[l].tag = obl_pred_pc_tag(cmt_pred_train_c8[l].pc) ^
          obl_pred_history_tag(cmt_pred_train_c8[l].history);
    end
  end

  // Drain after a flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
    end else if (cmt_all_flush_c8.valid) begin
      drain_q <= !queues_empty || train_valid != '0;
    end else if (drain_q && queues_empty) begin
      drain_q <= 1'b0;
    end
  end

endmodule
