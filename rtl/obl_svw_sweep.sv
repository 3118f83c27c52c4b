// Wrap sweep sequencer for one SVW table
//
// Each time the watched count enters a new block of 2^13, the sequencer walks
// the table's steps from 0, one per cycle, and the table raises the stale
// values of the current step to the start of the previous block.
// A step that the table writes for another reason in the same cycle is
// retried in the next one. If the count advances 2^12 past the start of the
// block before the walk ends, behind is raised until it does.

module obl_svw_sweep
  import obl_pkg::*;
  import obl_svw_pkg::*;
#(
    parameter  int unsigned STEPS  = 128,
    localparam int unsigned STEP_W = $clog2(STEPS)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [ SSN_W-1:0] count,
    input  logic                    conflict,
    output logic                    active,
    output logic       [STEP_W-1:0] step,
    output svw_block_t              block,
    output logic                    behind
);

  logic                    active_q;
  logic       [STEP_W-1:0] step_q;
  svw_block_t              block_q;
  logic                    start;
  logic                    advance;
  logic                    last;

  assign start   = count[SSN_W-1:SWEEP_PERIOD_W] != block_q;
  assign advance = active_q && !conflict;
  assign last    = step_q == STEP_W'(STEPS - 1);

  // A new block before the walk ends starts it again, and the new walk raises
  // everything the old one had not reached. Behind keeps this from happening
  // in operation, because it stops the count half way through the block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      step_q   <= '0;
      block_q  <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      step_q   <= '0;
      block_q  <= count[SSN_W-1:SWEEP_PERIOD_W];
    end else if (advance) begin
      active_q <= !last;
      step_q   <= last ? '0 : step_q + 1'b1;
    end
  end

  assign active = active_q;
  assign step   = step_q;
  assign block  = block_q;
  assign behind = active_q && count[SWEEP_LIMIT_W];

endmodule
