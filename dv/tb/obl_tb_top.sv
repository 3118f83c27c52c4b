// Top-level testbench for obl_top

module obl_tb_top;
  import obl_pkg::*;
  import obl_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  obl_tb_if tb_if (.clk_i(clk));

  obl_top #(
      .SSBF_ENTRIES(obl_tb_pkg::SSBF_ENTRIES),
      .SAL_ENTRIES(obl_tb_pkg::SAL_ENTRIES),
      .SRQ_ENTRIES(obl_tb_pkg::SRQ_ENTRIES),
      .PREG_COUNT(obl_tb_pkg::PREG_COUNT),
      .CKPT_COUNT(obl_tb_pkg::CKPT_COUNT),
      .STAMP_SETS(obl_tb_pkg::STAMP_SETS)
  ) dut (
    .clk_i                      (clk),
    .rst_ni                     (tb_if.rst_ni),
    .core_lsu_rename_valid_rn0  (tb_if.core_lsu_rename_valid_rn0),
    .core_lsu_rename_group_rn0  (tb_if.core_lsu_rename_group_rn0),
    .lsu_core_rename_ready_rn0  (tb_if.lsu_core_rename_ready_rn0),
    .lsu_core_rename_result_rn2 (tb_if.lsu_core_rename_result_rn2),
    .lsu_core_free              (tb_if.lsu_core_free),
    .core_lsu_squash            (tb_if.core_lsu_squash),
    .core_lsu_irq               (tb_if.core_lsu_irq),
    .lsu_core_flush_c8          (tb_if.lsu_core_flush_c8),
    .core_lsu_issue_ld0         (tb_if.core_lsu_issue_ld0),
    .lsu_core_issue_ready_ld0   (tb_if.lsu_core_issue_ready_ld0),
    .lsu_core_wakeup_ld2        (tb_if.lsu_core_wakeup_ld2),
    .lsu_core_replay_ld2        (tb_if.lsu_core_replay_ld2),
    .lsu_core_complete_ld3      (tb_if.lsu_core_complete_ld3),
    .lsu_prf_load_read_tag_ld0  (tb_if.lsu_prf_load_read_tag_ld0),
    .prf_lsu_load_read_data_ld1 (tb_if.prf_lsu_load_read_data_ld1),
    .lsu_prf_load_write_ld3     (tb_if.lsu_prf_load_write_ld3),
    .lsu_prf_commit_read_tag_c1 (tb_if.lsu_prf_commit_read_tag_c1),
    .prf_lsu_commit_read_data_c2(tb_if.prf_lsu_commit_read_data_c2),
    .lsu_prf_commit_write       (tb_if.lsu_prf_commit_write),
    .rob_lsu_commit_c1          (tb_if.rob_lsu_commit_c1),
    .lsu_rob_commit_count_c1    (tb_if.lsu_rob_commit_count_c1),
    .lsu_rob_retire_c8          (tb_if.lsu_rob_retire_c8),
    .lsu_tlb_load_req_ld1       (tb_if.lsu_tlb_load_req_ld1),
    .tlb_lsu_load_resp_ld2      (tb_if.tlb_lsu_load_resp_ld2),
    .lsu_tlb_commit_req_c3      (tb_if.lsu_tlb_commit_req_c3),
    .tlb_lsu_commit_resp_c4     (tb_if.tlb_lsu_commit_resp_c4),
    .lsu_l1_load_req_ld1        (tb_if.lsu_l1_load_req_ld1),
    .l1_lsu_load_resp_ld2       (tb_if.l1_lsu_load_resp_ld2),
    .lsu_l1_commit_req_c5       (tb_if.lsu_l1_commit_req_c5),
    .l1_lsu_commit_resp_c6      (tb_if.l1_lsu_commit_resp_c6),
    .lsu_l1_drain               (tb_if.lsu_l1_drain),
    .l1_lsu_drain_ready         (tb_if.l1_lsu_drain_ready),
    .l1_lsu_event               (tb_if.l1_lsu_event),
    .lsu_l1_event_ready         (tb_if.lsu_l1_event_ready),
    .csr_lsu_req                (tb_if.csr_lsu_req),
    .lsu_csr_resp               (tb_if.lsu_csr_resp)
  );

  // Cycle watchdog: a run that stops retiring while it has work fails
  int unsigned watchdog_limit = 5000;
  int unsigned idle_cycles;

  always @(posedge clk) begin
    if (!tb_if.rst_ni || tb_if.lsu_rob_retire_c8.valid != '0 || !tb_if.tb_busy) idle_cycles <= 0;
    else idle_cycles <= idle_cycles + 1;
    if (idle_cycles == watchdog_limit) begin
      tb_error($sformatf("watchdog: no retire for %0d cycles", watchdog_limit));
      tb_end();
    end
  end

  initial begin
    string       name;
    int unsigned seed;
    obl_tb_test  test;
    int unsigned limit;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_limit = limit;
    run_test_name = name;
    run_seed = seed;
    test = obl_tb_make_test(name);
    if (test == null) begin
      tb_error($sformatf("unknown test %s", name));
      tb_end();
    end
    test.start(tb_if, seed);
  end
endmodule
