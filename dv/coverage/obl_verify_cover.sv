// Cover points of verify: re-execution by filter term and result

module obl_verify_cover
  import obl_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input obl_verdict_t [COMMIT_LOAD_LANES-1:0] ver_cmt_verdict_c7
);

  typedef enum logic [1:0] {
    RESULT_MATCH    = 2'd0,
    RESULT_MISMATCH = 2'd1,
    RESULT_L1_MISS  = 2'd2
  } result_e;

  covergroup obl_reexec_cg with function sample (obl_reexec_cause_e cause, result_e result);
    cp_cause_result: coverpoint {cause, result} {
      bins ssbf_match = {{OBL_REEXEC_SSBF, RESULT_MATCH}};
      bins ssbf_mismatch = {{OBL_REEXEC_SSBF, RESULT_MISMATCH}};
      bins ssbf_l1_miss = {{OBL_REEXEC_SSBF, RESULT_L1_MISS}};
      bins stamp_match = {{OBL_REEXEC_STAMP, RESULT_MATCH}};
      bins stamp_mismatch = {{OBL_REEXEC_STAMP, RESULT_MISMATCH}};
      bins stamp_l1_miss = {{OBL_REEXEC_STAMP, RESULT_L1_MISS}};
      bins bypass_match = {{OBL_REEXEC_BYPASS, RESULT_MATCH}};
      bins bypass_mismatch = {{OBL_REEXEC_BYPASS, RESULT_MISMATCH}};
      bins bypass_l1_miss = {{OBL_REEXEC_BYPASS, RESULT_L1_MISS}};
      bins forced_match = {{OBL_REEXEC_FORCED, RESULT_MATCH}};
      bins forced_mismatch = {{OBL_REEXEC_FORCED, RESULT_MISMATCH}};
      bins forced_l1_miss = {{OBL_REEXEC_FORCED, RESULT_L1_MISS}};
    }
  endgroup

  obl_reexec_cg reexec = new;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
        if (ver_cmt_verdict_c7[lane].valid && ver_cmt_verdict_c7[lane].reexecuted) begin
          reexec.sample(ver_cmt_verdict_c7[lane].cause,
                        ver_cmt_verdict_c7[lane].l1_miss ? RESULT_L1_MISS :
                        ver_cmt_verdict_c7[lane].mismatch ? RESULT_MISMATCH : RESULT_MATCH);
        end
      end
    end
  end

endmodule

bind obl_verify obl_verify_cover u_verify_cover (.*);
