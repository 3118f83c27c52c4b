// Store vulnerability window tables
//
// Committing stores write their SSN into the SSBF entry of their granule and
// log their granule, mask and split flag by SSN in C7. Each accepted
// invalidation or eviction advances the event count and stamps its line.
// Verify reads all three tables in C4, and the log once more in C5 for the
// training view, combinationally from flops, and sees the contents as they
// stand at the start of the cycle. Three wrap sweeps keep every SSN and
// event count held in the tables close enough to the live counts for the
// 16-bit compares to stay exact, and stores are held while the SB spans 2^12
// SSNs, so that no ref_ssn falls far behind SSN_commit.

module obl_svw
  import obl_pkg::*;
  import obl_svw_pkg::*;
#(
    parameter int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES,
    parameter int unsigned SAL_ENTRIES = obl_pkg::SAL_ENTRIES,
    parameter int unsigned STAMP_SETS = obl_pkg::STAMP_SETS,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES),
    localparam int unsigned SSBF_ROWS = SSBF_ENTRIES / SSBF_BANKS,
    localparam int unsigned SSBF_ROW_W = $clog2(SSBF_ROWS),
    localparam int unsigned SAL_INDEX_W = $clog2(SAL_ENTRIES),
    localparam int unsigned STAMP_SET_W = $clog2(STAMP_SETS)
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0]                   cmt_svw_write_c7,
    input  logic           [ COMMIT_LOAD_LANES-1:0][SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4,
    output obl_ssn_t       [ COMMIT_LOAD_LANES-1:0]                   svw_ver_ssbf_ssn_c4,
    input  obl_line_t      [ COMMIT_LOAD_LANES-1:0]                   ver_svw_stamp_line_c4,
    output obl_evt_t       [ COMMIT_LOAD_LANES-1:0]                   svw_ver_stamp_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][ SAL_INDEX_W-1:0] ver_svw_sal_index_c4,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                   svw_ver_sal_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][ SAL_INDEX_W-1:0] ver_svw_train_index_c5,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                   svw_ver_train_sal_c5,
    input  obl_l1_event_t                                             l1_lsu_event,
    output logic                                                      lsu_l1_event_ready,
    output obl_evt_t                                                  svw_event_count,
    input  obl_ssn_t                                                  ssn_commit_ssn,
    input  obl_ssn_t                                                  sb_drained_ssn,
    output logic                                                      svw_cmt_store_hold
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

  // SSBF and its sweep against SSN_commit
  logic                        ssbf_sweep_active;
  logic       [SSBF_ROW_W-1:0] ssbf_sweep_row;
  svw_block_t                  ssbf_sweep_block;
  logic                        ssbf_sweep_conflict;
  logic                        ssbf_sweep_behind;

  obl_svw_sweep #(
      .STEPS(SSBF_ROWS)
  ) u_ssbf_sweep (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .count   (ssn_commit_ssn),
      .conflict(ssbf_sweep_conflict),
      .active  (ssbf_sweep_active),
      .step    (ssbf_sweep_row),
      .block   (ssbf_sweep_block),
      .behind  (ssbf_sweep_behind)
  );

  obl_ssbf #(
      .SSBF_ENTRIES(SSBF_ENTRIES)
  ) u_ssbf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_valid_c7(ssbf_write_valid_c7),
      .write_index_c7(ssbf_write_index_c7),
      .write_ssn_c7  (ssbf_write_ssn_c7),
      .read_index_c4 (ver_svw_ssbf_index_c4),
      .read_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .sweep_valid   (ssbf_sweep_active),
      .sweep_row     (ssbf_sweep_row),
      .sweep_block   (ssbf_sweep_block),
      .sweep_conflict(ssbf_sweep_conflict)
  );

  // Drain span hold
  // Stores can merge into an SB entry that waits for the drain port without
  // limit, so SSN_drained may fall any distance behind SSN_commit. We hold
  // stores once the SB spans 2^12 SSNs. The hold is registered to keep the
  // SB head mux off the C1 admission path, which lets a few more stores in.
  // A store can drain in the cycle after C7, before C8 counts it in
  // SSN_commit, so SSN_drained may lead by up to two stores. A lead reads as
  // a negative span here and never holds stores.
  obl_ssn_t drain_span;
  logic     drain_wide;
  logic     drain_hold_q;

  assign drain_span = ssn_commit_ssn - sb_drained_ssn;
  assign drain_wide = !drain_span[SSN_W-1] && drain_span >= obl_ssn_t'(1 << SWEEP_LIMIT_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_hold_q <= 1'b0;
    end else begin
      drain_hold_q <= drain_wide;
    end
  end

  assign svw_cmt_store_hold = ssbf_sweep_behind || drain_hold_q;

  // Store address log and its sweep against the event count
  logic                         log_sweep_active;
  logic       [SAL_INDEX_W-1:0] log_sweep_index;
  svw_block_t                   log_sweep_block;
  logic                         log_sweep_conflict;
  logic                         log_sweep_behind;

  obl_svw_sweep #(
      .STEPS(SAL_ENTRIES)
  ) u_log_sweep (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .count   (svw_event_count),
      .conflict(log_sweep_conflict),
      .active  (log_sweep_active),
      .step    (log_sweep_index),
      .block   (log_sweep_block),
      .behind  (log_sweep_behind)
  );

  obl_store_log #(
      .SAL_ENTRIES(SAL_ENTRIES)
  ) u_store_log (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_c7      (cmt_svw_write_c7),
      .event_count   (svw_event_count),
      .read_index_c4 (ver_svw_sal_index_c4),
      .read_entry_c4 (svw_ver_sal_c4),
      .train_index_c5(ver_svw_train_index_c5),
      .train_entry_c5(svw_ver_train_sal_c5),
      .sweep_valid   (log_sweep_active),
      .sweep_index   (log_sweep_index),
      .sweep_block   (log_sweep_block),
      .sweep_conflict(log_sweep_conflict)
  );

  // Stamp table and its sweep against the event count
  logic                         stamp_sweep_active;
  logic       [STAMP_SET_W-1:0] stamp_sweep_set;
  svw_block_t                   stamp_sweep_block;
  logic                         stamp_sweep_conflict;
  logic                         stamp_sweep_behind;

  obl_svw_sweep #(
      .STEPS(STAMP_SETS)
  ) u_stamp_sweep (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .count   (svw_event_count),
      .conflict(stamp_sweep_conflict),
      .active  (stamp_sweep_active),
      .step    (stamp_sweep_set),
      .block   (stamp_sweep_block),
      .behind  (stamp_sweep_behind)
  );

  obl_stamp_table #(
      .STAMP_SETS(STAMP_SETS)
  ) u_stamp_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .l1_lsu_event      (l1_lsu_event),
      .hold              (stamp_sweep_behind || log_sweep_behind),
      .lsu_l1_event_ready(lsu_l1_event_ready),
      .event_count       (svw_event_count),
      .read_line_c4      (ver_svw_stamp_line_c4),
      .read_stamp_c4     (svw_ver_stamp_c4),
      .sweep_valid       (stamp_sweep_active),
      .sweep_set         (stamp_sweep_set),
      .sweep_block       (stamp_sweep_block),
      .sweep_conflict    (stamp_sweep_conflict)
  );

endmodule
