// Assertions of the bypass rename pipeline and SRQ

// The checkers sample the reset in disable iff, which Verilator reports as a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module obl_bypass_rename_chk
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned SRQ_ENTRIES = obl_pkg::SRQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_lsu_rename_valid_rn0,
    input obl_rename_group_t core_lsu_rename_group_rn0,
    input logic lsu_core_rename_ready_rn0,
    input obl_rename_result_group_t lsu_core_rename_result_rn2,
    input logic kill,
    input logic pred_ren_stall,
    input logic pred_ren_busy,
    input logic fire,
    input obl_ssn_t ssn_rename_ssn,
    input obl_ssn_t ssn_commit_ssn,
    input logic [SLOT_W-1:0] rn0_group_stores,
    input logic [RENAME_LOADS-1:0] rn0_load_valid,
    input logic [$clog2(SRQ_ENTRIES)-1:0] srq_tail,
    input logic [$clog2(SRQ_ENTRIES)-1:0] srq_head,
    input logic [RENAME_LOADS-1:0][$clog2(SRQ_ENTRIES)-1:0] rn1_read_index,
    input obl_ssn_t sb_drained_ssn,
    input obl_ssn_t rn2_drained_ssn_q,
    input logic rn2_live,
    input obl_load_probe_t [RENAME_LOADS-1:0] rn2_probe_q,
    input obl_load_decision_t [RENAME_LOADS-1:0] rn2_decision
);

  localparam int unsigned SRQ_POINTER_W = $clog2(SRQ_ENTRIES);
  localparam logic [SRQ_POINTER_W:0] SRQ_ENTRIES_COUNT = (SRQ_POINTER_W + 1)'(SRQ_ENTRIES);

  obl_ssn_t                   in_flight;
  logic     [SRQ_POINTER_W:0] srq_used;
  logic     [     SLOT_W-1:0] group_loads;

  assign in_flight = ssn_rename_ssn - ssn_commit_ssn;
  assign srq_used  = (srq_tail >= srq_head) ? {1'b0, srq_tail} - {1'b0, srq_head} :
                     {1'b0, srq_tail} + (SRQ_POINTER_W + 1)'(SRQ_ENTRIES) - {1'b0, srq_head};

  always_comb begin
    group_loads = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      group_loads += SLOT_W'(core_lsu_rename_group_rn0[k].valid &&
                             (core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_LOAD ||
                              core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_LR));
    end
  end

  a_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire == (core_lsu_rename_valid_rn0 && lsu_core_rename_ready_rn0));

  // Group limits
  a_group_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> group_loads <= SLOT_W'(RENAME_LOADS));

  a_group_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fire |-> rn0_group_stores <= SLOT_W'(RENAME_STORES));

  // Ready
  a_ready_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill |-> !lsu_core_rename_ready_rn0);

  a_ready_predictor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pred_ren_stall || pred_ren_busy |-> !lsu_core_rename_ready_rn0);

  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_rename_ready_rn0 |-> in_flight + SSN_W'(rn0_group_stores) <= SSN_W'(SRQ_ENTRIES));

  // SRQ pointers agree with the SSN counters
  a_srq_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    SSN_W'(srq_used) == ((in_flight == SSN_W'(SRQ_ENTRIES)) ? '0 : in_flight));

  a_srq_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, srq_tail} < SRQ_ENTRIES_COUNT && {1'b0, srq_head} < SRQ_ENTRIES_COUNT);

  for (genvar r = 0; r < RENAME_LOADS; r++) begin : g_read
    a_read_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      {1'b0, rn1_read_index[r]} < SRQ_ENTRIES_COUNT);
  end

  // Results exactly two cycles after the group, unless killed
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_result
    obl_rename_result_t result;

    assign result = lsu_core_rename_result_rn2[k];

    a_result_on_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire ##1 !kill ##1 !kill |-> result.valid == $past(
        core_lsu_rename_group_rn0[k].valid, 2
    ));

    a_result_only_after_fire :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result.valid |-> $past(
        fire, 2
    ) && !$past(
        kill
    ) && !kill);

    a_not_load_normal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result.valid && result.payload.attr.kind != OBL_KIND_LOAD |->
      result.outcome == OBL_OUTCOME_NORMAL);

    a_outcome_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result.valid |-> result.payload.outcome == result.outcome);

    a_extract_ref :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result.valid |-> result.payload.extract_valid == (result.outcome == OBL_OUTCOME_EXTRACT) &&
      (!result.payload.extract_valid || result.payload.extract_tag == result.bypass_tag));

    a_direct_mapping :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result.valid && result.outcome == OBL_OUTCOME_DIRECT |->
      result.payload.dest_tag == result.bypass_tag && result.payload.attr.size == OBL_SIZE_D);

    a_in_group_older :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result.valid && result.bypass_in_group |-> int'(result.bypass_slot) < k);
  end

  // SSN_drained stage into RN2
  a_drained_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> rn2_drained_ssn_q == $past(
      sb_drained_ssn
  ));

  a_drained_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !obl_ssn_newer(
      rn2_drained_ssn_q, sb_drained_ssn
  ));

  // The stale SSN_drained never makes a load normal or bypassed wrongly
  for (genvar r = 0; r < RENAME_LOADS; r++) begin : g_drained
    a_normal_drained :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rn2_live && rn2_probe_q[r].valid && rn2_probe_q[r].predicted &&
      rn2_decision[r].outcome == OBL_OUTCOME_NORMAL |->
      !obl_ssn_newer(
        rn2_probe_q[r].pred_ssn, sb_drained_ssn
    ));

    a_bypass_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rn2_live && rn2_decision[r].bypass |->
      obl_ssn_newer(
        rn2_probe_q[r].pred_ssn, sb_drained_ssn
    ) && obl_ssn_newer(
        rn2_probe_q[r].pred_ssn, ssn_commit_ssn
    ));
  end

  // Load ranks cover at most the group's loads
  a_load_ranks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> SLOT_W'($countones(
      rn0_load_valid
  )) <= group_loads);

endmodule

bind obl_bypass_rename obl_bypass_rename_chk #(
    .SRQ_ENTRIES(SRQ_ENTRIES)
) u_bypass_rename_chk (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .core_lsu_rename_valid_rn0 (core_lsu_rename_valid_rn0),
    .core_lsu_rename_group_rn0 (core_lsu_rename_group_rn0),
    .lsu_core_rename_ready_rn0 (lsu_core_rename_ready_rn0),
    .lsu_core_rename_result_rn2(lsu_core_rename_result_rn2),
    .kill                      (kill),
    .pred_ren_stall            (pred_ren_stall),
    .pred_ren_busy             (pred_ren_busy),
    .fire                      (fire),
    .ssn_rename_ssn            (ssn_rename_ssn),
    .ssn_commit_ssn            (ssn_commit_ssn),
    .rn0_group_stores          (rn0_group_stores),
    .rn0_load_valid            (rn0_load_valid),
    .srq_tail                  (srq_tail),
    .srq_head                  (u_srq.head_q),
    .rn1_read_index            (rn1_read_index),
    .sb_drained_ssn            (sb_drained_ssn),
    .rn2_drained_ssn_q         (rn2_drained_ssn_q),
    .rn2_live                  (rn2_live),
    .rn2_probe_q               (rn2_probe_q),
    .rn2_decision              (rn2_decision)
);
