// Reset check of the synthesized obl_ssn_alloc netlist

module obl_ssn_alloc_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // No group fires and nothing retires, squashes or flushes, so an unknown
  // output can only come from state that reset left unknown.
  obl_rename_group_t                    rename_group = '0;
  obl_squash_t                          squash = '0;
  obl_flush_t                           flush = '0;

  // Outputs
  obl_ssn_t          [RENAME_WIDTH-1:0] slot_ssn;
  obl_ssn_t                             rename_ssn;
  obl_ssn_t                             commit_ssn;

  obl_ssn_alloc dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .ren_ssn_fire_rn0         (1'b0),
      .core_lsu_rename_group_rn0(rename_group),
      .core_lsu_squash          (squash),
      .cmt_all_flush_c8         (flush),
      .cmt_all_store_retire_c8  (2'b00),
      .ssn_ren_slot_ssn_rn0     (slot_ssn),
      .ssn_rename_ssn           (rename_ssn),
      .ssn_commit_ssn           (commit_ssn)
  );

  // Sequence numbers
  // Reset clears SSN_rename and SSN_commit to 0. The group holds no store, so
  // every slot gets SSN_rename, which is 0 as well.

  task automatic check_outputs();
    check_value("ssn_rename_ssn", 32'(rename_ssn), '0);
    check_value("ssn_commit_ssn", 32'(commit_ssn), '0);
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      check_value($sformatf("ssn_ren_slot_ssn_rn0[%0d]", i), 32'(slot_ssn[i]), '0);
    end
  endtask

  // Reset, then check every cycle
  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_outputs();
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_outputs();
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset and %0d cycles after it", failure_count,
               CHECK_CYCLES);
    end else begin
      $display("PASS every sequence number known and 0 in reset and for %0d cycles after it",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
