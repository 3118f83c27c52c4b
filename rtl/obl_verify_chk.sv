// Verify assertions: one verdict per load, commit port use and hold
//
// A shadow of C5 to C7 is rebuilt from the ports alone (loads in C4, hold
// and flush), so the verdict count does not rely on verify's own registers.

module obl_verify_chk
  import obl_pkg::*;
  import obl_verify_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */

    // Ports
    input obl_csr_ctrl_t                                csr_all_ctrl,
    input obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4,
    input obl_rob_mark_t                                mark_ver_aged,
    input obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c5,
    input obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c6,
    input obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c7,
    input obl_flush_t                                   cmt_all_flush_c8,
    input logic                                         ver_cmt_hold,
    input obl_verdict_t        [ COMMIT_LOAD_LANES-1:0] ver_cmt_verdict_c7,
    input obl_sb_search_req_t                           ver_sb_search_c5,
    input obl_l1_commit_req_t                           lsu_l1_commit_req_c5,
    input obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    input logic                [                   1:0] ver_csr_loads_reexec,

    // Internal state
    input ver_load_t         [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load_q,
    input ver_result_t       [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] result_q,
    input ver_svw_view_t     [COMMIT_LOAD_LANES-1:0]                        view_c5_q,
    input logic              [COMMIT_LOAD_LANES-1:0]                        need_c5,
    input obl_reexec_cause_e [COMMIT_LOAD_LANES-1:0]                        cause_c5,
    input logic              [COMMIT_LOAD_LANES-1:0]                        issued_c5,
    input logic                                                             hold,
    input logic                                                             retry_pending,
    input ver_read_t                                                        read_inflight
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Shadow of the load lanes in C5 to C7
  logic [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] shadow_q;
  logic [COMMIT_LOAD_LANES-1:0]                        load_valid_c4;
  logic                                                retry_active;
  logic [                  1:0]                        c5_waiting;
  logic                                                c5_hold;

  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      load_valid_c4[lane] = cmt_ver_load_c4[lane].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else if (cmt_all_flush_c8.valid) begin
      shadow_q <= '0;
    end else if (!ver_cmt_hold) begin
      shadow_q <= {shadow_q[VER_C6], shadow_q[VER_C5], load_valid_c4};
    end
  end

  assign retry_active = retry_pending || (read_inflight.valid && read_inflight.retry);
  assign c5_waiting   = 2'(need_c5[0] && !issued_c5[0]) + 2'(need_c5[1] && !issued_c5[1]);
  assign c5_hold      = c5_waiting > 2'(lsu_l1_commit_req_c5.valid && !retry_pending);

  for (genvar lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin : g_lane
    // Exactly one verdict for each load lane that leaves C7
    a_one_verdict :
    assert property (ver_cmt_verdict_c7[lane].valid == (shadow_q[VER_C7][lane] && !ver_cmt_hold));

    a_shadow_matches :
    assert property (load_q[VER_C7][lane].valid == shadow_q[VER_C7][lane]);

    a_verdict_has_data :
    assert property (                     ver_cmt_verdict_c7[lane].valid && ver_cmt_verdict_c7[lane].reexecuted |->
                     result_q[VER_C7][lane].done);

    a_flags_need_reexec :
    assert property (                     ver_cmt_verdict_c7[lane].valid &&
                     (ver_cmt_verdict_c7[lane].mismatch || ver_cmt_verdict_c7[lane].l1_miss) |->
                     ver_cmt_verdict_c7[lane].reexecuted &&
                     !(ver_cmt_verdict_c7[lane].mismatch && ver_cmt_verdict_c7[lane].l1_miss));

    // The oldest load waits for its fill instead
    a_miss_not_oldest :
    assert property (                     ver_cmt_verdict_c7[lane].valid && ver_cmt_verdict_c7[lane].l1_miss |->
                     !load_q[VER_C7][lane].oldest);

    // Neighbour: an oldest load has no older store left in C5 to C7
    for (genvar store = 0; store < COMMIT_STORE_LANES; store++) begin : g_store
      a_oldest_has_no_older_store :
      assert property (                       cmt_ver_load_c4[lane].valid && cmt_ver_load_c4[lane].oldest |->
                       !(cmt_ver_store_c5[store].valid &&
                         obl_rob_older(
          cmt_ver_store_c5[store].rob_id, cmt_ver_load_c4[lane].rob_id
      )) && !(cmt_ver_store_c6[store].valid && obl_rob_older(
          cmt_ver_store_c6[store].rob_id, cmt_ver_load_c4[lane].rob_id
      )) && !(cmt_ver_store_c7[store].valid && obl_rob_older(
          cmt_ver_store_c7[store].rob_id, cmt_ver_load_c4[lane].rob_id
      )));
    end

    // Filter
    logic bypass_c5;
    logic checked_c5;

    assign checked_c5 = load_q[VER_C5][lane].valid && !load_q[VER_C5][lane].fault;
    assign bypass_c5 = view_c5_q[lane].outcome == OBL_OUTCOME_DIRECT ||
        view_c5_q[lane].outcome == OBL_OUTCOME_EXTRACT;

    // REEXEC_ALL as it was in the load's last C4 cycle
    logic reexec_all_c5_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reexec_all_c5_q <= 1'b0;
      end else if (!ver_cmt_hold) begin
        reexec_all_c5_q <= csr_all_ctrl.reexec_all;
      end
    end

    a_reexec_all :
    assert property (checked_c5 && reexec_all_c5_q |-> need_c5[lane]);

    // The cause registered from C4 is the one C5 would compute from its view
    a_cause_registered :
    assert property (checked_c5 |-> cause_c5[lane] == ver_filter_cause(
        view_c5_q[lane],
        load_q[VER_C5][lane].granule,
        load_q[VER_C5][lane].offset,
        reexec_all_c5_q
    ));

    // The registered decision follows the cause, and only a checked load has one
    a_need_registered :
    assert property (need_c5[lane] == (cause_c5[lane] != OBL_REEXEC_NONE));

    a_need_checked :
    assert property (need_c5[lane] |-> checked_c5);

    // A load waiting in C5 keeps its decision, whatever CTRL does meanwhile
    a_mode_kept :
    assert property (ver_cmt_hold && !cmt_all_flush_c8.valid |=>
                     cause_c5[lane] == $past(cause_c5[lane]));

    c_mode_change_held :
    cover property (checked_c5 && ver_cmt_hold && csr_all_ctrl.reexec_all != reexec_all_c5_q);

    a_bypass_needs_log :
    assert property (                     checked_c5 && bypass_c5 && !need_c5[lane] |->
                     view_c5_q[lane].ssbf_ssn == view_c5_q[lane].pred_ssn &&
                     view_c5_q[lane].sal.valid && !view_c5_q[lane].sal.split &&
                     view_c5_q[lane].sal.granule == load_q[VER_C5][lane].granule);

    a_bypass_not_after_event :
    assert property (checked_c5 && bypass_c5 && !need_c5[lane] |-> !obl_ssn_newer(
        view_c5_q[lane].stamp, view_c5_q[lane].sal.evt
    ));

    c_bypass_kept :
    cover property (checked_c5 && bypass_c5 && !need_c5[lane]);

    // A cache-reading load at or before the older event mark in its last C4
    // cycle never keeps its value
    logic aged_c5_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aged_c5_q <= 1'b0;
      end else if (!ver_cmt_hold) begin
        aged_c5_q <= mark_ver_aged.valid &&
            !obl_rob_older(mark_ver_aged.rob_id, cmt_ver_load_c4[lane].rob_id);
      end
    end

    a_aged_view :
    assert property (checked_c5 |-> view_c5_q[lane].aged == aged_c5_q);

    a_aged_reexec :
    assert property (checked_c5 && !bypass_c5 && aged_c5_q |-> need_c5[lane]);

    c_aged_reexec :
    cover property (checked_c5 && !bypass_c5 && aged_c5_q && cause_c5[lane] == OBL_REEXEC_AGED);

    // Split loads are compared by the commit port and never reach verify
    a_no_split :
    assert property (cmt_ver_load_c4[lane].valid |-> !cmt_ver_load_c4[lane].split);
  end

  // Neighbour: lane 0 is the older load. The two halves of a split load share
  // one ROB id and come without a value to check.
  a_load_lane_order :
  assert property (cmt_ver_load_c4[0].valid && cmt_ver_load_c4[1].valid |-> obl_rob_older(
      cmt_ver_load_c4[0].rob_id, cmt_ver_load_c4[1].rob_id
  ) || (cmt_ver_load_c4[0].rob_id == cmt_ver_load_c4[1].rob_id && cmt_ver_load_c4[0].fault &&
        cmt_ver_load_c4[1].fault));

  // Commit port
  a_request_needed :
  assert property (lsu_l1_commit_req_c5.valid |-> retry_pending || |(need_c5 & ~issued_c5));

  a_search_with_read :
  assert property (                   ver_sb_search_c5.valid == lsu_l1_commit_req_c5.valid &&
                   (!lsu_l1_commit_req_c5.valid ||
                    ver_sb_search_c5.granule == lsu_l1_commit_req_c5.paddr[PA_W-1:GRANULE_OFFSET_W]));

  a_read_only :
  assert property (                   lsu_l1_commit_req_c5.valid |->
                   lsu_l1_commit_req_c5.op == OBL_L1_OP_READ &&
                   lsu_l1_commit_req_c5.size == OBL_SIZE_D);

  // Neighbour: the L1 answers every request in the next cycle
  a_answer_next_cycle :
  assert property (read_inflight.valid |-> l1_lsu_commit_resp_c6.valid);

  a_started_with_read :
  assert property (ver_csr_loads_reexec != 2'd0 |-> lsu_l1_commit_req_c5.valid && !retry_pending);

  // Hold
  // ver_cmt_hold comes from a register in the port, so these two compare it
  // with the rule worked out from the C5 state of the same cycle.
  a_hold_has_reason :
  assert property (ver_cmt_hold |-> retry_active || c5_hold);

  a_hold_reason_held :
  assert property (retry_active || c5_hold |-> ver_cmt_hold);

  // The commit pipe's copy of the hold register
  a_hold_copy :
  assert property (hold == ver_cmt_hold);

  // Two reads of one group cost exactly one cycle
  a_share_once :
  assert property (c5_hold && !retry_active |=> !c5_hold || retry_active);

  a_retry_lands_in_place :
  assert property (read_inflight.valid && !ver_cmt_hold |-> read_inflight.stage != VER_C7);

  c_pair_hold :
  cover property (c5_hold && !retry_active);

  c_retry :
  cover property (retry_pending);

  c_miss_verdict :
  cover property (ver_cmt_verdict_c7[1].valid && ver_cmt_verdict_c7[1].l1_miss);

  c_mismatch :
  cover property (ver_cmt_verdict_c7[0].valid && ver_cmt_verdict_c7[0].mismatch);

endmodule

bind obl_verify obl_verify_chk u_verify_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .csr_all_ctrl         (csr_all_ctrl),
    .cmt_ver_load_c4      (cmt_ver_load_c4),
    .mark_ver_aged        (mark_ver_aged),
    .cmt_ver_store_c5     (cmt_ver_store_c5),
    .cmt_ver_store_c6     (cmt_ver_store_c6),
    .cmt_ver_store_c7     (cmt_ver_store_c7),
    .cmt_all_flush_c8     (cmt_all_flush_c8),
    .ver_cmt_hold         (ver_cmt_hold),
    .ver_cmt_verdict_c7   (ver_cmt_verdict_c7),
    .ver_sb_search_c5     (ver_sb_search_c5),
    .lsu_l1_commit_req_c5 (lsu_l1_commit_req_c5),
    .l1_lsu_commit_resp_c6(l1_lsu_commit_resp_c6),
    .ver_csr_loads_reexec (ver_csr_loads_reexec),
    .load_q               (load_q),
    .result_q             (result_q),
    .view_c5_q            (view_c5_q),
    .need_c5              (need_c5),
    .cause_c5             (cause_c5),
    .issued_c5            (issued_c5),
    .hold                 (hold),
    .retry_pending        (retry_pending),
    .read_inflight        (read_inflight)
);
