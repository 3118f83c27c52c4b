// Out-of-order load pipes.
//
// Two identical 4-stage pipes execute cache-reading loads and extract ops,
// with a 4-cycle load-to-use on an L1 hit. Delayed loads whose predicted store
// has not drained wait in the delayed-load buffer, which sends them back into
// LD1 of a pipe by taking that pipe's issue slot for one cycle. A load that
// crosses a granule takes its own pipe's issue slot in the cycle after it
// enters, for its high half. Both pipes share the refetch id, the ROB id of
// the last load flushed for a mismatch or a re-execution miss, and the load
// issued again with that id completes deferred without touching the DTLB or L1.

module obl_load_pipe
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Scheduler
    input  obl_issue_t    [LOAD_PIPES-1:0] core_lsu_issue_ld0,
    output logic          [LOAD_PIPES-1:0] lsu_core_issue_ready_ld0,
    output obl_wakeup_t   [LOAD_PIPES-1:0] lsu_core_wakeup_ld2,
    output obl_replay_t   [LOAD_PIPES-1:0] lsu_core_replay_ld2,
    output obl_complete_t [LOAD_PIPES-1:0] lsu_core_complete_ld3,

    // Register file
    output obl_preg_t      [LOAD_PIPES-1:0] lsu_prf_load_read_tag_ld0,
    input  obl_data_t      [LOAD_PIPES-1:0] prf_lsu_load_read_data_ld1,
    output obl_prf_write_t [LOAD_PIPES-1:0] lsu_prf_load_write_ld3,

    // DTLB and L1
    output obl_tlb_req_t      [LOAD_PIPES-1:0] lsu_tlb_load_req_ld1,
    input  obl_tlb_resp_t     [LOAD_PIPES-1:0] tlb_lsu_load_resp_ld2,
    output obl_l1_load_req_t  [LOAD_PIPES-1:0] lsu_l1_load_req_ld1,
    input  obl_l1_load_resp_t [LOAD_PIPES-1:0] l1_lsu_load_resp_ld2,

    // Ordering references
    input obl_ssn_t sb_drained_ssn,
    input obl_evt_t svw_event_count,

    // Squash and flush. The checkpoint and the redirect and exception fields
    // are not used, because a full flush empties both pipes and the buffer.
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_squash_t core_lsu_squash,
    input obl_flush_t  cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */

    // Event count
    output logic [1:0] ld_csr_replays
);

  logic                            issue_enable_q;
  logic           [LOAD_PIPES-1:0] dlb_lane_reentry_ld0;
  obl_dlb_entry_t                  dlb_lane_entry_ld0;
  logic           [LOAD_PIPES-1:0] lane_dlb_park_ld2;
  obl_dlb_entry_t [LOAD_PIPES-1:0] lane_dlb_entry_ld2;
  logic           [LOAD_PIPES-1:0] dlb_lane_grant_ld2;
  logic           [LOAD_PIPES-1:0] dlb_lane_push_out_ld2;
  obl_rob_id_t                     dlb_lane_push_out_rob_id_ld2;
  logic           [LOAD_PIPES-1:0] lane_split_ld1;

  logic                            refetch_valid_q;
  logic                            refetch_valid_d;
  logic                            refetch_valid_en;
  obl_rob_id_t                     refetch_rob_id_q;
  logic                            refetch_set;
  logic                            refetch_done;

  // Issue ready rises in the first cycle after reset is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_enable_q <= 1'b0;
    end else begin
      issue_enable_q <= 1'b1;
    end
  end

  // Refetch id
  assign refetch_set = cmt_all_flush_c8.valid
                    && (cmt_all_flush_c8.cause == OBL_FLUSH_MISSPEC
                        || cmt_all_flush_c8.cause == OBL_FLUSH_REEXEC);

  always_comb begin
    refetch_done = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      refetch_done |= lsu_core_complete_ld3[p].valid
                   && lsu_core_complete_ld3[p].rob_id == refetch_rob_id_q;
    end
  end

  assign refetch_valid_en = cmt_all_flush_c8.valid || refetch_done;
  assign refetch_valid_d  = refetch_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_valid_q <= 1'b0;
    end else if (refetch_valid_en) begin
      refetch_valid_q <= refetch_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (refetch_set) begin
      refetch_rob_id_q <= cmt_all_flush_c8.rob_id;
    end
  end

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_lane
    assign lsu_core_issue_ready_ld0[p] = issue_enable_q && !dlb_lane_reentry_ld0[p]
                                     && !lane_split_ld1[p];

    obl_load_lane u_lane (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .core_lsu_issue_ld0          (core_lsu_issue_ld0[p]),
        .lsu_core_issue_ready_ld0    (lsu_core_issue_ready_ld0[p]),
        .dlb_lane_reentry_ld0        (dlb_lane_reentry_ld0[p]),
        .dlb_lane_entry_ld0          (dlb_lane_entry_ld0),
        .lane_split_ld1              (lane_split_ld1[p]),
        .lsu_prf_load_read_tag_ld0   (lsu_prf_load_read_tag_ld0[p]),
        .prf_lsu_load_read_data_ld1  (prf_lsu_load_read_data_ld1[p]),
        .lsu_prf_load_write_ld3      (lsu_prf_load_write_ld3[p]),
        .lsu_tlb_load_req_ld1        (lsu_tlb_load_req_ld1[p]),
        .tlb_lsu_load_resp_ld2       (tlb_lsu_load_resp_ld2[p]),
        .lsu_l1_load_req_ld1         (lsu_l1_load_req_ld1[p]),
        .l1_lsu_load_resp_ld2        (l1_lsu_load_resp_ld2[p]),
        .sb_drained_ssn              (sb_drained_ssn),
        .svw_event_count             (svw_event_count),
        .lane_dlb_park_ld2           (lane_dlb_park_ld2[p]),
        .lane_dlb_entry_ld2          (lane_dlb_entry_ld2[p]),
        .dlb_lane_grant_ld2          (dlb_lane_grant_ld2[p]),
        .dlb_lane_push_out_ld2       (dlb_lane_push_out_ld2[p]),
        .dlb_lane_push_out_rob_id_ld2(dlb_lane_push_out_rob_id_ld2),
        .lsu_core_wakeup_ld2         (lsu_core_wakeup_ld2[p]),
        .lsu_core_replay_ld2         (lsu_core_replay_ld2[p]),
        .lsu_core_complete_ld3       (lsu_core_complete_ld3[p]),
        .ld_lane_refetch_valid       (refetch_valid_q),
        .ld_lane_refetch_rob_id      (refetch_rob_id_q),
        .core_lsu_squash_valid       (core_lsu_squash.valid),
        .core_lsu_squash_rob_id      (core_lsu_squash.rob_id),
        .cmt_all_flush_valid_c8      (cmt_all_flush_c8.valid)
    );
  end

  obl_delayed_buffer u_delayed_buffer (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .lane_dlb_park_ld2           (lane_dlb_park_ld2),
      .lane_dlb_entry_ld2          (lane_dlb_entry_ld2),
      .dlb_lane_grant_ld2          (dlb_lane_grant_ld2),
      .dlb_lane_push_out_ld2       (dlb_lane_push_out_ld2),
      .dlb_lane_push_out_rob_id_ld2(dlb_lane_push_out_rob_id_ld2),
      .lane_split_ld1              (lane_split_ld1),
      .dlb_lane_reentry_ld0        (dlb_lane_reentry_ld0),
      .dlb_lane_entry_ld0          (dlb_lane_entry_ld0),
      .sb_drained_ssn              (sb_drained_ssn),
      .core_lsu_squash_valid       (core_lsu_squash.valid),
      .core_lsu_squash_rob_id      (core_lsu_squash.rob_id),
      .cmt_all_flush_valid_c8      (cmt_all_flush_c8.valid)
  );

  assign ld_csr_replays = 2'(lsu_core_replay_ld2[0].valid) + 2'(lsu_core_replay_ld2[1].valid);

endmodule
