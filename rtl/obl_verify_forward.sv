// C4 forwarding of older in-flight stores onto one load lane's SVW reads

module obl_verify_forward
  import obl_pkg::*;
(
    // Only the address, age and predicted SSN of the load are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_cmt_load_t                           load_c4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0] store_c4,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0] store_c5,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0] store_c6,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0] store_c7,
    input  obl_ssn_t                                ssbf_ssn_c4,
    input  obl_evt_t                                stamp_c4,
    input  obl_sal_entry_t                          sal_c4,
    output obl_ssn_t                                ssbf_ssn_fwd_c4,
    output obl_sal_entry_t                          sal_fwd_c4
);

  localparam int unsigned CANDIDATES = 4 * COMMIT_STORE_LANES;

  obl_cmt_store_t [CANDIDATES-1:0] candidate;

  // Oldest first: C7, C6, C5, then the load's own group in C4
  assign candidate = {store_c4, store_c5, store_c6, store_c7};

  // The tables are matched on their index bits only, the way the stores will
  // write them, so the result is what the tables hold once these stores are in.
  always_comb begin
    ssbf_ssn_fwd_c4 = ssbf_ssn_c4;
    sal_fwd_c4      = sal_c4;
    for (int store = 0; store < CANDIDATES; store++) begin
      if (candidate[store].valid && obl_rob_older(candidate[store].rob_id, load_c4.rob_id)) begin
        if (SSBF_INDEX_W'(candidate[store].granule) == SSBF_INDEX_W'(load_c4.granule)) begin
          ssbf_ssn_fwd_c4 = candidate[store].ssn;
        end

        // A store still in the pipeline has not drained, so no event can lie
        // between it and this load. Its log evt is set to the load's own
        // stamp, which keeps a stamp compare against it false.
        if (SAL_INDEX_W'(candidate[store].ssn) == SAL_INDEX_W'(load_c4.pred_ssn)) begin
          sal_fwd_c4 = '{
              valid: 1'b1,
              granule: candidate[store].granule,
              mask: candidate[store].mask,
              split: candidate[store].split,
              evt: stamp_c4
          };
        end
      end
    end
  end

endmodule
