// Load pipe assertions

module obl_load_pipe_chk
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    // Only some fields of the observed structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic                               issue_enable_q,
    input logic              [LOAD_PIPES-1:0] lsu_core_issue_ready_ld0,
    input logic              [LOAD_PIPES-1:0] dlb_lane_reentry_ld0,
    input logic              [LOAD_PIPES-1:0] lane_split_ld1,
    input obl_replay_t       [LOAD_PIPES-1:0] lsu_core_replay_ld2,
    input obl_tlb_req_t      [LOAD_PIPES-1:0] lsu_tlb_load_req_ld1,
    input obl_tlb_resp_t     [LOAD_PIPES-1:0] tlb_lsu_load_resp_ld2,
    input obl_l1_load_req_t  [LOAD_PIPES-1:0] lsu_l1_load_req_ld1,
    input obl_l1_load_resp_t [LOAD_PIPES-1:0] l1_lsu_load_resp_ld2,
    input logic              [           1:0] ld_csr_replays,

    input obl_flush_t                      cmt_all_flush_c8,
    input obl_complete_t  [LOAD_PIPES-1:0] lsu_core_complete_ld3,
    input logic           [LOAD_PIPES-1:0] lane_dlb_park_ld2,
    input obl_dlb_entry_t [LOAD_PIPES-1:0] lane_dlb_entry_ld2,
    input logic                            refetch_valid_q,
    input obl_rob_id_t                     refetch_rob_id_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  logic refetch_flush;
  logic refetch_other_flush;
  logic refetch_completed;

  assign refetch_flush = cmt_all_flush_c8.valid
                      && (cmt_all_flush_c8.cause == OBL_FLUSH_MISSPEC
                          || cmt_all_flush_c8.cause == OBL_FLUSH_REEXEC);
  assign refetch_other_flush = cmt_all_flush_c8.valid && !refetch_flush;

  always_comb begin
    refetch_completed = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].rob_id == refetch_rob_id_q) begin
        refetch_completed = refetch_valid_q;
      end
    end
  end

  // Refetch id
  a_refetch_set :
  assert property (refetch_flush |=> refetch_valid_q && refetch_rob_id_q == $past(
      cmt_all_flush_c8.rob_id
  ));

  a_refetch_cleared_by_flush :
  assert property (refetch_other_flush |=> !refetch_valid_q);

  a_refetch_cleared_by_completion :
  assert property (!cmt_all_flush_c8.valid && refetch_completed |=> !refetch_valid_q);

  a_refetch_held :
  assert property (!cmt_all_flush_c8.valid && !refetch_completed && refetch_valid_q
                   |=> refetch_valid_q && $stable(
      refetch_rob_id_q
  ));

  a_refetch_not_set :
  assert property (!refetch_flush && !refetch_valid_q |=> !refetch_valid_q);

  // Issue and re-entry
  a_reentry_one_pipe :
  assert property ($onehot0(dlb_lane_reentry_ld0));

  a_ready_after_reset :
  assert property (!issue_enable_q |-> lsu_core_issue_ready_ld0 == '0);

  a_replay_count :
  assert property (32'(ld_csr_replays) == $countones(
      {lsu_core_replay_ld2[1].valid, lsu_core_replay_ld2[0].valid}
  ));

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe
    a_ready_low_for_reentry :
    assert property (dlb_lane_reentry_ld0[p] |-> !lsu_core_issue_ready_ld0[p]);

    a_ready_low_for_split :
    assert property (lane_split_ld1[p] |-> !lsu_core_issue_ready_ld0[p] && !dlb_lane_reentry_ld0[p]);

    // Neighbours answer every lookup in the next cycle
    a_tlb_answers :
    assert property (lsu_tlb_load_req_ld1[p].valid |=> tlb_lsu_load_resp_ld2[p].valid);

    a_l1_answers :
    assert property (lsu_l1_load_req_ld1[p].valid |=> l1_lsu_load_resp_ld2[p].valid);

    // Deferred only for a fault or the load named by the refetch id
    a_deferred_reason :
    assert property (lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].deferred
                     |-> lsu_core_complete_ld3[p].fault
                         || (refetch_valid_q
                             && lsu_core_complete_ld3[p].rob_id == refetch_rob_id_q));

    a_refetch_never_parks :
    assert property (lane_dlb_park_ld2[p]
                     |-> !(refetch_valid_q && lane_dlb_entry_ld2[p].rob_id == refetch_rob_id_q));
  end

endmodule

bind obl_load_pipe obl_load_pipe_chk u_chk (.*);
