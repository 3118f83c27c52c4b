// Simulation model of the ASAP7 fakeram7_256x32 macro (single port, no write mask)

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned DEPTH = 256;

  logic [31:0] memory_q[DEPTH];

  // A write returns the old word on rd_out. The read data is only promised
  // for the cycle after an enabled access, so a cycle without ce_in leaves it
  // unknown, as in the platform's own model. An unknown enable, write enable
  // or address corrupts every word it may have written.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else begin
      rd_out <= ce_in === 1'b1 && !$isunknown(addr_in) ? memory_q[addr_in] : 'x;
      if (we_in === 1'b1 && ce_in === 1'b1 && !$isunknown(addr_in)) begin
        memory_q[addr_in] <= wd_in;
      end else if (we_in !== 1'b0 && !$isunknown(addr_in)) begin
        memory_q[addr_in] <= 'x;
      end else if (we_in !== 1'b0) begin
        for (int word = 0; word < DEPTH; word++) memory_q[word] <= 'x;
      end
    end
  end

endmodule
