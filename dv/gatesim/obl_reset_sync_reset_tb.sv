// Reset check of the synthesized obl_reset_sync netlist

module obl_reset_sync_reset_tb;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned CHECK_CYCLES = 64;

  `include "obl_gatesim_checks.svh"

  logic rst_sync_n;

  obl_reset_sync dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_sync_no(rst_sync_n)
  );

  task automatic check_level(string when, logic expected);
    if ($isunknown(rst_sync_n)) fail($sformatf("rst_sync_no is %b %s", rst_sync_n, when));
    else if (rst_sync_n !== expected) fail($sformatf("rst_sync_no is %b %s", rst_sync_n, when));
  endtask

  // Assertion, release and a second assertion in mid-cycle
  // The output must follow an assertion at once, without a clock edge,
  // because every unit behind it resets asynchronously.
  initial begin
    failure_count = 0;
    rst_n = 1'b0;
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_level($sformatf("in reset cycle %0d", cycle), 1'b0);
    end
    @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_level($sformatf("in cycle %0d after release", cycle), cycle >= SYNC_CYCLES);
    end

    #2 rst_n = 1'b0;
    #1 check_level("1 ns after a mid-cycle assertion", 1'b0);
    repeat (2) @(negedge clk);
    check_level("two cycles into the second reset", 1'b0);
    @(posedge clk);
    #1 rst_n = 1'b1;
    for (int cycle = 0; cycle < SYNC_CYCLES + 1; cycle++) begin
      @(negedge clk);
      check_level($sformatf("in cycle %0d after the second release", cycle), cycle >= SYNC_CYCLES);
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks", failure_count);
    end else begin
      $display(
          "PASS rst_sync_no low in reset, high from cycle %0d after release, low at once on assertion",
          SYNC_CYCLES);
    end
    $finish;
  end

endmodule
