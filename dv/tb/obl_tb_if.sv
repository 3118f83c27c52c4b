// Port bundle between the testbench classes and obl_top

interface obl_tb_if (
  input logic clk_i
);
  import obl_pkg::*;

  logic rst_ni;

  // Rename
  logic                       core_lsu_rename_valid_rn0;
  obl_rename_group_t          core_lsu_rename_group_rn0;
  logic                       lsu_core_rename_ready_rn0;
  obl_rename_result_group_t   lsu_core_rename_result_rn2;
  obl_free_t [FREE_WIDTH-1:0] lsu_core_free;

  // Squash, flush, interrupt
  obl_squash_t core_lsu_squash;
  logic        core_lsu_irq;
  obl_flush_t  lsu_core_flush_c8;

  // Scheduler
  obl_issue_t    [LOAD_PIPES-1:0] core_lsu_issue_ld0;
  logic          [LOAD_PIPES-1:0] lsu_core_issue_ready_ld0;
  obl_wakeup_t   [LOAD_PIPES-1:0] lsu_core_wakeup_ld2;
  obl_replay_t   [LOAD_PIPES-1:0] lsu_core_replay_ld2;
  obl_complete_t [LOAD_PIPES-1:0] lsu_core_complete_ld3;

  // Physical register file
  obl_preg_t      [LOAD_PIPES-1:0]        lsu_prf_load_read_tag_ld0;
  obl_data_t      [LOAD_PIPES-1:0]        prf_lsu_load_read_data_ld1;
  obl_prf_write_t [LOAD_PIPES-1:0]        lsu_prf_load_write_ld3;
  obl_preg_t      [COMMIT_READ_PORTS-1:0] lsu_prf_commit_read_tag_c1;
  obl_data_t      [COMMIT_READ_PORTS-1:0] prf_lsu_commit_read_data_c2;
  obl_prf_write_t                         lsu_prf_commit_write;

  // ROB
  obl_commit_group_t         rob_lsu_commit_c1;
  logic [COMMIT_COUNT_W-1:0] lsu_rob_commit_count_c1;
  obl_retire_t               lsu_rob_retire_c8;

  // Data TLB
  obl_tlb_req_t  [LOAD_PIPES-1:0]       lsu_tlb_load_req_ld1;
  obl_tlb_resp_t [LOAD_PIPES-1:0]       tlb_lsu_load_resp_ld2;
  obl_tlb_req_t  [COMMIT_TLB_PORTS-1:0] lsu_tlb_commit_req_c3;
  obl_tlb_resp_t [COMMIT_TLB_PORTS-1:0] tlb_lsu_commit_resp_c4;

  // L1 data cache
  obl_l1_load_req_t    [LOAD_PIPES-1:0]         lsu_l1_load_req_ld1;
  obl_l1_load_resp_t   [LOAD_PIPES-1:0]         l1_lsu_load_resp_ld2;
  obl_l1_commit_req_t                           lsu_l1_commit_req_c5;
  obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6;
  obl_l1_drain_t       [COMMIT_STORE_LANES-1:0] lsu_l1_drain;
  logic                [COMMIT_STORE_LANES-1:0] l1_lsu_drain_ready;
  obl_l1_event_t                                l1_lsu_event;
  logic                                         lsu_l1_event_ready;

  // Registers
  obl_csr_req_t  csr_lsu_req;
  obl_csr_resp_t lsu_csr_resp;

  // Set by the environment while work is outstanding, read by the watchdog
  logic tb_busy;
endinterface
