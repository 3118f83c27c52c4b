// Reset synchronizer unit testbench

module obl_reset_sync_tb;

  logic clk_i;
  logic rst_ni;
  logic rst_sync_no;
  int   errors;

  obl_reset_sync u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_no)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Release after exactly two rising edges, assertion at once
  task automatic check_cycle(int unsigned hold_cycles, logic near_falling_edge);
    rst_ni = 1'b0;
    #0.1;
    if (rst_sync_no !== 1'b0) begin
      errors++;
      $display("ERROR assertion did not pass through at once");
    end
    repeat (hold_cycles) @(posedge clk_i);
    #0.3 rst_ni = 1'b1;
    @(posedge clk_i);
    #0.1;
    if (rst_sync_no !== 1'b0) begin
      errors++;
      $display("ERROR released after one edge");
    end
    @(posedge clk_i);
    #0.1;
    if (rst_sync_no !== 1'b1) begin
      errors++;
      $display("ERROR not released after two edges");
    end
    repeat (3) @(posedge clk_i);
    if (near_falling_edge) @(negedge clk_i);
    #0.4;
  endtask

  initial begin
    errors = 0;
    rst_ni = 1'b0;
    check_cycle(2, 1'b0);
    check_cycle(1, 1'b1);
    // Assertion mid-cycle, away from any edge
    check_cycle(5, 1'b1);
    // A pulse shorter than a clock period still resets
    @(negedge clk_i);
    rst_ni = 1'b0;
    #0.2;
    if (rst_sync_no !== 1'b0) begin
      errors++;
      $display("ERROR short reset pulse missed");
    end
    rst_ni = 1'b1;
    if (errors == 0) $display("PASS reset_release\n1 passed, 0 failed");
    else $display("FAIL reset_release (%0d errors)\n0 passed, 1 failed", errors);
    if (errors != 0) $fatal(1, "reset synchronizer unit test failed");
    $finish;
  end

endmodule
