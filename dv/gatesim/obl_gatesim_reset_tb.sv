// Reset check of the synthesized obl_top netlist, started from unknown state

module obl_gatesim_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned CHECK_CYCLES = 32;
  // The predictor sweeps its 512 sets after reset, and rename waits for it.
  localparam int unsigned READY_LIMIT = 1024;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Inputs
  // Every request is idle and every payload is zero, so an unknown control
  // output can only come from state that reset left unknown.
  obl_rename_group_t                                      rename_group = '0;
  obl_squash_t                                            squash = '0;
  obl_issue_t                 [           LOAD_PIPES-1:0] issue = '0;
  obl_data_t                  [           LOAD_PIPES-1:0] load_read_data = '0;
  obl_data_t                  [    COMMIT_READ_PORTS-1:0] commit_read_data = '0;
  obl_commit_group_t                                      commit_group = '0;
  obl_tlb_resp_t              [           LOAD_PIPES-1:0] tlb_load_resp = '0;
  obl_tlb_resp_t              [     COMMIT_TLB_PORTS-1:0] tlb_commit_resp = '0;
  obl_l1_load_resp_t          [           LOAD_PIPES-1:0] l1_load_resp = '0;
  obl_l1_commit_resp_t                                    l1_commit_resp = '0;
  logic                       [   COMMIT_STORE_LANES-1:0] drain_ready = '1;
  obl_l1_event_t                                          l1_event = '0;
  obl_csr_req_t                                           csr_req = '0;

  // Outputs
  logic                                                   rename_ready;
  obl_rename_result_group_t                               rename_result;
  obl_free_t                  [           FREE_WIDTH-1:0] free;
  obl_flush_t                                             flush;
  logic                       [           LOAD_PIPES-1:0] issue_ready;
  obl_wakeup_t                [           LOAD_PIPES-1:0] wakeup;
  obl_replay_t                [           LOAD_PIPES-1:0] replay;
  obl_complete_t              [           LOAD_PIPES-1:0] complete;
  obl_preg_t                  [           LOAD_PIPES-1:0] load_read_tag;
  obl_prf_write_t             [           LOAD_PIPES-1:0] load_write;
  obl_preg_t                  [    COMMIT_READ_PORTS-1:0] commit_read_tag;
  obl_prf_write_t                                         commit_write;
  logic                       [       COMMIT_COUNT_W-1:0] commit_count;
  obl_retire_t                                            retire;
  obl_tlb_req_t               [           LOAD_PIPES-1:0] tlb_load_req;
  obl_tlb_req_t               [     COMMIT_TLB_PORTS-1:0] tlb_commit_req;
  obl_l1_load_req_t           [           LOAD_PIPES-1:0] l1_load_req;
  obl_l1_commit_req_t                                     l1_commit_req;
  obl_l1_drain_t              [   COMMIT_STORE_LANES-1:0] drain;
  logic                                                   event_ready;
  obl_csr_resp_t                                          csr_resp;

  obl_top dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_lsu_rename_valid_rn0  (1'b0),
      .core_lsu_rename_group_rn0  (rename_group),
      .lsu_core_rename_ready_rn0  (rename_ready),
      .lsu_core_rename_result_rn2 (rename_result),
      .lsu_core_free              (free),
      .core_lsu_squash            (squash),
      .core_lsu_irq               (1'b0),
      .lsu_core_flush_c8          (flush),
      .core_lsu_issue_ld0         (issue),
      .lsu_core_issue_ready_ld0   (issue_ready),
      .lsu_core_wakeup_ld2        (wakeup),
      .lsu_core_replay_ld2        (replay),
      .lsu_core_complete_ld3      (complete),
      .lsu_prf_load_read_tag_ld0  (load_read_tag),
      .prf_lsu_load_read_data_ld1 (load_read_data),
      .lsu_prf_load_write_ld3     (load_write),
      .lsu_prf_commit_read_tag_c1 (commit_read_tag),
      .prf_lsu_commit_read_data_c2(commit_read_data),
      .lsu_prf_commit_write       (commit_write),
      .rob_lsu_commit_c1          (commit_group),
      .lsu_rob_commit_count_c1    (commit_count),
      .lsu_rob_retire_c8          (retire),
      .lsu_tlb_load_req_ld1       (tlb_load_req),
      .tlb_lsu_load_resp_ld2      (tlb_load_resp),
      .lsu_tlb_commit_req_c3      (tlb_commit_req),
      .tlb_lsu_commit_resp_c4     (tlb_commit_resp),
      .lsu_l1_load_req_ld1        (l1_load_req),
      .l1_lsu_load_resp_ld2       (l1_load_resp),
      .lsu_l1_commit_req_c5       (l1_commit_req),
      .l1_lsu_commit_resp_c6      (l1_commit_resp),
      .lsu_l1_drain               (drain),
      .l1_lsu_drain_ready         (drain_ready),
      .l1_lsu_event               (l1_event),
      .lsu_l1_event_ready         (event_ready),
      .csr_lsu_req                (csr_req),
      .lsu_csr_resp               (csr_resp)
  );

  // Reset, then check every cycle once the synchronizer has let go
  int unsigned unknown_count;

  task automatic check(string name, logic [31:0] bits);
    if ($isunknown(bits)) begin
      if (unknown_count < 20) $display("FAIL %s is %b at %0t", name, bits, $time);
      unknown_count++;
    end
  endtask

  task automatic check_outputs();
    logic [31:0] bits;
    check("lsu_core_rename_ready_rn0", 32'(rename_ready));
    bits = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) bits[i] = rename_result[i].valid;
    check("lsu_core_rename_result_rn2.valid", bits);
    bits = '0;
    for (int i = 0; i < FREE_WIDTH; i++) bits[i] = free[i].valid;
    check("lsu_core_free.valid", bits);
    check("lsu_core_flush_c8.valid", 32'(flush.valid));
    check("lsu_core_issue_ready_ld0", 32'(issue_ready));
    for (int i = 0; i < LOAD_PIPES; i++) begin
      check($sformatf("lsu_core_wakeup_ld2[%0d].valid", i), 32'(wakeup[i].valid));
      check($sformatf("lsu_core_replay_ld2[%0d].valid", i), 32'(replay[i].valid));
      check($sformatf("lsu_core_complete_ld3[%0d].valid", i), 32'(complete[i].valid));
      check($sformatf("lsu_prf_load_write_ld3[%0d].valid", i), 32'(load_write[i].valid));
      check($sformatf("lsu_tlb_load_req_ld1[%0d].valid", i), 32'(tlb_load_req[i].valid));
      check($sformatf("lsu_l1_load_req_ld1[%0d].valid", i), 32'(l1_load_req[i].valid));
    end
    check("lsu_prf_commit_write.valid", 32'(commit_write.valid));
    check("lsu_rob_commit_count_c1", 32'(commit_count));
    check("lsu_rob_retire_c8.valid", 32'(retire.valid));
    bits = '0;
    for (int i = 0; i < COMMIT_TLB_PORTS; i++) bits[i] = tlb_commit_req[i].valid;
    check("lsu_tlb_commit_req_c3.valid", bits);
    check("lsu_l1_commit_req_c5.valid", 32'(l1_commit_req.valid));
    bits = '0;
    for (int i = 0; i < COMMIT_STORE_LANES; i++) bits[i] = drain[i].valid;
    check("lsu_l1_drain.valid", bits);
    check("lsu_l1_event_ready", 32'(event_ready));
    check("lsu_csr_resp.valid", 32'(csr_resp.valid));
  endtask

  // Every control output must be known from a few cycles after reset until
  // CHECK_CYCLES after the engine first takes work, and the engine must get
  // ready within READY_LIMIT cycles, so that a known but stuck output fails.
  int unsigned cycle;
  int          ready_cycle;

  initial begin
    unknown_count = 0;
    ready_cycle = -1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk);
    for (cycle = SETTLE_CYCLES; cycle < READY_LIMIT; cycle++) begin
      @(negedge clk);
      check_outputs();
      if (ready_cycle < 0 && rename_ready === 1'b1 && event_ready === 1'b1 && issue_ready === '1) begin
        ready_cycle = cycle;
      end
      if (ready_cycle >= 0 && cycle >= ready_cycle + CHECK_CYCLES) break;
    end
    if (unknown_count != 0) begin
      $display("FAIL %0d unknown control outputs in %0d cycles after reset", unknown_count, cycle);
    end else if (ready_cycle < 0) begin
      $display("FAIL not ready %0d cycles after reset: rename %b, event %b, issue %b", READY_LIMIT,
               rename_ready, event_ready, issue_ready);
    end else begin
      $display("PASS every control output known for %0d cycles after reset, ready for work after %0d",
               cycle, ready_cycle);
    end
    $finish;
  end

endmodule
