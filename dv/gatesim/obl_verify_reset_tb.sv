// Reset check of the synthesized obl_verify netlist

module obl_verify_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned CHECK_CYCLES = 64;

  // The netlist is synthesized at the laid-out sizes, which make gatesim
  // hands over as OBL_LAYOUT_<name> defines, and its index ports are that
  // narrow.
  localparam int unsigned LAYOUT_SSBF_INDEX_W = $clog2(`OBL_LAYOUT_SSBF_ENTRIES);
  localparam int unsigned LAYOUT_SAL_INDEX_W = $clog2(`OBL_LAYOUT_SAL_ENTRIES);

  `include "obl_gatesim_checks.svh"

  // Inputs
  // The commit pipeline shows no load or store, the tables read as after
  // their own reset, and the register block sends its reset control bits
  // (REEXEC_ALL clear, PRED_ENABLE and COUNT_ENABLE set).
  obl_csr_ctrl_t                                                         control;
  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0]                          commit_load = '0;
  obl_rob_mark_t                                                         aged_mark = '0;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                          store_c4 = '0;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                          store_c5 = '0;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                          store_c6 = '0;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                          store_c7 = '0;
  obl_flush_t                                                            flush = '0;
  obl_ssn_t            [ COMMIT_LOAD_LANES-1:0]                          ssbf_ssn = '0;
  obl_evt_t            [ COMMIT_LOAD_LANES-1:0]                          stamp = '0;
  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                          sal_entry = '0;
  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                          train_sal_entry = '0;
  obl_sb_search_resp_t                                                   search_response = '0;
  obl_l1_commit_resp_t                                                   l1_response = '0;

  // Outputs
  logic                                                                  hold;
  obl_verdict_t        [ COMMIT_LOAD_LANES-1:0]                          verdict;
  logic                [ COMMIT_LOAD_LANES-1:0][LAYOUT_SSBF_INDEX_W-1:0] ssbf_index;
  obl_line_t           [ COMMIT_LOAD_LANES-1:0]                          stamp_line;
  logic                [ COMMIT_LOAD_LANES-1:0][ LAYOUT_SAL_INDEX_W-1:0] sal_index;
  logic                [ COMMIT_LOAD_LANES-1:0][ LAYOUT_SAL_INDEX_W-1:0] train_index;
  obl_sb_search_req_t                                                    search_request;
  obl_l1_commit_req_t                                                    l1_request;
  logic                [                   1:0]                          csr_loads_reexec;
  logic                                                                  csr_reexec_ssbf;
  logic                                                                  csr_reexec_stamp;
  logic                                                                  csr_reexec_bypass;
  logic                                                                  csr_reexec_aged;

  obl_verify dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .csr_all_ctrl          (control),
      .cmt_ver_load_c4       (commit_load),
      .mark_ver_aged         (aged_mark),
      .cmt_ver_store_c4      (store_c4),
      .cmt_ver_store_c5      (store_c5),
      .cmt_ver_store_c6      (store_c6),
      .cmt_ver_store_c7      (store_c7),
      .cmt_all_flush_c8      (flush),
      .ver_cmt_hold          (hold),
      .ver_cmt_verdict_c7    (verdict),
      .ver_svw_ssbf_index_c4 (ssbf_index),
      .svw_ver_ssbf_ssn_c4   (ssbf_ssn),
      .ver_svw_stamp_line_c4 (stamp_line),
      .svw_ver_stamp_c4      (stamp),
      .ver_svw_sal_index_c4  (sal_index),
      .svw_ver_sal_c4        (sal_entry),
      .ver_svw_train_index_c5(train_index),
      .svw_ver_train_sal_c5  (train_sal_entry),
      .ver_sb_search_c5      (search_request),
      .sb_ver_search_c6      (search_response),
      .lsu_l1_commit_req_c5  (l1_request),
      .l1_lsu_commit_resp_c6 (l1_response),
      .ver_csr_loads_reexec  (csr_loads_reexec),
      .ver_csr_reexec_ssbf   (csr_reexec_ssbf),
      .ver_csr_reexec_stamp  (csr_reexec_stamp),
      .ver_csr_reexec_bypass (csr_reexec_bypass),
      .ver_csr_reexec_aged   (csr_reexec_aged)
  );

  // Checks

  // With no load in C4 nothing is verified or re-executed, so the hold, the
  // verdicts, both requests and the counts stay low in reset and after it.
  task automatic check_outputs();
    logic [31:0] bits;
    check_value("ver_cmt_hold", 32'(hold), '0);
    bits = '0;
    for (int i = 0; i < COMMIT_LOAD_LANES; i++) bits[i] = verdict[i].valid;
    check_value("ver_cmt_verdict_c7.valid", bits, '0);
    check_value("ver_sb_search_c5.valid", 32'(search_request.valid), '0);
    check_value("lsu_l1_commit_req_c5.valid", 32'(l1_request.valid), '0);
    check_value("ver_csr_loads_reexec", 32'(csr_loads_reexec), '0);
    check_value("ver_csr_reexec_ssbf", 32'(csr_reexec_ssbf), '0);
    check_value("ver_csr_reexec_stamp", 32'(csr_reexec_stamp), '0);
    check_value("ver_csr_reexec_bypass", 32'(csr_reexec_bypass), '0);
    check_value("ver_csr_reexec_aged", 32'(csr_reexec_aged), '0);
  endtask

  // Reset, then check every cycle
  int unsigned cycle;
  int unsigned netlist_index_bits;

  initial begin
    failure_count = 0;
    control.reexec_all = 1'b0;
    control.predictor_enable = 1'b1;
    control.counters_enable = 1'b1;
    netlist_index_bits = $bits(dut.ver_svw_ssbf_index_c4) + $bits(dut.ver_svw_sal_index_c4);
    if (netlist_index_bits != $bits(ssbf_index) + $bits(sal_index))
      fail("index ports of the netlist do not have the laid-out widths");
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
