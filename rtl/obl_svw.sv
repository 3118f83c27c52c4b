// Store vulnerability window tables
//
// Committing stores write their SSN into the SSBF entry of their granule and
// log their granule, mask and split flag by SSN in C7. Each accepted
// invalidation or eviction advances the event count and stamps its line row.
// Verify reads all three tables in C4, and the log once more in C5 for the
// training view, combinationally from flops, and sees the contents as they
// stand at the start of the cycle.

module obl_svw
  import obl_pkg::*;
(
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0]                    cmt_svw_write_c7,
    input  logic           [ COMMIT_LOAD_LANES-1:0][ SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4,
    output obl_ssn_t       [ COMMIT_LOAD_LANES-1:0]                    svw_ver_ssbf_ssn_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][STAMP_INDEX_W-1:0] ver_svw_stamp_index_c4,
    output obl_evt_t       [ COMMIT_LOAD_LANES-1:0]                    svw_ver_stamp_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_sal_index_c4,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                    svw_ver_sal_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_train_index_c5,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                    svw_ver_train_sal_c5,
    input  obl_l1_event_t                                              l1_lsu_event,
    output logic                                                       lsu_l1_event_ready,
    output obl_evt_t                                                   svw_event_count,
    // Kept for the wrap sweep, which is not built in this release
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_ssn_t                                                   ssn_commit_ssn
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic     [COMMIT_STORE_LANES-1:0]                   ssbf_write_valid_c7;
  logic     [COMMIT_STORE_LANES-1:0][SSBF_INDEX_W-1:0] ssbf_write_index_c7;
  obl_ssn_t [COMMIT_STORE_LANES-1:0]                   ssbf_write_ssn_c7;

  always_comb begin
    for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
      ssbf_write_valid_c7[lane] = cmt_svw_write_c7[lane].valid;
      ssbf_write_index_c7[lane] = SSBF_INDEX_W'(cmt_svw_write_c7[lane].granule);
      ssbf_write_ssn_c7[lane]   = cmt_svw_write_c7[lane].ssn;
    end
  end

  obl_ssbf u_ssbf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_valid_c7(ssbf_write_valid_c7),
      .write_index_c7(ssbf_write_index_c7),
      .write_ssn_c7  (ssbf_write_ssn_c7),
      .read_index_c4 (ver_svw_ssbf_index_c4),
      .read_ssn_c4   (svw_ver_ssbf_ssn_c4)
  );

  obl_store_log u_store_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_c7      (cmt_svw_write_c7),
      .event_count   (svw_event_count),
      .read_index_c4 (ver_svw_sal_index_c4),
      .read_entry_c4 (svw_ver_sal_c4),
      .train_index_c5(ver_svw_train_index_c5),
      .train_entry_c5(svw_ver_train_sal_c5)
  );

  obl_stamp_table u_stamp_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .l1_lsu_event      (l1_lsu_event),
      .lsu_l1_event_ready(lsu_l1_event_ready),
      .event_count       (svw_event_count),
      .read_index_c4     (ver_svw_stamp_index_c4),
      .read_stamp_c4     (svw_ver_stamp_c4)
  );

endmodule
