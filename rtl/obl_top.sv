// Oberlin-LSU top level
//
// Wiring only. Loads are renamed in RN0 to RN2, execute out of order in the
// two load pipes, and every op passes the in-order commit pipeline C1 to C8,
// where stores execute and loads are verified against the SVW tables.

module obl_top
  import obl_pkg::*;
#(
    parameter  int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES,
    parameter  int unsigned SAL_ENTRIES  = obl_pkg::SAL_ENTRIES,
    parameter  int unsigned SRQ_ENTRIES  = obl_pkg::SRQ_ENTRIES,
    parameter  int unsigned PREG_COUNT   = obl_pkg::PREG_COUNT,
    parameter  int unsigned CKPT_COUNT   = obl_pkg::CKPT_COUNT,
    parameter  int unsigned STAMP_SETS   = obl_pkg::STAMP_SETS,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES),
    localparam int unsigned SAL_INDEX_W  = $clog2(SAL_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Rename
    input  logic                                      core_lsu_rename_valid_rn0,
    input  obl_rename_group_t                         core_lsu_rename_group_rn0,
    output logic                                      lsu_core_rename_ready_rn0,
    output obl_rename_result_group_t                  lsu_core_rename_result_rn2,
    output obl_free_t                [FREE_WIDTH-1:0] lsu_core_free,

    // Squash, flush, interrupt
    input  obl_squash_t core_lsu_squash,
    input  logic        core_lsu_irq,
    output obl_flush_t  lsu_core_flush_c8,

    // Scheduler
    input  obl_issue_t    [LOAD_PIPES-1:0] core_lsu_issue_ld0,
    output logic          [LOAD_PIPES-1:0] lsu_core_issue_ready_ld0,
    output obl_wakeup_t   [LOAD_PIPES-1:0] lsu_core_wakeup_ld2,
    output obl_replay_t   [LOAD_PIPES-1:0] lsu_core_replay_ld2,
    output obl_complete_t [LOAD_PIPES-1:0] lsu_core_complete_ld3,

    // Physical register file
    output obl_preg_t      [       LOAD_PIPES-1:0] lsu_prf_load_read_tag_ld0,
    input  obl_data_t      [       LOAD_PIPES-1:0] prf_lsu_load_read_data_ld1,
    output obl_prf_write_t [       LOAD_PIPES-1:0] lsu_prf_load_write_ld3,
    output obl_preg_t      [COMMIT_READ_PORTS-1:0] lsu_prf_commit_read_tag_c1,
    input  obl_data_t      [COMMIT_READ_PORTS-1:0] prf_lsu_commit_read_data_c2,
    output obl_prf_write_t                         lsu_prf_commit_write,

    // ROB head and retire
    input  obl_commit_group_t                      rob_lsu_commit_c1,
    output logic              [COMMIT_COUNT_W-1:0] lsu_rob_commit_count_c1,
    output obl_retire_t                            lsu_rob_retire_c8,

    // Data TLB
    output obl_tlb_req_t [LOAD_PIPES-1:0] lsu_tlb_load_req_ld1,
    input obl_tlb_resp_t [LOAD_PIPES-1:0] tlb_lsu_load_resp_ld2,
    output obl_tlb_req_t [COMMIT_TLB_PORTS-1:0] lsu_tlb_commit_req_c3,
    input obl_tlb_resp_t [COMMIT_TLB_PORTS-1:0] tlb_lsu_commit_resp_c4,

    // L1 data cache
    output obl_l1_load_req_t    [        LOAD_PIPES-1:0] lsu_l1_load_req_ld1,
    input  obl_l1_load_resp_t   [        LOAD_PIPES-1:0] l1_lsu_load_resp_ld2,
    output obl_l1_commit_req_t                           lsu_l1_commit_req_c5,
    input  obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    output obl_l1_drain_t       [COMMIT_STORE_LANES-1:0] lsu_l1_drain,
    input  logic                [COMMIT_STORE_LANES-1:0] l1_lsu_drain_ready,
    input  obl_l1_event_t                                l1_lsu_event,
    output logic                                         lsu_l1_event_ready,

    // Registers
    input  obl_csr_req_t  csr_lsu_req,
    output obl_csr_resp_t lsu_csr_resp
);

  logic                                                            rst_sync_n;

  // Sequence numbers
  obl_ssn_t                                                        ssn_commit_ssn;
  obl_ssn_t                                                        ssn_rename_ssn;
  obl_ssn_t            [      RENAME_WIDTH-1:0]                    ssn_ren_slot_ssn_rn0;
  obl_ssn_t                                                        sb_drained_ssn;
  logic                                                            sb_empty;

  // Rename
  logic                                                            ren_ssn_fire_rn0;
  obl_pred_result_t    [      RENAME_WIDTH-1:0]                    pred_ren_result_rn1;
  logic                                                            ren_csr_stall;
  logic                [                   1:0]                    ren_csr_bypass_direct;
  logic                [                   1:0]                    ren_csr_bypass_extract;
  logic                [                   1:0]                    ren_csr_delayed;
  logic                                                            pred_ren_stall;
  logic                                                            pred_ren_busy;
  obl_train_req_t      [ COMMIT_LOAD_LANES-1:0]                    cmt_pred_train_c8;
  obl_free_t           [ COMMIT_LOAD_LANES-1:0]                    cmt_ren_bypass_retire_c8;
  logic                [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_train_index_c5;
  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                    svw_ver_train_sal_c5;

  // Commit pipeline
  obl_flush_t                                                      cmt_all_flush_c8;
  obl_free_t           [        FREE_WIDTH-1:0]                    cmt_ren_release_c8;
  logic                [                   1:0]                    cmt_all_store_retire_c8;
  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0]                    cmt_ver_load_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c5;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c6;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c7;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_sb_write_c7;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_svw_write_c7;
  logic                                                            cmt_sb_fence;
  logic                [                   1:0]                    cmt_csr_loads_retired;
  logic                [                   1:0]                    cmt_csr_stores_retired;
  logic                                                            cmt_csr_flush;
  logic                                                            cmt_csr_misspec;
  logic                                                            cmt_csr_reexec_miss;

  // Verify
  logic                                                            ver_cmt_hold;
  obl_verdict_t        [ COMMIT_LOAD_LANES-1:0]                    ver_cmt_verdict_c7;
  logic                [ COMMIT_LOAD_LANES-1:0][ SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4;
  obl_ssn_t            [ COMMIT_LOAD_LANES-1:0]                    svw_ver_ssbf_ssn_c4;
  obl_line_t           [ COMMIT_LOAD_LANES-1:0]                    ver_svw_stamp_line_c4;
  obl_evt_t            [ COMMIT_LOAD_LANES-1:0]                    svw_ver_stamp_c4;
  logic                [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_sal_index_c4;
  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                    svw_ver_sal_c4;
  obl_sb_search_req_t                                              ver_sb_search_c5;
  obl_l1_commit_req_t                                              ver_cmt_l1_req_c5;
  obl_sb_search_resp_t                                             sb_ver_search_c6;
  logic                [                   1:0]                    ver_csr_loads_reexec;
  logic                                                            ver_csr_reexec_ssbf;
  logic                                                            ver_csr_reexec_stamp;
  logic                                                            ver_csr_reexec_bypass;
  logic                                                            ver_csr_reexec_aged;
  obl_rob_mark_t                                                   mark_ver_aged;

  // SVW
  obl_evt_t                                                        svw_event_count;
  logic                                                            svw_cmt_store_hold;

  // Store buffer
  logic                [          SB_INDEX_W:0]                    sb_cmt_free_count;
  logic                                                            sb_csr_full;

  // Load pipes
  logic                [                   1:0]                    ld_csr_replays;

  // Registers
  obl_csr_ctrl_t                                                   csr_all_ctrl;
  obl_csr_events_t                                                 csr_events;

  obl_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  obl_ssn_alloc #(
      .SRQ_ENTRIES(SRQ_ENTRIES),
      .CKPT_COUNT (CKPT_COUNT)
  ) u_ssn_alloc (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
      .core_lsu_rename_group_rn0(core_lsu_rename_group_rn0),
      .core_lsu_squash          (core_lsu_squash),
      .cmt_all_flush_c8         (cmt_all_flush_c8),
      .cmt_all_store_retire_c8  (cmt_all_store_retire_c8),
      .ssn_ren_slot_ssn_rn0     (ssn_ren_slot_ssn_rn0),
      .ssn_rename_ssn           (ssn_rename_ssn),
      .ssn_commit_ssn           (ssn_commit_ssn)
  );

  obl_evt_mark u_evt_mark (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
      .core_lsu_rename_group_rn0(core_lsu_rename_group_rn0),
      .core_lsu_squash          (core_lsu_squash),
      .cmt_all_flush_c8         (cmt_all_flush_c8),
      .lsu_rob_retire_c8        (lsu_rob_retire_c8),
      .svw_event_count          (svw_event_count),
      .mark_ver_aged            (mark_ver_aged)
  );

  obl_bypass_pred u_bypass_pred (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .core_lsu_rename_valid_rn0(core_lsu_rename_valid_rn0),
      .core_lsu_rename_group_rn0(core_lsu_rename_group_rn0),
      .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
      .cmt_pred_train_c8        (cmt_pred_train_c8),
      .cmt_all_flush_c8         (cmt_all_flush_c8),
      .csr_all_ctrl             (csr_all_ctrl),
      .pred_ren_result_rn1      (pred_ren_result_rn1),
      .pred_ren_stall           (pred_ren_stall),
      .pred_ren_busy            (pred_ren_busy)
  );

  obl_bypass_rename #(
      .SRQ_ENTRIES(SRQ_ENTRIES),
      .PREG_COUNT (PREG_COUNT),
      .CKPT_COUNT (CKPT_COUNT)
  ) u_bypass_rename (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .core_lsu_rename_valid_rn0 (core_lsu_rename_valid_rn0),
      .core_lsu_rename_group_rn0 (core_lsu_rename_group_rn0),
      .lsu_core_rename_ready_rn0 (lsu_core_rename_ready_rn0),
      .lsu_core_rename_result_rn2(lsu_core_rename_result_rn2),
      .ren_ssn_fire_rn0          (ren_ssn_fire_rn0),
      .ssn_ren_slot_ssn_rn0      (ssn_ren_slot_ssn_rn0),
      .ssn_rename_ssn            (ssn_rename_ssn),
      .ssn_commit_ssn            (ssn_commit_ssn),
      .sb_drained_ssn            (sb_drained_ssn),
      .pred_ren_result_rn1       (pred_ren_result_rn1),
      .pred_ren_stall            (pred_ren_stall),
      .pred_ren_busy             (pred_ren_busy),
      .core_lsu_squash           (core_lsu_squash),
      .cmt_all_flush_c8          (cmt_all_flush_c8),
      .cmt_ren_release_c8        (cmt_ren_release_c8),
      .cmt_ren_bypass_retire_c8  (cmt_ren_bypass_retire_c8),
      .cmt_all_store_retire_c8   (cmt_all_store_retire_c8),
      .lsu_core_free             (lsu_core_free),
      .ren_csr_stall             (ren_csr_stall),
      .ren_csr_bypass_direct     (ren_csr_bypass_direct),
      .ren_csr_bypass_extract    (ren_csr_bypass_extract),
      .ren_csr_delayed           (ren_csr_delayed)
  );

  obl_load_pipe u_load_pipe (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_sync_n),
      .core_lsu_issue_ld0        (core_lsu_issue_ld0),
      .lsu_core_issue_ready_ld0  (lsu_core_issue_ready_ld0),
      .lsu_core_wakeup_ld2       (lsu_core_wakeup_ld2),
      .lsu_core_replay_ld2       (lsu_core_replay_ld2),
      .lsu_core_complete_ld3     (lsu_core_complete_ld3),
      .lsu_prf_load_read_tag_ld0 (lsu_prf_load_read_tag_ld0),
      .prf_lsu_load_read_data_ld1(prf_lsu_load_read_data_ld1),
      .lsu_prf_load_write_ld3    (lsu_prf_load_write_ld3),
      .lsu_tlb_load_req_ld1      (lsu_tlb_load_req_ld1),
      .tlb_lsu_load_resp_ld2     (tlb_lsu_load_resp_ld2),
      .lsu_l1_load_req_ld1       (lsu_l1_load_req_ld1),
      .l1_lsu_load_resp_ld2      (l1_lsu_load_resp_ld2),
      .sb_drained_ssn            (sb_drained_ssn),
      .svw_event_count           (svw_event_count),
      .core_lsu_squash           (core_lsu_squash),
      .cmt_all_flush_c8          (cmt_all_flush_c8),
      .ld_csr_replays            (ld_csr_replays)
  );

  obl_commit_pipe u_commit_pipe (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_sync_n),
      .rob_lsu_commit_c1          (rob_lsu_commit_c1),
      .lsu_rob_commit_count_c1    (lsu_rob_commit_count_c1),
      .lsu_rob_retire_c8          (lsu_rob_retire_c8),
      .svw_cmt_store_hold         (svw_cmt_store_hold),
      .lsu_prf_commit_read_tag_c1 (lsu_prf_commit_read_tag_c1),
      .prf_lsu_commit_read_data_c2(prf_lsu_commit_read_data_c2),
      .lsu_prf_commit_write       (lsu_prf_commit_write),
      .lsu_tlb_commit_req_c3      (lsu_tlb_commit_req_c3),
      .tlb_lsu_commit_resp_c4     (tlb_lsu_commit_resp_c4),
      .core_lsu_irq               (core_lsu_irq),
      .lsu_core_flush_c8          (lsu_core_flush_c8),
      .cmt_all_flush_c8           (cmt_all_flush_c8),
      .cmt_ren_release_c8         (cmt_ren_release_c8),
      .cmt_ren_bypass_retire_c8   (cmt_ren_bypass_retire_c8),
      .cmt_pred_train_c8          (cmt_pred_train_c8),
      .cmt_all_store_retire_c8    (cmt_all_store_retire_c8),
      .ssn_commit_ssn             (ssn_commit_ssn),
      .cmt_ver_load_c4            (cmt_ver_load_c4),
      .cmt_ver_store_c4           (cmt_ver_store_c4),
      .cmt_ver_store_c5           (cmt_ver_store_c5),
      .cmt_ver_store_c6           (cmt_ver_store_c6),
      .cmt_ver_store_c7           (cmt_ver_store_c7),
      .ver_cmt_hold               (ver_cmt_hold),
      .ver_cmt_verdict_c7         (ver_cmt_verdict_c7),
      .ver_cmt_l1_req_c5          (ver_cmt_l1_req_c5),
      .lsu_l1_commit_req_c5       (lsu_l1_commit_req_c5),
      .l1_lsu_commit_resp_c6      (l1_lsu_commit_resp_c6),
      .cmt_sb_write_c7            (cmt_sb_write_c7),
      .cmt_svw_write_c7           (cmt_svw_write_c7),
      .cmt_sb_fence               (cmt_sb_fence),
      .sb_cmt_free_count          (sb_cmt_free_count),
      .sb_empty                   (sb_empty),
      .cmt_csr_loads_retired      (cmt_csr_loads_retired),
      .cmt_csr_stores_retired     (cmt_csr_stores_retired),
      .cmt_csr_flush              (cmt_csr_flush),
      .cmt_csr_misspec            (cmt_csr_misspec),
      .cmt_csr_reexec_miss        (cmt_csr_reexec_miss)
  );

  obl_verify #(
      .SSBF_ENTRIES(SSBF_ENTRIES),
      .SAL_ENTRIES (SAL_ENTRIES)
  ) u_verify (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .csr_all_ctrl          (csr_all_ctrl),
      .cmt_ver_load_c4       (cmt_ver_load_c4),
      .mark_ver_aged         (mark_ver_aged),
      .cmt_ver_store_c4      (cmt_ver_store_c4),
      .cmt_ver_store_c5      (cmt_ver_store_c5),
      .cmt_ver_store_c6      (cmt_ver_store_c6),
      .cmt_ver_store_c7      (cmt_ver_store_c7),
      .cmt_all_flush_c8      (cmt_all_flush_c8),
      .ver_cmt_hold          (ver_cmt_hold),
      .ver_cmt_verdict_c7    (ver_cmt_verdict_c7),
      .ver_svw_ssbf_index_c4 (ver_svw_ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_line_c4 (ver_svw_stamp_line_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (ver_svw_sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_svw_train_index_c5(ver_svw_train_index_c5),
      .svw_ver_train_sal_c5  (svw_ver_train_sal_c5),
      .ver_sb_search_c5      (ver_sb_search_c5),
      .sb_ver_search_c6      (sb_ver_search_c6),
      .lsu_l1_commit_req_c5  (ver_cmt_l1_req_c5),
      .l1_lsu_commit_resp_c6 (l1_lsu_commit_resp_c6),
      .ver_csr_loads_reexec  (ver_csr_loads_reexec),
      .ver_csr_reexec_ssbf   (ver_csr_reexec_ssbf),
      .ver_csr_reexec_stamp  (ver_csr_reexec_stamp),
      .ver_csr_reexec_bypass (ver_csr_reexec_bypass),
      .ver_csr_reexec_aged   (ver_csr_reexec_aged)
  );

  obl_svw #(
      .SSBF_ENTRIES(SSBF_ENTRIES),
      .SAL_ENTRIES (SAL_ENTRIES),
      .STAMP_SETS  (STAMP_SETS)
  ) u_svw (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .cmt_svw_write_c7      (cmt_svw_write_c7),
      .ver_svw_ssbf_index_c4 (ver_svw_ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_line_c4 (ver_svw_stamp_line_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (ver_svw_sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_svw_train_index_c5(ver_svw_train_index_c5),
      .svw_ver_train_sal_c5  (svw_ver_train_sal_c5),
      .l1_lsu_event          (l1_lsu_event),
      .lsu_l1_event_ready    (lsu_l1_event_ready),
      .svw_event_count       (svw_event_count),
      .ssn_commit_ssn        (ssn_commit_ssn),
      .sb_drained_ssn        (sb_drained_ssn),
      .svw_cmt_store_hold    (svw_cmt_store_hold)
  );

  obl_store_buffer u_store_buffer (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .cmt_sb_write_c7   (cmt_sb_write_c7),
      .cmt_sb_fence      (cmt_sb_fence),
      .sb_cmt_free_count (sb_cmt_free_count),
      .sb_empty          (sb_empty),
      .ver_sb_search_c5  (ver_sb_search_c5),
      .sb_ver_search_c6  (sb_ver_search_c6),
      .lsu_l1_drain      (lsu_l1_drain),
      .l1_lsu_drain_ready(l1_lsu_drain_ready),
      .ssn_commit_ssn    (ssn_commit_ssn),
      .sb_drained_ssn    (sb_drained_ssn),
      .sb_csr_full       (sb_csr_full)
  );

  // Event pulses for the counters
  always_comb begin
    csr_events                = '0;
    csr_events.loads_retired  = cmt_csr_loads_retired;
    csr_events.stores_retired = cmt_csr_stores_retired;
    csr_events.loads_reexec   = ver_csr_loads_reexec;
    csr_events.misspec        = cmt_csr_misspec;
    csr_events.reexec_miss    = cmt_csr_reexec_miss;
    csr_events.flush          = cmt_csr_flush;
    csr_events.sb_full        = sb_csr_full;
    csr_events.load_replays   = ld_csr_replays;
    csr_events.bypass_direct  = ren_csr_bypass_direct;
    csr_events.bypass_extract = ren_csr_bypass_extract;
    csr_events.delayed        = ren_csr_delayed;
    csr_events.rename_stall   = ren_csr_stall;
    csr_events.reexec_ssbf    = ver_csr_reexec_ssbf;
    csr_events.reexec_stamp   = ver_csr_reexec_stamp;
    csr_events.reexec_bypass  = ver_csr_reexec_bypass;
    csr_events.reexec_aged    = ver_csr_reexec_aged;
  end

  obl_csr u_csr (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .csr_lsu_req    (csr_lsu_req),
      .lsu_csr_resp   (lsu_csr_resp),
      .csr_events     (csr_events),
      .ssn_commit_ssn (ssn_commit_ssn),
      .sb_drained_ssn (sb_drained_ssn),
      .svw_event_count(svw_event_count),
      .csr_all_ctrl   (csr_all_ctrl)
  );

endmodule
