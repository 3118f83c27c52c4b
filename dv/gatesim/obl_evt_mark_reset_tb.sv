// Reset check of the synthesized obl_evt_mark netlist

module obl_evt_mark_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // No group fires, nothing retires and the event count stays at 0, so no
  // block starts and no mark may become valid.
  obl_rename_group_t rename_group = '0;
  obl_squash_t       squash = '0;
  obl_flush_t        flush = '0;
  obl_retire_t       retire = '0;
  obl_evt_t          event_count = '0;

  // Outputs
  obl_rob_mark_t     mark_aged;

  obl_evt_mark dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .ren_ssn_fire_rn0         (1'b0),
      .core_lsu_rename_group_rn0(rename_group),
      .core_lsu_squash          (squash),
      .cmt_all_flush_c8         (flush),
      .lsu_rob_retire_c8        (retire),
      .svw_event_count          (event_count),
      .mark_ver_aged            (mark_aged)
  );

  // The marks are invalid after reset
  task automatic check_outputs();
    if ($isunknown(mark_aged.valid)) fail($sformatf("mark_ver_aged.valid is %b", mark_aged.valid));
    else if (mark_aged.valid) fail("mark_ver_aged.valid is set with idle inputs");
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
      $display("PASS mark_ver_aged known and invalid in reset and for %0d cycles after it",
               CHECK_CYCLES);
    end
    $finish;
  end

endmodule
