// Reset check of the synthesized obl_bypass_rename netlist

module obl_bypass_rename_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned READY_LIMIT = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // Every request is idle and every payload is zero, so an unknown control
  // output can only come from state that reset left unknown.
  obl_rename_group_t                                rename_group = '0;
  obl_ssn_t                 [     RENAME_WIDTH-1:0] slot_ssn = '0;
  obl_ssn_t                                         rename_ssn = '0;
  obl_ssn_t                                         commit_ssn = '0;
  obl_ssn_t                                         drained_ssn = '0;
  obl_pred_result_t         [     RENAME_WIDTH-1:0] pred_result = '0;
  obl_squash_t                                      squash = '0;
  obl_flush_t                                       flush = '0;
  obl_free_t                [       FREE_WIDTH-1:0] release_tags = '0;
  obl_free_t                [COMMIT_LOAD_LANES-1:0] bypass_retire = '0;

  // Outputs
  logic                                             rename_ready;
  obl_rename_result_group_t                         rename_result;
  logic                                             ssn_fire;
  obl_free_t                [       FREE_WIDTH-1:0] free;
  logic                                             csr_stall;
  logic                     [                  1:0] csr_bypass_direct;
  logic                     [                  1:0] csr_bypass_extract;
  logic                     [                  1:0] csr_delayed;

  obl_bypass_rename dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .core_lsu_rename_valid_rn0 (1'b0),
      .core_lsu_rename_group_rn0 (rename_group),
      .lsu_core_rename_ready_rn0 (rename_ready),
      .lsu_core_rename_result_rn2(rename_result),
      .ren_ssn_fire_rn0          (ssn_fire),
      .ssn_ren_slot_ssn_rn0      (slot_ssn),
      .ssn_rename_ssn            (rename_ssn),
      .ssn_commit_ssn            (commit_ssn),
      .sb_drained_ssn            (drained_ssn),
      .pred_ren_result_rn1       (pred_result),
      .pred_ren_stall            (1'b0),
      .pred_ren_busy             (1'b0),
      .core_lsu_squash           (squash),
      .cmt_all_flush_c8          (flush),
      .cmt_ren_release_c8        (release_tags),
      .cmt_ren_bypass_retire_c8  (bypass_retire),
      .cmt_all_store_retire_c8   (2'b00),
      .lsu_core_free             (free),
      .ren_csr_stall             (csr_stall),
      .ren_csr_bypass_direct     (csr_bypass_direct),
      .ren_csr_bypass_extract    (csr_bypass_extract),
      .ren_csr_delayed           (csr_delayed)
  );

  // Control outputs
  // Nothing is renamed or freed while the inputs are idle, so every valid,
  // fire, stall and count output must also be zero, not only known.

  task automatic check_outputs();
    logic [31:0] bits;
    bits = '0;
    for (int i = 0; i < RENAME_WIDTH; i++) bits[i] = rename_result[i].valid;
    check_value("lsu_core_rename_result_rn2.valid", bits, '0);
    check_value("ren_ssn_fire_rn0", 32'(ssn_fire), '0);
    bits = '0;
    for (int i = 0; i < FREE_WIDTH; i++) bits[i] = free[i].valid;
    check_value("lsu_core_free.valid", bits, '0);
    check_value("ren_csr_stall", 32'(csr_stall), '0);
    check_value("ren_csr_bypass_direct", 32'(csr_bypass_direct), '0);
    check_value("ren_csr_bypass_extract", 32'(csr_bypass_extract), '0);
    check_value("ren_csr_delayed", 32'(csr_delayed), '0);
  endtask

  // Reset, then check every cycle
  // A known but stuck ready also fails, so the unit must take work within
  // READY_LIMIT cycles of reset and stay ready while its inputs are idle.
  int unsigned cycle;
  int          ready_cycle;

  initial begin
    failure_count = 0;
    ready_cycle = -1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
      if ($isunknown(rename_ready))
        fail($sformatf("lsu_core_rename_ready_rn0 is %b", rename_ready));
      else if (ready_cycle >= 0 && !rename_ready)
        fail("lsu_core_rename_ready_rn0 fell with idle inputs");
      else if (ready_cycle < 0 && rename_ready) ready_cycle = cycle;
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in %0d cycles after reset", failure_count, CHECK_CYCLES);
    end else if (ready_cycle < 0 || ready_cycle >= READY_LIMIT) begin
      $display("FAIL lsu_core_rename_ready_rn0 not set within %0d cycles after reset", READY_LIMIT);
    end else begin
      $display(
          "PASS every control output known and idle for %0d cycles after reset, ready after %0d",
          CHECK_CYCLES, ready_cycle);
    end
    $finish;
  end

endmodule
