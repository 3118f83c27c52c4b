// Clock, reset and failure counting shared by the gate-level reset checks

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned failure_count;

  task automatic fail(string message);
    if (failure_count < 20) $display("FAIL %s at %0t", message, $time);
    failure_count++;
  endtask

  task automatic check_value(string name, logic [31:0] bits, logic [31:0] expected);
    if ($isunknown(bits)) fail($sformatf("%s is %b", name, bits));
    else if (bits != expected) fail($sformatf("%s is %0d, expected %0d", name, bits, expected));
  endtask
