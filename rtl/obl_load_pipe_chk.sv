// Load pipe assertions

module obl_load_pipe_chk
  import obl_pkg::*;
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
    input logic              [           1:0] ld_csr_replays
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_reentry_one_pipe :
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
  end

endmodule

bind obl_load_pipe obl_load_pipe_chk u_chk (.*);
