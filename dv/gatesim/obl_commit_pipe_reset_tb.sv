// Reset check of the synthesized obl_commit_pipe netlist

module obl_commit_pipe_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // The ROB presents nothing, verify neither holds nor answers, and the store
  // buffer is empty with all of its entries free.
  obl_commit_group_t                            commit_group = '0;
  obl_data_t           [ COMMIT_READ_PORTS-1:0] read_data = '0;
  obl_tlb_resp_t       [  COMMIT_TLB_PORTS-1:0] tlb_response = '0;
  obl_ssn_t                                     commit_ssn = '0;
  obl_verdict_t        [ COMMIT_LOAD_LANES-1:0] verdict = '0;
  obl_l1_commit_req_t                           verify_l1_request = '0;
  obl_l1_commit_resp_t                          l1_response = '0;
  logic                [          SB_INDEX_W:0] sb_free_count = (SB_INDEX_W + 1)'(SB_ENTRIES);

  // Outputs
  logic                [    COMMIT_COUNT_W-1:0] commit_count;
  obl_retire_t                                  retire;
  obl_preg_t           [ COMMIT_READ_PORTS-1:0] read_tag;
  obl_prf_write_t                               prf_write;
  obl_tlb_req_t        [  COMMIT_TLB_PORTS-1:0] tlb_request;
  obl_flush_t                                   core_flush;
  obl_flush_t                                   all_flush;
  obl_free_t           [        FREE_WIDTH-1:0] release_tags;
  obl_free_t           [ COMMIT_LOAD_LANES-1:0] bypass_retire;
  obl_train_req_t      [ COMMIT_LOAD_LANES-1:0] train;
  logic                [                   1:0] store_retire;
  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0] verify_load_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] verify_store_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] verify_store_c5;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] verify_store_c6;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] verify_store_c7;
  obl_l1_commit_req_t                           l1_request;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] sb_write;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] svw_write;
  logic                                         sb_fence;
  logic                [                   1:0] csr_loads_retired;
  logic                [                   1:0] csr_stores_retired;
  logic                                         csr_flush;
  logic                                         csr_misspec;
  logic                                         csr_reexec_miss;

  obl_commit_pipe dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .rob_lsu_commit_c1          (commit_group),
      .lsu_rob_commit_count_c1    (commit_count),
      .lsu_rob_retire_c8          (retire),
      .svw_cmt_store_hold         (1'b0),
      .lsu_prf_commit_read_tag_c1 (read_tag),
      .prf_lsu_commit_read_data_c2(read_data),
      .lsu_prf_commit_write       (prf_write),
      .lsu_tlb_commit_req_c3      (tlb_request),
      .tlb_lsu_commit_resp_c4     (tlb_response),
      .core_lsu_irq               (1'b0),
      .lsu_core_flush_c8          (core_flush),
      .cmt_all_flush_c8           (all_flush),
      .cmt_ren_release_c8         (release_tags),
      .cmt_ren_bypass_retire_c8   (bypass_retire),
      .cmt_pred_train_c8          (train),
      .cmt_all_store_retire_c8    (store_retire),
      .ssn_commit_ssn             (commit_ssn),
      .cmt_ver_load_c4            (verify_load_c4),
      .cmt_ver_store_c4           (verify_store_c4),
      .cmt_ver_store_c5           (verify_store_c5),
      .cmt_ver_store_c6           (verify_store_c6),
      .cmt_ver_store_c7           (verify_store_c7),
      .ver_cmt_hold               (1'b0),
      .ver_cmt_verdict_c7         (verdict),
      .ver_cmt_l1_req_c5          (verify_l1_request),
      .lsu_l1_commit_req_c5       (l1_request),
      .l1_lsu_commit_resp_c6      (l1_response),
      .cmt_sb_write_c7            (sb_write),
      .cmt_svw_write_c7           (svw_write),
      .cmt_sb_fence               (sb_fence),
      .sb_cmt_free_count          (sb_free_count),
      .sb_empty                   (1'b1),
      .cmt_csr_loads_retired      (csr_loads_retired),
      .cmt_csr_stores_retired     (csr_stores_retired),
      .cmt_csr_flush              (csr_flush),
      .cmt_csr_misspec            (csr_misspec),
      .cmt_csr_reexec_miss        (csr_reexec_miss)
  );

  // Checks

  task automatic check_stores(string name, obl_cmt_store_t [COMMIT_STORE_LANES-1:0] stores);
    logic [31:0] bits;
    bits = '0;
    for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) bits[lane] = stores[lane].valid;
    check_value({name, ".valid"}, bits, '0);
  endtask

  // With no op presented nothing enters C1, so every stage stays empty and
  // nothing is requested, written, retired, flushed, released or counted.
  task automatic check_outputs();
    logic [31:0] bits;
    check_value("lsu_rob_commit_count_c1", 32'(commit_count), '0);
    check_value("lsu_rob_retire_c8.valid", 32'(retire.valid), '0);
    check_value("lsu_prf_commit_write.valid", 32'(prf_write.valid), '0);
    bits = '0;
    for (int port = 0; port < COMMIT_TLB_PORTS; port++) bits[port] = tlb_request[port].valid;
    check_value("lsu_tlb_commit_req_c3.valid", bits, '0);
    check_value("lsu_core_flush_c8.valid", 32'(core_flush.valid), '0);
    check_value("cmt_all_flush_c8.valid", 32'(all_flush.valid), '0);
    bits = '0;
    for (int i = 0; i < FREE_WIDTH; i++) bits[i] = release_tags[i].valid;
    check_value("cmt_ren_release_c8.valid", bits, '0);
    bits = '0;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) bits[lane] = bypass_retire[lane].valid;
    check_value("cmt_ren_bypass_retire_c8.valid", bits, '0);
    bits = '0;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) bits[lane] = train[lane].valid;
    check_value("cmt_pred_train_c8.valid", bits, '0);
    check_value("cmt_all_store_retire_c8", 32'(store_retire), '0);
    bits = '0;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) bits[lane] = verify_load_c4[lane].valid;
    check_value("cmt_ver_load_c4.valid", bits, '0);
    check_stores("cmt_ver_store_c4", verify_store_c4);
    check_stores("cmt_ver_store_c5", verify_store_c5);
    check_stores("cmt_ver_store_c6", verify_store_c6);
    check_stores("cmt_ver_store_c7", verify_store_c7);
    check_value("lsu_l1_commit_req_c5.valid", 32'(l1_request.valid), '0);
    check_stores("cmt_sb_write_c7", sb_write);
    check_stores("cmt_svw_write_c7", svw_write);
    check_value("cmt_sb_fence", 32'(sb_fence), '0);
    check_value("cmt_csr_loads_retired", 32'(csr_loads_retired), '0);
    check_value("cmt_csr_stores_retired", 32'(csr_stores_retired), '0);
    check_value("cmt_csr_flush", 32'(csr_flush), '0);
    check_value("cmt_csr_misspec", 32'(csr_misspec), '0);
    check_value("cmt_csr_reexec_miss", 32'(csr_reexec_miss), '0);
  endtask

  // Reset, then check every cycle
  int unsigned cycle;

  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_SETTLE) check_outputs();
    end
    @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset and %0d cycles after it", failure_count,
               CHECK_CYCLES);
    end else begin
      $display("PASS every control output known and idle in reset and for %0d cycles after it",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
