// Load pipe lane assertions

module obl_load_lane_chk
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    // Only some fields of the observed structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input obl_issue_t     core_lsu_issue_ld0,
    input logic           issue_taken_ld0,
    input logic           kill_issue_ld0,
    input logic           lsu_core_issue_ready_ld0,
    input logic           dlb_lane_reentry_ld0,
    input logic           kill_reentry_ld0,
    input obl_dlb_entry_t dlb_lane_entry_ld0,

    input logic       ld1_valid_q,
    input obl_ld_op_t ld1_op_q,
    input logic       kill_ld1,
    input logic       park_ld1,
    input obl_vaddr_t vaddr_ld1,
    input logic       lane_split_ld1,
    input logic       high_pass_ld1,

    input logic                              ld2_valid_q,
    input obl_ld_op_t                        ld2_op_q,
    input obl_data_t                         ld2_operand_q,
    input logic                              ld2_split_low_q,
    input logic                              ld2_park_q,
    input obl_ssn_t                          ld2_ref_ssn_q,
    input logic                              kill_ld2,
    input logic                              kill_ld3,
    input logic                              ld3_valid_q,
    input obl_data_t                         ld3_raw_high_q,
    input logic       [GRANULE_OFFSET_W-1:0] ld3_shift_q,
    input obl_size_e                         ld3_size_q,

    input obl_tlb_req_t     lsu_tlb_load_req_ld1,
    input obl_l1_load_req_t lsu_l1_load_req_ld1,
    input logic             lane_dlb_park_ld2,
    input logic             dlb_lane_grant_ld2,
    input logic             dlb_lane_push_out_ld2,
    input obl_wakeup_t      lsu_core_wakeup_ld2,
    input obl_replay_t      lsu_core_replay_ld2,
    input obl_complete_t    lsu_core_complete_ld3,
    input obl_prf_write_t   lsu_prf_load_write_ld3,

    input logic        ld_lane_refetch_valid,
    input obl_rob_id_t ld_lane_refetch_rob_id
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // LD0 and LD1
  a_issue_or_reentry :
  assert property (!(issue_taken_ld0 && dlb_lane_reentry_ld0));

  a_reentry_reaches_ld1 :
  assert property (dlb_lane_reentry_ld0 && !kill_reentry_ld0
                   |=> ld1_valid_q && ld1_op_q.reentry
                       && ld1_op_q.rob_id == $past(
      dlb_lane_entry_ld0.rob_id
  ));

  a_requests_paired :
  assert property (lsu_tlb_load_req_ld1.valid == lsu_l1_load_req_ld1.valid);

  a_request_fields :
  assert property (lsu_tlb_load_req_ld1.valid
                   |-> !lsu_tlb_load_req_ld1.is_store
                       && lsu_tlb_load_req_ld1.vpn == lsu_l1_load_req_ld1.vaddr[VA_W-1:PAGE_OFFSET_W]
                       && lsu_l1_load_req_ld1.vaddr == vaddr_ld1);

  a_extract_no_access :
  assert property (ld1_valid_q && ld1_op_q.is_extract |-> !lsu_tlb_load_req_ld1.valid);

  a_park_no_access :
  assert property (park_ld1 |-> !lsu_tlb_load_req_ld1.valid);

  a_reentry_never_parks :
  assert property (ld1_valid_q && ld1_op_q.reentry |-> !park_ld1);

  // Split loads
  a_split_takes_slot :
  assert property (lane_split_ld1 |-> !lsu_core_issue_ready_ld0 && !dlb_lane_reentry_ld0);

  // The high half never splits again, so a pipe is busy one cycle at a time
  a_split_not_twice :
  assert property (lane_split_ld1 |=> !lane_split_ld1);

  a_extract_never_splits :
  assert property (ld1_valid_q && ld1_op_q.is_extract |-> !lane_split_ld1);

  a_high_pass_follows :
  assert property (high_pass_ld1
                   |=> ld1_valid_q && ld1_op_q.split_high && !ld1_op_q.delayed
                       && ld1_op_q.rob_id == $past(
      ld1_op_q.rob_id
  ));

  a_high_has_low_in_ld2 :
  assert property (ld1_valid_q && ld1_op_q.split_high
                   |-> ld2_valid_q && ld2_split_low_q && ld2_op_q.rob_id == ld1_op_q.rob_id);

  a_high_never_parks :
  assert property (ld1_valid_q && ld1_op_q.split_high |-> !park_ld1 && !lane_split_ld1);

  a_high_address :
  assert property (ld1_valid_q && ld1_op_q.split_high && !kill_ld1 && !ld1_op_q.refetch
                   |-> lsu_l1_load_req_ld1.valid
                       && lsu_l1_load_req_ld1.vaddr[GRANULE_OFFSET_W-1:0] == '0
                       && lsu_l1_load_req_ld1.vaddr == {
      ld2_operand_q[VA_W-1:GRANULE_OFFSET_W] + 1'b1, GRANULE_OFFSET_W'(0)
  });

  a_low_half_silent :
  assert property (ld2_valid_q && ld2_split_low_q
                   |-> !lsu_core_wakeup_ld2.valid && !lane_dlb_park_ld2
                       && (!lsu_core_replay_ld2.valid || dlb_lane_push_out_ld2));

  a_low_half_not_parked :
  assert property (ld2_valid_q && ld2_split_low_q |-> !ld2_park_q && !ld2_op_q.is_extract);

  // A split completion keeps the low half's references or older ones
  a_split_ref_ssn :
  assert property (ld2_valid_q && ld2_split_low_q && !kill_ld2
                   |=> ld2_valid_q && ld2_op_q.split_high && !obl_ssn_newer(
      ld2_ref_ssn_q, $past(ld2_ref_ssn_q)
  ));

  // Only a split load puts bytes in the high granule, and only it crosses
  a_high_raw_only_split :
  assert property (ld3_valid_q && !obl_ld_crosses(
      ld3_shift_q, ld3_size_q
  ) |-> ld3_raw_high_q == '0);

  // LD2 gives at most one result
  a_one_result_ld2 :
  assert property ($onehot0(
      {
        lsu_core_wakeup_ld2.valid,
        lsu_core_replay_ld2.valid && !dlb_lane_push_out_ld2,
        lane_dlb_park_ld2 && dlb_lane_grant_ld2
      }
  ));

  a_full_replay_cause :
  assert property (lsu_core_replay_ld2.valid && lsu_core_replay_ld2.cause == OBL_REPLAY_DLB_FULL
                   |-> lane_dlb_park_ld2 && (!dlb_lane_grant_ld2 || dlb_lane_push_out_ld2));

  a_push_out_needs_grant :
  assert property (dlb_lane_push_out_ld2
                   |-> lane_dlb_park_ld2 && dlb_lane_grant_ld2 && lsu_core_replay_ld2.valid
                       && lsu_core_replay_ld2.cause == OBL_REPLAY_DLB_FULL
                       && lsu_core_replay_ld2.rob_id != ld2_op_q.rob_id);

  a_wake_then_write :
  assert property (lsu_core_wakeup_ld2.valid
                   |=> kill_ld3 || (lsu_prf_load_write_ld3.valid
                                    && lsu_prf_load_write_ld3.tag == $past(
      lsu_core_wakeup_ld2.tag
  )));

  // LD3
  a_write_completes :
  assert property (lsu_prf_load_write_ld3.valid
                   |-> lsu_core_complete_ld3.valid && !lsu_core_complete_ld3.fault
                       && !lsu_core_complete_ld3.deferred);

  a_fault_deferred :
  assert property (lsu_core_complete_ld3.valid && lsu_core_complete_ld3.fault
                   |-> lsu_core_complete_ld3.deferred);

  // A deferred load leaves its register and its consumers to the commit write
  a_deferred_no_write :
  assert property (lsu_core_complete_ld3.valid && lsu_core_complete_ld3.deferred
                   |-> !lsu_prf_load_write_ld3.valid);

  a_deferred_not_woken :
  assert property (lsu_core_wakeup_ld2.valid
                   |=> !(lsu_core_complete_ld3.valid && lsu_core_complete_ld3.deferred));

  // Refetched loads
  a_refetch_marked :
  assert property (issue_taken_ld0 && !kill_issue_ld0 |=> ld1_valid_q && ld1_op_q.refetch == $past(
      ld_lane_refetch_valid && !core_lsu_issue_ld0.is_extract
          && core_lsu_issue_ld0.rob_id == ld_lane_refetch_rob_id
  ));

  a_refetch_not_reentry :
  assert property (ld1_valid_q && ld1_op_q.reentry |-> !ld1_op_q.refetch);

  a_refetch_no_access :
  assert property (ld1_valid_q && ld1_op_q.refetch
                   |-> !lsu_tlb_load_req_ld1.valid && !lsu_l1_load_req_ld1.valid && !park_ld1);

  a_refetch_passes_like_hit :
  assert property (ld1_valid_q && ld1_op_q.refetch && !kill_ld1 |=> ld2_valid_q);

  a_refetch_ld2_silent :
  assert property (ld2_valid_q && ld2_op_q.refetch
                   |-> !lsu_core_wakeup_ld2.valid && !lane_dlb_park_ld2
                       && !lsu_core_replay_ld2.valid);

  a_refetch_completes :
  assert property (ld2_valid_q && ld2_op_q.refetch && !ld2_split_low_q && !kill_ld2
                   |=> kill_ld3 || (lsu_core_complete_ld3.valid
                                    && lsu_core_complete_ld3.deferred
                                    && !lsu_core_complete_ld3.fault
                                    && lsu_core_complete_ld3.rob_id == $past(
      ld2_op_q.rob_id
  )));

  // Killed ops stay silent in the kill cycle
  a_killed_ld1_silent :
  assert property (ld1_valid_q && kill_ld1 |-> !lsu_tlb_load_req_ld1.valid);

  a_killed_ld2_silent :
  assert property (kill_ld2
                   |-> !lsu_core_wakeup_ld2.valid && !lsu_core_replay_ld2.valid
                       && !lane_dlb_park_ld2);

  a_killed_ld3_silent :
  assert property (kill_ld3 |-> !lsu_core_complete_ld3.valid && !lsu_prf_load_write_ld3.valid);

endmodule

bind obl_load_lane obl_load_lane_chk u_chk (.*);
