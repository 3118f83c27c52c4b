// One out-of-order load pipe.
//
// LD0 takes the issue and reads the source register. In LD1 a load adds base
// and immediate and looks up the DTLB and L1, or parks if it is delayed and
// its store has not drained, and LD2 decides hit, replay or fault. LD3 aligns
// the data, writes the register and completes to the ROB. A load that crosses
// a granule passes LD1 twice with the high half's LD2 deciding for both, and a
// load issued with the refetch id makes no lookup and completes deferred.

module obl_load_lane
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Issue and re-entry
    input  obl_issue_t     core_lsu_issue_ld0,
    input  logic           lsu_core_issue_ready_ld0,
    input  logic           dlb_lane_reentry_ld0,
    input  obl_dlb_entry_t dlb_lane_entry_ld0,
    output logic           lane_split_ld1,

    // Register file
    output obl_preg_t      lsu_prf_load_read_tag_ld0,
    input  obl_data_t      prf_lsu_load_read_data_ld1,
    output obl_prf_write_t lsu_prf_load_write_ld3,

    // DTLB and L1
    output obl_tlb_req_t      lsu_tlb_load_req_ld1,
    input  obl_tlb_resp_t     tlb_lsu_load_resp_ld2,
    output obl_l1_load_req_t  lsu_l1_load_req_ld1,
    input  obl_l1_load_resp_t l1_lsu_load_resp_ld2,

    // Ordering references
    input obl_ssn_t sb_drained_ssn,
    input obl_evt_t svw_event_count,

    // Delayed-load buffer
    output logic           lane_dlb_park_ld2,
    output obl_dlb_entry_t lane_dlb_entry_ld2,
    input  logic           dlb_lane_grant_ld2,
    input  logic           dlb_lane_push_out_ld2,
    input  obl_rob_id_t    dlb_lane_push_out_rob_id_ld2,

    // Scheduler and ROB
    output obl_wakeup_t   lsu_core_wakeup_ld2,
    output obl_replay_t   lsu_core_replay_ld2,
    output obl_complete_t lsu_core_complete_ld3,

    // Refetch id
    input logic        ld_lane_refetch_valid,
    input obl_rob_id_t ld_lane_refetch_rob_id,

    // Squash and flush
    input logic        core_lsu_squash_valid,
    input obl_rob_id_t core_lsu_squash_rob_id,
    input logic        cmt_all_flush_valid_c8
);

  // LD1 state
  logic                                     ld1_valid_q;
  logic                                     ld1_valid_d;
  logic                                     ld1_load;
  obl_ld_op_t                               ld1_op_q;
  obl_ld_op_t                               ld1_op_d;
  obl_data_t                                ld1_operand_q;
  obl_data_t                                ld1_operand_d;

  // LD2 state. The re-entry and delayed flags are not used after LD1.
  logic                                     ld2_valid_q;
  logic                                     ld2_valid_d;
  /* verilator lint_off UNUSEDSIGNAL */
  obl_ld_op_t                               ld2_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  obl_data_t                                ld2_operand_q;
  obl_data_t                                ld2_operand_d;
  logic                                     ld2_park_q;
  logic                                     ld2_split_low_q;
  obl_ssn_t                                 ld2_ref_ssn_q;
  obl_ssn_t                                 ld2_ref_ssn_d;
  obl_evt_t                                 ld2_ref_evt_q;
  obl_evt_t                                 ld2_ref_evt_d;
  obl_ld_low_half_t                         low_half_q;
  obl_ld_low_half_t                         low_half_d;

  // LD3 state
  logic                                     ld3_valid_q;
  logic                                     ld3_valid_d;
  obl_rob_id_t                              ld3_rob_id_q;
  obl_preg_t                                ld3_dest_tag_q;
  logic                                     ld3_fault_q;
  logic                                     ld3_deferred_q;
  obl_exc_cause_e                           ld3_cause_q;
  obl_exc_cause_e                           ld3_cause_d;
  obl_ssn_t                                 ld3_ref_ssn_q;
  obl_evt_t                                 ld3_ref_evt_q;
  obl_data_t                                ld3_raw_low_q;
  obl_data_t                                ld3_raw_low_d;
  obl_data_t                                ld3_raw_high_q;
  obl_data_t                                ld3_raw_high_d;
  logic              [GRANULE_OFFSET_W-1:0] ld3_shift_q;
  logic              [GRANULE_OFFSET_W-1:0] ld3_shift_d;
  obl_size_e                                ld3_size_q;
  logic                                     ld3_is_unsigned_q;
  logic                                     ld3_is_fp_q;
  obl_data_t                                ld3_result;

  logic                                     issue_taken_ld0;
  logic                                     refetch_ld0;
  logic                                     kill_issue_ld0;
  logic                                     kill_reentry_ld0;
  logic                                     kill_ld1;
  logic                                     kill_ld2;
  logic                                     kill_ld3;

  obl_data_t                                base_ld1;
  obl_vaddr_t                               vaddr_ld1;
  logic              [GRANULE_OFFSET_W-1:0] offset_ld1;
  logic                                     park_ld1;
  logic                                     pass_ld1;
  logic                                     access_ld1;
  logic                                     high_pass_ld1;

  logic              [GRANULE_OFFSET_W-1:0] offset_ld2;
  logic                                     tlb_hit_ld2;
  logic                                     tlb_fault_ld2;
  obl_exc_cause_e                           tlb_cause_ld2;
  logic                                     l1_hit_ld2;
  logic                                     live_ld2;
  logic                                     parking_ld2;
  logic                                     hit_ld2;
  logic                                     wake_ld2;
  logic                                     fault_ld2;
  logic                                     refetch_ld2;
  logic                                     replay_ld2;
  obl_replay_cause_e                        replay_cause_ld2;

  // LD0 issue
  assign issue_taken_ld0 = core_lsu_issue_ld0.valid && lsu_core_issue_ready_ld0;
  assign kill_issue_ld0 = obl_ld_killed(
      core_lsu_squash_valid,
      core_lsu_squash_rob_id,
      cmt_all_flush_valid_c8,
      core_lsu_issue_ld0.rob_id
  );
  assign kill_reentry_ld0 = obl_ld_killed(
      core_lsu_squash_valid,
      core_lsu_squash_rob_id,
      cmt_all_flush_valid_c8,
      dlb_lane_entry_ld0.rob_id
  );
  assign lsu_prf_load_read_tag_ld0 = core_lsu_issue_ld0.src_tag;

  // The refetch id is compared here and carried as a flag, which keeps the
  // compare off the LD1 request path.
  assign refetch_ld0 = ld_lane_refetch_valid && !core_lsu_issue_ld0.is_extract
                    && core_lsu_issue_ld0.rob_id == ld_lane_refetch_rob_id;

  assign ld1_load = issue_taken_ld0 || dlb_lane_reentry_ld0 || high_pass_ld1;
  assign ld1_valid_d = (issue_taken_ld0 && !kill_issue_ld0)
                    || (dlb_lane_reentry_ld0 && !kill_reentry_ld0)
                    || high_pass_ld1;

  // A re-entering load already holds its address, so it enters LD1 with the
  // address as the operand and a zero base. A high half keeps the op in LD1
  // with 8 as the operand.
  always_comb begin
    ld1_op_d      = ld1_op_q;
    ld1_operand_d = ld1_operand_q;
    if (high_pass_ld1) begin
      ld1_op_d.split_high = 1'b1;
      ld1_op_d.delayed    = 1'b0;
      ld1_operand_d       = XLEN'(GRANULE_BYTES);
    end else if (dlb_lane_reentry_ld0) begin
      ld1_op_d.rob_id        = dlb_lane_entry_ld0.rob_id;
      ld1_op_d.reentry       = 1'b1;
      ld1_op_d.split_high    = 1'b0;
      ld1_op_d.is_extract    = 1'b0;
      ld1_op_d.size          = dlb_lane_entry_ld0.size;
      ld1_op_d.is_unsigned   = dlb_lane_entry_ld0.is_unsigned;
      ld1_op_d.is_fp         = dlb_lane_entry_ld0.is_fp;
      ld1_op_d.dest_tag      = dlb_lane_entry_ld0.dest_tag;
      ld1_op_d.delayed       = 1'b0;
      ld1_op_d.refetch       = 1'b0;
      ld1_op_d.pred_ssn      = dlb_lane_entry_ld0.pred_ssn;
      ld1_op_d.extract_shift = '0;
      ld1_operand_d          = dlb_lane_entry_ld0.vaddr;
    end else begin
      ld1_op_d.rob_id = core_lsu_issue_ld0.rob_id;
      ld1_op_d.reentry = 1'b0;
      ld1_op_d.split_high = 1'b0;
      ld1_op_d.is_extract = core_lsu_issue_ld0.is_extract;
      ld1_op_d.size = core_lsu_issue_ld0.attr.size;
      ld1_op_d.is_unsigned = core_lsu_issue_ld0.attr.is_unsigned;
      ld1_op_d.is_fp = core_lsu_issue_ld0.attr.is_fp;
      ld1_op_d.dest_tag = core_lsu_issue_ld0.dest_tag;
      ld1_op_d.delayed = core_lsu_issue_ld0.delayed && !core_lsu_issue_ld0.is_extract
                      && !refetch_ld0;
      ld1_op_d.refetch = refetch_ld0;
      ld1_op_d.pred_ssn = core_lsu_issue_ld0.pred_ssn;
      ld1_op_d.extract_shift = core_lsu_issue_ld0.extract_shift;
      ld1_operand_d = {{(XLEN - IMM_W) {core_lsu_issue_ld0.imm[IMM_W-1]}}, core_lsu_issue_ld0.imm};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld1_valid_q <= 1'b0;
    end else begin
      ld1_valid_q <= ld1_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld1_load) begin
      ld1_op_q      <= ld1_op_d;
      ld1_operand_q <= ld1_operand_d;
    end
  end

  // LD1 address and requests
  assign kill_ld1 = obl_ld_killed(
      core_lsu_squash_valid, core_lsu_squash_rob_id, cmt_all_flush_valid_c8, ld1_op_q.rob_id
  );

  // The high half adds 8 to the low half's granule address, which sits in
  // LD2 during this cycle. Sharing the one adder keeps a second adder and its
  // output mux off the request path.
  always_comb begin
    if (ld1_op_q.split_high) begin
      base_ld1 = {ld2_operand_q[VA_W-1:GRANULE_OFFSET_W], GRANULE_OFFSET_W'(0)};
    end else if (ld1_op_q.reentry) begin
      base_ld1 = '0;
    end else begin
      base_ld1 = prf_lsu_load_read_data_ld1;
    end
  end

  assign vaddr_ld1 = base_ld1 + ld1_operand_q;
  assign park_ld1 = ld1_op_q.delayed && obl_ssn_newer(ld1_op_q.pred_ssn, sb_drained_ssn);
  assign pass_ld1 = ld1_valid_q && !kill_ld1 && !ld1_op_q.is_extract && !park_ld1;
  assign access_ld1 = pass_ld1 && !ld1_op_q.refetch;

  // The split check adds only the low address bits, so the issue ready that
  // depends on it stays off the 64-bit add.
  assign offset_ld1 = base_ld1[GRANULE_OFFSET_W-1:0] + ld1_operand_q[GRANULE_OFFSET_W-1:0];
  assign lane_split_ld1 = ld1_valid_q && !ld1_op_q.is_extract && !ld1_op_q.split_high
                       && obl_ld_crosses(
      offset_ld1, ld1_op_q.size
  );
  assign high_pass_ld1 = lane_split_ld1 && pass_ld1;

  assign lsu_tlb_load_req_ld1.valid = access_ld1;
  assign lsu_tlb_load_req_ld1.vpn = vaddr_ld1[VA_W-1:PAGE_OFFSET_W];
  assign lsu_tlb_load_req_ld1.is_store = 1'b0;
  assign lsu_l1_load_req_ld1.valid = access_ld1;
  assign lsu_l1_load_req_ld1.vaddr = vaddr_ld1;

  // An extract op carries its source value in the address slot, and a high
  // half carries the low half's address for the byte merge.
  always_comb begin
    if (ld1_op_q.split_high) begin
      ld2_operand_d = ld2_operand_q;
    end else if (ld1_op_q.is_extract) begin
      ld2_operand_d = prf_lsu_load_read_data_ld1;
    end else begin
      ld2_operand_d = vaddr_ld1;
    end
  end

  // A split load keeps the older references of its two passes
  assign ld2_ref_ssn_d = ld1_op_q.split_high ? obl_ld_older_count(
      ld2_ref_ssn_q, sb_drained_ssn
  ) : sb_drained_ssn;
  assign ld2_ref_evt_d = ld1_op_q.split_high ? obl_ld_older_count(
      ld2_ref_evt_q, svw_event_count
  ) : svw_event_count;
  assign ld2_valid_d = ld1_valid_q && !kill_ld1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld2_valid_q <= 1'b0;
    end else begin
      ld2_valid_q <= ld2_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld2_valid_d) begin
      ld2_op_q        <= ld1_op_q;
      ld2_operand_q   <= ld2_operand_d;
      ld2_park_q      <= park_ld1;
      ld2_split_low_q <= high_pass_ld1;
      ld2_ref_ssn_q   <= ld2_ref_ssn_d;
      ld2_ref_evt_q   <= ld2_ref_evt_d;
    end
  end

  // LD2 translation and data of this pass
  assign kill_ld2 = obl_ld_killed(
      core_lsu_squash_valid, core_lsu_squash_rob_id, cmt_all_flush_valid_c8, ld2_op_q.rob_id
  );
  assign live_ld2 = ld2_valid_q && !kill_ld2;
  assign offset_ld2 = ld2_operand_q[GRANULE_OFFSET_W-1:0];
  assign tlb_hit_ld2 = tlb_lsu_load_resp_ld2.valid && tlb_lsu_load_resp_ld2.hit;
  assign tlb_fault_ld2 = tlb_lsu_load_resp_ld2.page_fault || tlb_lsu_load_resp_ld2.access_fault;
  assign tlb_cause_ld2 = tlb_lsu_load_resp_ld2.page_fault ? OBL_EXC_LOAD_PAGE : OBL_EXC_LOAD_ACCESS;
  assign l1_hit_ld2    = l1_lsu_load_resp_ld2.valid && l1_lsu_load_resp_ld2.hit
                      && (l1_lsu_load_resp_ld2.ppn == tlb_lsu_load_resp_ld2.ppn);

  // Low half held for the high half
  assign low_half_d.tlb_miss = !tlb_hit_ld2;
  assign low_half_d.fault = tlb_fault_ld2;
  assign low_half_d.cause = tlb_cause_ld2;
  assign low_half_d.l1_miss = !l1_hit_ld2;
  assign low_half_d.data = l1_lsu_load_resp_ld2.data;

  always_ff @(posedge clk_i) begin
    if (live_ld2 && ld2_split_low_q) begin
      low_half_q <= low_half_d;
    end
  end

  // LD2 hit, replay or fault. A high half decides for both halves, the low
  // half's translation first. A refetched load made no lookup, so it ignores
  // the responses and completes deferred.
  always_comb begin
    parking_ld2      = 1'b0;
    hit_ld2          = 1'b0;
    fault_ld2        = 1'b0;
    refetch_ld2      = 1'b0;
    replay_ld2       = 1'b0;
    replay_cause_ld2 = OBL_REPLAY_L1_MISS;
    ld3_cause_d      = tlb_cause_ld2;

    if (ld2_op_q.is_extract) begin
      hit_ld2 = 1'b1;
    end else if (ld2_park_q) begin
      parking_ld2      = 1'b1;
      replay_ld2       = !dlb_lane_grant_ld2;
      replay_cause_ld2 = OBL_REPLAY_DLB_FULL;
    end else if (ld2_split_low_q) begin
      // Low half, no result of its own
    end else if (ld2_op_q.refetch) begin
      refetch_ld2 = 1'b1;
    end else if (ld2_op_q.split_high && low_half_q.tlb_miss) begin
      replay_ld2       = 1'b1;
      replay_cause_ld2 = OBL_REPLAY_TLB_MISS;
    end else if (ld2_op_q.split_high && low_half_q.fault) begin
      fault_ld2   = 1'b1;
      ld3_cause_d = low_half_q.cause;
    end else if (!tlb_hit_ld2) begin
      replay_ld2       = 1'b1;
      replay_cause_ld2 = OBL_REPLAY_TLB_MISS;
    end else if (tlb_fault_ld2) begin
      fault_ld2 = 1'b1;
    end else if (!l1_hit_ld2 || (ld2_op_q.split_high && low_half_q.l1_miss)) begin
      replay_ld2       = 1'b1;
      replay_cause_ld2 = OBL_REPLAY_L1_MISS;
    end else begin
      hit_ld2 = 1'b1;
    end
  end

  assign wake_ld2 = live_ld2 && hit_ld2;

  assign lsu_core_wakeup_ld2.valid = wake_ld2;
  assign lsu_core_wakeup_ld2.tag = ld2_op_q.dest_tag;

  // A load pushed out of the buffer is reported on the port of the load that
  // took its entry, which has no replay of its own in that cycle.
  always_comb begin
    lsu_core_replay_ld2.valid  = (live_ld2 && replay_ld2) || dlb_lane_push_out_ld2;
    lsu_core_replay_ld2.rob_id = ld2_op_q.rob_id;
    lsu_core_replay_ld2.cause  = replay_cause_ld2;
    if (dlb_lane_push_out_ld2) begin
      lsu_core_replay_ld2.rob_id = dlb_lane_push_out_rob_id_ld2;
      lsu_core_replay_ld2.cause  = OBL_REPLAY_DLB_FULL;
    end
  end

  // Park request
  assign lane_dlb_park_ld2 = live_ld2 && parking_ld2;
  assign lane_dlb_entry_ld2.rob_id = ld2_op_q.rob_id;
  assign lane_dlb_entry_ld2.size = ld2_op_q.size;
  assign lane_dlb_entry_ld2.is_unsigned = ld2_op_q.is_unsigned;
  assign lane_dlb_entry_ld2.is_fp = ld2_op_q.is_fp;
  assign lane_dlb_entry_ld2.dest_tag = ld2_op_q.dest_tag;
  assign lane_dlb_entry_ld2.pred_ssn = ld2_op_q.pred_ssn;
  assign lane_dlb_entry_ld2.vaddr = ld2_operand_q;

  // LD3 capture. Only a split load puts bytes in the high granule.
  assign ld3_valid_d = live_ld2 && (hit_ld2 || fault_ld2 || refetch_ld2);
  assign ld3_shift_d = ld2_op_q.is_extract ? ld2_op_q.extract_shift : offset_ld2;

  always_comb begin
    ld3_raw_high_d = '0;
    if (ld2_op_q.is_extract) begin
      ld3_raw_low_d = ld2_operand_q;
    end else if (ld2_op_q.split_high) begin
      ld3_raw_low_d  = low_half_q.data;
      ld3_raw_high_d = l1_lsu_load_resp_ld2.data;
    end else begin
      ld3_raw_low_d = l1_lsu_load_resp_ld2.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld3_valid_q <= 1'b0;
    end else begin
      ld3_valid_q <= ld3_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ld3_valid_d) begin
      ld3_rob_id_q      <= ld2_op_q.rob_id;
      ld3_dest_tag_q    <= ld2_op_q.dest_tag;
      ld3_fault_q       <= fault_ld2;
      ld3_deferred_q    <= fault_ld2 || refetch_ld2;
      ld3_cause_q       <= ld3_cause_d;
      ld3_ref_ssn_q     <= ld2_ref_ssn_q;
      ld3_ref_evt_q     <= ld2_ref_evt_q;
      ld3_raw_low_q     <= ld3_raw_low_d;
      ld3_raw_high_q    <= ld3_raw_high_d;
      ld3_shift_q       <= ld3_shift_d;
      ld3_size_q        <= ld2_op_q.size;
      ld3_is_unsigned_q <= ld2_op_q.is_unsigned;
      ld3_is_fp_q       <= ld2_op_q.is_fp;
    end
  end

  // LD3 align, write and complete
  obl_load_align u_align (
      .raw_low_ld3    (ld3_raw_low_q),
      .raw_high_ld3   (ld3_raw_high_q),
      .byte_shift_ld3 (ld3_shift_q),
      .size_ld3       (ld3_size_q),
      .is_unsigned_ld3(ld3_is_unsigned_q),
      .is_fp_ld3      (ld3_is_fp_q),
      .result_ld3     (ld3_result)
  );

  assign kill_ld3 = obl_ld_killed(
      core_lsu_squash_valid, core_lsu_squash_rob_id, cmt_all_flush_valid_c8, ld3_rob_id_q
  );

  assign lsu_prf_load_write_ld3.valid = ld3_valid_q && !kill_ld3 && !ld3_deferred_q;
  assign lsu_prf_load_write_ld3.tag = ld3_dest_tag_q;
  assign lsu_prf_load_write_ld3.data = ld3_result;

  assign lsu_core_complete_ld3.valid = ld3_valid_q && !kill_ld3;
  assign lsu_core_complete_ld3.rob_id = ld3_rob_id_q;
  assign lsu_core_complete_ld3.fault = ld3_fault_q;
  assign lsu_core_complete_ld3.deferred = ld3_deferred_q;
  assign lsu_core_complete_ld3.cause = ld3_cause_q;
  assign lsu_core_complete_ld3.ref_ssn = ld3_ref_ssn_q;
  assign lsu_core_complete_ld3.ref_evt = ld3_ref_evt_q;

endmodule
