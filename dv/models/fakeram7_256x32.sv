// Simulation model of the ASAP7 fakeram7_256x32 macro (single port, no write mask)

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] memory_q[256];

  // A write returns the old word on rd_out
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory_q[addr_in];
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
      end
    end
  end

endmodule
