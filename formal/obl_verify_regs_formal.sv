// Registered decision and hold of verify, for both verify proof harnesses

module obl_verify_regs_formal
  import obl_pkg::*;
#(
    localparam int unsigned LOADS = COMMIT_LOAD_LANES
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic              [LOADS-1:0] need_c5_q,
    input logic              [LOADS-1:0] load_valid_c5,
    input logic              [LOADS-1:0] load_fault_c5,
    input logic                          reexec_all_c5_q,
    input obl_reexec_cause_e [LOADS-1:0] filter_cause_c5_q,
    input logic                          hold_out_q,
    input logic                          advance_q,
    input logic                          retry_valid,
    input logic                          read_valid,
    input logic                          read_retry,
    input logic              [LOADS-1:0] wait_c5,
    input logic              [LOADS-1:0] grant_c5
);

  // Both agree with the C5 state they were worked out for
  logic decision_ok;
  logic hold_ok;

  always_comb begin
    decision_ok = 1'b1;
    for (int l = 0; l < LOADS; l++) begin
      if (need_c5_q[l] != (load_valid_c5[l] && !load_fault_c5[l] &&
                           (reexec_all_c5_q || filter_cause_c5_q[l] != OBL_REEXEC_NONE))) begin
        decision_ok = 1'b0;
      end
    end
    hold_ok = hold_out_q == !advance_q &&
        hold_out_q == (retry_valid || (read_valid && read_retry) || |(wait_c5 & ~grant_c5));
  end

  a_decision_registered :
  assert property (@(posedge clk_i) !rst_ni || decision_ok);

  a_hold_registered :
  assert property (@(posedge clk_i) !rst_ni || hold_ok);

endmodule
