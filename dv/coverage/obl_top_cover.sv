// Cover points of the whole engine: bypass outcomes, events under a load, reset

module obl_top_cover
  import obl_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        rst_sync_n,
    input logic                                        core_lsu_rename_valid_rn0,
    input obl_rename_result_group_t                    lsu_core_rename_result_rn2,
    input obl_pred_result_t         [RENAME_WIDTH-1:0] pred_ren_result_rn1,
    input logic                     [RENAME_LOADS-1:0] pred_lookup_valid_rn1,
    input obl_slot_t                [RENAME_LOADS-1:0] pred_lookup_slot_rn1,
    input logic                     [RENAME_LOADS-1:0] pred_insensitive_lost_rn1,
    input logic                     [RENAME_LOADS-1:0] pred_sensitive_lost_rn1,
    input obl_commit_group_t                           rob_lsu_commit_c1,
    input obl_cmt_load_t       [COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4,
    input obl_evt_t            [COMMIT_LOAD_LANES-1:0] svw_ver_stamp_c4,
    input obl_l1_event_t                               l1_lsu_event,
    input logic                                        lsu_l1_event_ready,
    input logic                                        sb_empty
);

  typedef enum logic [1:0] {
    LOOKUP_NONE = 2'd0,
    LOOKUP_HIT  = 2'd1,
    LOOKUP_MISS = 2'd2,
    LOOKUP_LOST = 2'd3
  } lookup_e;

  // Only the pairs that the decision table can produce are bins. A miss is
  // never predicted, a lost lookup has confidence 0, an 8-byte load never
  // extracts and a narrow one never bypasses directly.
  covergroup obl_bypass_outcome_cg with function sample (obl_outcome_e outcome, obl_size_e size,
                                                         lookup_e lookup);
    cp_outcome_size: coverpoint {outcome, size} {
      bins direct_d = {{OBL_OUTCOME_DIRECT, OBL_SIZE_D}};
      bins extract_b = {{OBL_OUTCOME_EXTRACT, OBL_SIZE_B}};
      bins extract_h = {{OBL_OUTCOME_EXTRACT, OBL_SIZE_H}};
      bins extract_w = {{OBL_OUTCOME_EXTRACT, OBL_SIZE_W}};
      bins delayed_b = {{OBL_OUTCOME_DELAYED, OBL_SIZE_B}};
      bins delayed_h = {{OBL_OUTCOME_DELAYED, OBL_SIZE_H}};
      bins delayed_w = {{OBL_OUTCOME_DELAYED, OBL_SIZE_W}};
      bins delayed_d = {{OBL_OUTCOME_DELAYED, OBL_SIZE_D}};
      bins none_b = {{OBL_OUTCOME_NORMAL, OBL_SIZE_B}};
      bins none_h = {{OBL_OUTCOME_NORMAL, OBL_SIZE_H}};
      bins none_w = {{OBL_OUTCOME_NORMAL, OBL_SIZE_W}};
      bins none_d = {{OBL_OUTCOME_NORMAL, OBL_SIZE_D}};
    }
    cp_outcome_lookup: coverpoint {outcome, lookup} {
      bins direct_hit = {{OBL_OUTCOME_DIRECT, LOOKUP_HIT}};
      bins extract_hit = {{OBL_OUTCOME_EXTRACT, LOOKUP_HIT}};
      bins delayed_hit = {{OBL_OUTCOME_DELAYED, LOOKUP_HIT}};
      bins none_hit = {{OBL_OUTCOME_NORMAL, LOOKUP_HIT}};
      bins none_miss = {{OBL_OUTCOME_NORMAL, LOOKUP_MISS}};
      bins delayed_lost = {{OBL_OUTCOME_DELAYED, LOOKUP_LOST}};
      bins none_lost = {{OBL_OUTCOME_NORMAL, LOOKUP_LOST}};
    }
  endgroup

  covergroup obl_event_under_load_cg with function sample (logic eviction);
    cp_event: coverpoint eviction {
      bins invalidation = {1'b0};
      bins eviction = {1'b1};
    }
  endgroup

  obl_bypass_outcome_cg bypass_outcome = new;
  obl_event_under_load_cg event_under_load = new;

  // Lookup of each slot in RN1, seen with the outcome in RN2
  lookup_e [RENAME_WIDTH-1:0] lookup_rn1;
  lookup_e [RENAME_WIDTH-1:0] lookup_rn2_q;

  always_comb begin
    lookup_rn1 = {RENAME_WIDTH{LOOKUP_NONE}};
    for (int j = 0; j < RENAME_LOADS; j++) begin
      if (pred_lookup_valid_rn1[j]) begin
        if (pred_insensitive_lost_rn1[j] || pred_sensitive_lost_rn1[j]) begin
          lookup_rn1[pred_lookup_slot_rn1[j]] = LOOKUP_LOST;
        end else if (pred_ren_result_rn1[pred_lookup_slot_rn1[j]].hit) begin
          lookup_rn1[pred_lookup_slot_rn1[j]] = LOOKUP_HIT;
        end else begin
          lookup_rn1[pred_lookup_slot_rn1[j]] = LOOKUP_MISS;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    lookup_rn2_q <= lookup_rn1;
    if (rst_sync_n) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (lsu_core_rename_result_rn2[k].valid &&
            lsu_core_rename_result_rn2[k].payload.attr.kind == OBL_KIND_LOAD &&
            lookup_rn2_q[k] != LOOKUP_NONE) begin
          bypass_outcome.sample(lsu_core_rename_result_rn2[k].outcome,
                                lsu_core_rename_result_rn2[k].payload.attr.size, lookup_rn2_q[k]);
        end
      end
    end
  end

  // Invalidation or eviction between a load's L1 read and its commit. The
  // stamp term of verify fires for a cache-reading load in C4, and the last
  // report we saw for its line tells which kind it was.
  bit last_eviction[obl_line_t];

  always @(posedge clk_i) begin
    if (rst_sync_n) begin
      for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
        obl_line_t line;
        line = LINE_ADDR_W'(cmt_ver_load_c4[lane].granule >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
        if (cmt_ver_load_c4[lane].valid && !cmt_ver_load_c4[lane].fault &&
            (cmt_ver_load_c4[lane].outcome == OBL_OUTCOME_NORMAL ||
             cmt_ver_load_c4[lane].outcome == OBL_OUTCOME_DELAYED) &&
            obl_ssn_newer(svw_ver_stamp_c4[lane], cmt_ver_load_c4[lane].ref_evt) &&
            last_eviction.exists(line)) begin
          event_under_load.sample(last_eviction[line]);
        end
      end
      if (l1_lsu_event.valid && lsu_l1_event_ready) begin
        last_eviction[l1_lsu_event.line] = l1_lsu_event.eviction;
      end
    end
  end

  // Reset while stores wait in the SB or ops are offered to rename or commit
  logic traffic;

  assign traffic = !sb_empty || core_lsu_rename_valid_rn0 || rob_lsu_commit_c1[0].valid;

  c_reset_mid_traffic: cover property (@(posedge clk_i) $fell(rst_ni) && $past(traffic));

endmodule

bind obl_top obl_top_cover u_top_cover (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .rst_sync_n               (rst_sync_n),
    .core_lsu_rename_valid_rn0(core_lsu_rename_valid_rn0),
    .lsu_core_rename_result_rn2(lsu_core_rename_result_rn2),
    .pred_ren_result_rn1      (pred_ren_result_rn1),
    .pred_lookup_valid_rn1    (u_bypass_pred.rn1_valid_q),
    .pred_lookup_slot_rn1     (u_bypass_pred.rn1_slot_q),
    .pred_insensitive_lost_rn1(u_bypass_pred.insensitive_lost_rn1),
    .pred_sensitive_lost_rn1  (u_bypass_pred.sensitive_lost_rn1),
    .rob_lsu_commit_c1        (rob_lsu_commit_c1),
    .cmt_ver_load_c4          (cmt_ver_load_c4),
    .svw_ver_stamp_c4         (svw_ver_stamp_c4),
    .l1_lsu_event             (l1_lsu_event),
    .lsu_l1_event_ready       (lsu_l1_event_ready),
    .sb_empty                 (sb_empty)
);
