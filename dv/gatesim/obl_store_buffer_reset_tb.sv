// Reset check of the synthesized obl_store_buffer netlist

module obl_store_buffer_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // Commit writes nothing and the search is idle. The L1 takes drains, as an
  // idle cache does, so a drain valid left unknown would show at once.
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] sb_write = '0;
  obl_sb_search_req_t                           search_request = '0;
  obl_ssn_t                                     commit_ssn = '0;

  // Outputs
  logic                [          SB_INDEX_W:0] free_count;
  logic                                         empty;
  obl_sb_search_resp_t                          search_response;
  obl_l1_drain_t       [COMMIT_STORE_LANES-1:0] drain;
  obl_ssn_t                                     drained_ssn;
  logic                                         csr_full;

  obl_store_buffer dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cmt_sb_write_c7   (sb_write),
      .cmt_sb_fence      (1'b0),
      .sb_cmt_free_count (free_count),
      .sb_empty          (empty),
      .ver_sb_search_c5  (search_request),
      .sb_ver_search_c6  (search_response),
      .lsu_l1_drain      (drain),
      .l1_lsu_drain_ready(2'b11),
      .ssn_commit_ssn    (commit_ssn),
      .sb_drained_ssn    (drained_ssn),
      .sb_csr_full       (csr_full)
  );

  // Checks

  // Reset empties the buffer, so it offers all 16 entries, drains nothing and
  // reports SSN_drained equal to SSN_commit. A search of an empty buffer
  // supplies no byte. The free count and empty flag are not specified while
  // reset is held, so they are checked only after it.
  task automatic check_outputs(bit in_reset);
    logic [31:0] bits;
    bits = '0;
    for (int i = 0; i < COMMIT_STORE_LANES; i++) bits[i] = drain[i].valid;
    check_value("lsu_l1_drain.valid", bits, '0);
    check_value("sb_csr_full", 32'(csr_full), '0);
    if (in_reset) return;
    check_value("sb_cmt_free_count", 32'(free_count), SB_ENTRIES);
    check_value("sb_empty", 32'(empty), 32'd1);
    check_value("sb_drained_ssn", 32'(drained_ssn), 32'(commit_ssn));
    check_value("sb_ver_search_c6.mask", 32'(search_response.mask), '0);
  endtask

  // Reset, then check every cycle
  int unsigned cycle;

  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_SETTLE) check_outputs(1'b1);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs(1'b0);
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset and %0d cycles after it", failure_count,
               CHECK_CYCLES);
    end else begin
      $display(
          "PASS every control output known and at its reset value in reset and for %0d cycles after it",
          CHECK_CYCLES);
    end
    $finish;
  end

endmodule
