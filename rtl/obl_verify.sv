// Commit-stage load verification
//
// Each load lane reads the SSBF, stamp table and store address log in C4,
// with older in-flight stores forwarded, and C5 decides from that view
// whether the load re-executes. A re-executing load reads the L1 commit port
// and searches the SB in C5, merges those bytes with the older stores still in
// C5 to C7 in C6, and in C7 compares the result with its out-of-order value.
// C5 also reads the log at the SSN the SSBF showed, so that the verdict can
// tell the predictor whether that store wrote the load's bytes.

module obl_verify
  import obl_pkg::*;
  import obl_verify_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // Only REEXEC_ALL is read, and split loads are not verified yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_csr_ctrl_t                                                   csr_all_ctrl,
    input  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0]                    cmt_ver_load_c4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c4,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c5,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c6,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                    cmt_ver_store_c7,
    // Everything verify holds is younger than any flush point, so only valid is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_flush_t                                                      cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                            ver_cmt_hold,
    output obl_verdict_t        [ COMMIT_LOAD_LANES-1:0]                    ver_cmt_verdict_c7,
    output logic                [ COMMIT_LOAD_LANES-1:0][ SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4,
    input  obl_ssn_t            [ COMMIT_LOAD_LANES-1:0]                    svw_ver_ssbf_ssn_c4,
    output logic                [ COMMIT_LOAD_LANES-1:0][STAMP_INDEX_W-1:0] ver_svw_stamp_index_c4,
    input  obl_evt_t            [ COMMIT_LOAD_LANES-1:0]                    svw_ver_stamp_c4,
    output logic                [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_sal_index_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                    svw_ver_sal_c4,
    output logic                [ COMMIT_LOAD_LANES-1:0][  SAL_INDEX_W-1:0] ver_svw_train_index_c5,
    // The training view needs the granule and mask of the entry only
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                    svw_ver_train_sal_c5,
    /* verilator lint_on UNUSEDSIGNAL */
    output obl_sb_search_req_t                                              ver_sb_search_c5,
    input  obl_sb_search_resp_t                                             sb_ver_search_c6,
    output obl_l1_commit_req_t                                              lsu_l1_commit_req_c5,
    // sc_fail belongs to SC, which does not pass through verify
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_l1_commit_resp_t                                             l1_lsu_commit_resp_c6,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                [                   1:0]                    ver_csr_loads_reexec
);

  ver_load_t      [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load_q;
  ver_load_t      [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load_d;
  ver_result_t    [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] result_q;
  ver_result_t    [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] result_d;
  ver_svw_view_t  [COMMIT_LOAD_LANES-1:0]                        view_c5_q;
  ver_svw_view_t  [COMMIT_LOAD_LANES-1:0]                        view_c4;

  logic                                                          flush;
  logic                                                          hold;
  logic           [COMMIT_LOAD_LANES-1:0]                        need_c5;
  logic           [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] resp_write;
  logic                                                          resp_miss;
  logic                                                          reexec_start;
  ver_noted_t     [     NOTED_STORES-1:0]                        noted_c6;
  obl_data_t                                                     merged_c6;
  obl_ssn_t       [COMMIT_LOAD_LANES-1:0]                        ssbf_ssn_fwd_c4;
  obl_sal_entry_t [COMMIT_LOAD_LANES-1:0]                        sal_fwd_c4;
  logic           [COMMIT_LOAD_LANES-1:0]                        train_logged_c5;
  ver_train_t     [COMMIT_LOAD_LANES-1:0]                        train_c6_q;
  ver_train_t     [COMMIT_LOAD_LANES-1:0]                        train_c7_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [COMMIT_LOAD_LANES-1:0]                        issued_c5;
  logic                                                          retry_pending;
  ver_read_t                                                     read_inflight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush = cmt_all_flush_c8.valid;

  // C4 table reads
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      ver_svw_ssbf_index_c4[lane] = SSBF_INDEX_W'(cmt_ver_load_c4[lane].granule);
      ver_svw_stamp_index_c4[lane] =
          STAMP_INDEX_W'(cmt_ver_load_c4[lane].granule >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
      ver_svw_sal_index_c4[lane] = SAL_INDEX_W'(cmt_ver_load_c4[lane].pred_ssn);
    end
  end

  for (genvar lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin : g_forward
    obl_verify_forward u_forward (
        .load_c4        (cmt_ver_load_c4[lane]),
        .store_c4       (cmt_ver_store_c4),
        .store_c5       (cmt_ver_store_c5),
        .store_c6       (cmt_ver_store_c6),
        .store_c7       (cmt_ver_store_c7),
        .ssbf_ssn_c4    (svw_ver_ssbf_ssn_c4[lane]),
        .stamp_c4       (svw_ver_stamp_c4[lane]),
        .sal_c4         (svw_ver_sal_c4[lane]),
        .ssbf_ssn_fwd_c4(ssbf_ssn_fwd_c4[lane]),
        .sal_fwd_c4     (sal_fwd_c4[lane])
    );
  end

  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      view_c4[lane] = '{
          ssbf_ssn: ssbf_ssn_fwd_c4[lane],
          stamp: svw_ver_stamp_c4[lane],
          sal: sal_fwd_c4[lane],
          ref_ssn: cmt_ver_load_c4[lane].ref_ssn,
          ref_evt: cmt_ver_load_c4[lane].ref_evt,
          outcome: cmt_ver_load_c4[lane].outcome,
          pred_ssn: cmt_ver_load_c4[lane].pred_ssn,
          bypass_shift: cmt_ver_load_c4[lane].bypass_shift,
          mask: cmt_ver_load_c4[lane].mask
      };
    end
  end

  // C5 filter decision
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      need_c5[lane] = load_q[VER_C5][lane].valid && !load_q[VER_C5][lane].fault &&
          ver_filter_reexec(
        view_c5_q[lane],
        load_q[VER_C5][lane].granule,
        load_q[VER_C5][lane].offset,
        csr_all_ctrl.reexec_all
      );
    end
  end

  // C5 training read
  // The log is read at the SSN the SSBF showed in C4, one cycle after that
  // read, so the two table reads are never chained. Each source is compared
  // with the load before the select, which keeps the table mux off the
  // compare's critical path for forwarded stores.
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      ver_svw_train_index_c5[lane] = SAL_INDEX_W'(view_c5_q[lane].ssbf_ssn);
    end
  end

  for (genvar lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin : g_train
    obl_cmt_store_t [NOTED_STORES-1:0] candidate;

    // Oldest first: C7, C6, C5
    assign candidate = {cmt_ver_store_c5, cmt_ver_store_c6, cmt_ver_store_c7};

    always_comb begin
      train_logged_c5[lane] = svw_ver_train_sal_c5[lane].valid &&
          svw_ver_train_sal_c5[lane].granule == load_q[VER_C5][lane].granule &&
          |(svw_ver_train_sal_c5[lane].mask & view_c5_q[lane].mask);
      for (int store = 0; store < NOTED_STORES; store++) begin
        if (candidate[store].valid && obl_rob_older(
                candidate[store].rob_id, load_q[VER_C5][lane].rob_id
            ) && SAL_INDEX_W'(candidate[store].ssn) == ver_svw_train_index_c5[lane]) begin
          train_logged_c5[lane] = candidate[store].granule == load_q[VER_C5][lane].granule &&
              |(candidate[store].mask & view_c5_q[lane].mask);
        end
      end
    end
  end

  // Commit port, SB search and hold
  obl_verify_port u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_c8     (flush),
      .load         (load_q),
      .need_c5      (need_c5),
      .store_c5     (cmt_ver_store_c5),
      .store_c6     (cmt_ver_store_c6),
      .store_c7     (cmt_ver_store_c7),
      .resp_hit_c6  (l1_lsu_commit_resp_c6.hit),
      .hold         (hold),
      .l1_req_c5    (lsu_l1_commit_req_c5),
      .sb_search_c5 (ver_sb_search_c5),
      .noted_c6     (noted_c6),
      .resp_write   (resp_write),
      .resp_miss    (resp_miss),
      .reexec_start (reexec_start),
      .issued_c5    (issued_c5),
      .retry_pending(retry_pending),
      .read_inflight(read_inflight)
  );

  assign ver_cmt_hold         = hold;
  assign ver_csr_loads_reexec = {1'b0, reexec_start};

  // C6 merge
  obl_verify_merge u_merge (
      .l1_data_c6(l1_lsu_commit_resp_c6.data),
      .sb_c6     (sb_ver_search_c6),
      .noted_c6  (noted_c6),
      .merged_c6 (merged_c6)
  );

  // Stage registers
  // A read answer is written where its load will be after this edge, so it
  // lands correctly whether or not the pipeline advances.
  always_comb begin
    load_d   = load_q;
    result_d = result_q;
    if (!hold) begin
      for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
        load_d[VER_C5][lane] = '{
            valid: cmt_ver_load_c4[lane].valid,
            rob_id: cmt_ver_load_c4[lane].rob_id,
            oldest: cmt_ver_load_c4[lane].oldest,
            fault: cmt_ver_load_c4[lane].fault,
            granule: cmt_ver_load_c4[lane].granule,
            offset: cmt_ver_load_c4[lane].offset,
            size: cmt_ver_load_c4[lane].size,
            is_unsigned: cmt_ver_load_c4[lane].is_unsigned,
            is_fp: cmt_ver_load_c4[lane].is_fp,
            value: cmt_ver_load_c4[lane].value
        };
        load_d[VER_C6][lane] = load_q[VER_C5][lane];
        load_d[VER_C7][lane] = load_q[VER_C6][lane];
        result_d[VER_C5][lane] = '0;
        result_d[VER_C6][lane] = result_q[VER_C5][lane];
        result_d[VER_C6][lane].need = need_c5[lane];
        result_d[VER_C7][lane] = result_q[VER_C6][lane];
      end
    end

    for (int stage = 0; stage < VER_STAGES; stage++) begin
      for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
        if (resp_write[stage][lane]) begin
          result_d[stage][lane].done = 1'b1;
          result_d[stage][lane].miss = resp_miss;
          result_d[stage][lane].data = merged_c6;
        end
      end
    end

    if (flush) begin
      load_d   = '0;
      result_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= '0;
      result_q <= '0;
    end else if (flush || !hold || |resp_write) begin
      load_q   <= load_d;
      result_q <= result_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_c5_q <= '0;
    end else if (!hold) begin
      view_c5_q <= view_c4;
    end
  end

  // Training view, C6 and C7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_c6_q <= '0;
      train_c7_q <= '0;
    end else if (flush) begin
      train_c6_q <= '0;
      train_c7_q <= '0;
    end else if (!hold) begin
      for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
        train_c6_q[lane] <= '{ssn: view_c5_q[lane].ssbf_ssn, logged: train_logged_c5[lane]};
      end
      train_c7_q <= train_c6_q;
    end
  end

  // C7 compare and verdict
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      ver_cmt_verdict_c7[lane].valid = load_q[VER_C7][lane].valid && !hold;
      ver_cmt_verdict_c7[lane].reexecuted = result_q[VER_C7][lane].need;
      ver_cmt_verdict_c7[lane].train_ssn = train_c7_q[lane].ssn;
      ver_cmt_verdict_c7[lane].train_logged = train_c7_q[lane].logged;
      ver_cmt_verdict_c7[lane].l1_miss = result_q[VER_C7][lane].need && result_q[VER_C7][lane].miss;
      ver_cmt_verdict_c7[lane].mismatch   = result_q[VER_C7][lane].need &&
          !result_q[VER_C7][lane].miss &&
          ver_extract(
        result_q[VER_C7][lane].data,
        load_q[VER_C7][lane].offset,
        load_q[VER_C7][lane].size,
        load_q[VER_C7][lane].is_unsigned,
        load_q[VER_C7][lane].is_fp
      ) != load_q[VER_C7][lane].value;
    end
  end

endmodule
