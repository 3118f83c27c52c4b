// Reset check of the synthesized obl_load_pipe netlist

module obl_load_pipe_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned READY_CYCLE = 1;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // Nothing is issued, so no load can park in the delayed-load buffer and the
  // only reason for a low ready is the cycle after the release.
  obl_issue_t        [LOAD_PIPES-1:0] issue = '0;
  obl_data_t         [LOAD_PIPES-1:0] read_data = '0;
  obl_tlb_resp_t     [LOAD_PIPES-1:0] tlb_response = '0;
  obl_l1_load_resp_t [LOAD_PIPES-1:0] l1_response = '0;
  obl_ssn_t                           drained_ssn = '0;
  obl_evt_t                           event_count = '0;
  obl_squash_t                        squash = '0;
  obl_flush_t                         flush = '0;

  // Outputs
  logic              [LOAD_PIPES-1:0] issue_ready;
  obl_wakeup_t       [LOAD_PIPES-1:0] wakeup;
  obl_replay_t       [LOAD_PIPES-1:0] replay;
  obl_complete_t     [LOAD_PIPES-1:0] complete;
  obl_preg_t         [LOAD_PIPES-1:0] read_tag;
  obl_prf_write_t    [LOAD_PIPES-1:0] prf_write;
  obl_tlb_req_t      [LOAD_PIPES-1:0] tlb_request;
  obl_l1_load_req_t  [LOAD_PIPES-1:0] l1_request;
  logic              [           1:0] replays;

  obl_load_pipe dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .core_lsu_issue_ld0        (issue),
      .lsu_core_issue_ready_ld0  (issue_ready),
      .lsu_core_wakeup_ld2       (wakeup),
      .lsu_core_replay_ld2       (replay),
      .lsu_core_complete_ld3     (complete),
      .lsu_prf_load_read_tag_ld0 (read_tag),
      .prf_lsu_load_read_data_ld1(read_data),
      .lsu_prf_load_write_ld3    (prf_write),
      .lsu_tlb_load_req_ld1      (tlb_request),
      .tlb_lsu_load_resp_ld2     (tlb_response),
      .lsu_l1_load_req_ld1       (l1_request),
      .l1_lsu_load_resp_ld2      (l1_response),
      .sb_drained_ssn            (drained_ssn),
      .svw_event_count           (event_count),
      .core_lsu_squash           (squash),
      .cmt_all_flush_c8          (flush),
      .ld_csr_replays            (replays)
  );

  // Control outputs
  // No load is in flight, so every request, result and count is 0. The ready
  // of both pipes is low in reset and in the first cycle after the release,
  // and high from then on.
  task automatic check_outputs(logic ready_expected);
    for (int p = 0; p < LOAD_PIPES; p++) begin
      check_value($sformatf("lsu_core_issue_ready_ld0[%0d]", p), 32'(issue_ready[p]),
                  32'(ready_expected));
      check_value($sformatf("lsu_core_wakeup_ld2[%0d].valid", p), 32'(wakeup[p].valid), '0);
      check_value($sformatf("lsu_core_replay_ld2[%0d].valid", p), 32'(replay[p].valid), '0);
      check_value($sformatf("lsu_core_complete_ld3[%0d].valid", p), 32'(complete[p].valid), '0);
      check_value($sformatf("lsu_prf_load_write_ld3[%0d].valid", p), 32'(prf_write[p].valid), '0);
      check_value($sformatf("lsu_tlb_load_req_ld1[%0d].valid", p), 32'(tlb_request[p].valid), '0);
      check_value($sformatf("lsu_l1_load_req_ld1[%0d].valid", p), 32'(l1_request[p].valid), '0);
    end
    check_value("ld_csr_replays", 32'(replays), '0);
  endtask

  // Reset, then check every cycle
  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_outputs(1'b0);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs(cycle >= READY_CYCLE);
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset and %0d cycles after it", failure_count,
               CHECK_CYCLES);
    end else begin
      $display(
          "PASS every control output known and idle in reset and for %0d cycles after it, ready from cycle %0d",
          CHECK_CYCLES, READY_CYCLE);
    end
    $finish;
  end

endmodule
