// Commit-stage load verification
//
// Each load lane reads the SSBF, stamp table and store address log in C4,
// with older in-flight stores forwarded, and the filter judges that view in C4
// too, together with REEXEC_ALL. The re-execute decision and the commit hold
// are registered, so the hold leaves verify straight from a flop.
// A re-executing load reads the L1 commit port
// and searches the SB in C5, merges those bytes with the older stores still in
// C5 to C7 in C6, and in C7 compares the result with its out-of-order value.
// C5 also reads the log at the SSN the SSBF showed, so that the verdict can
// tell the predictor whether that store wrote the load's bytes.

module obl_verify
  import obl_pkg::*;
  import obl_verify_pkg::*;
#(
    parameter  int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES,
    parameter  int unsigned SAL_ENTRIES  = obl_pkg::SAL_ENTRIES,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES),
    localparam int unsigned SAL_INDEX_W  = $clog2(SAL_ENTRIES)
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    // Only REEXEC_ALL is read. Split loads are compared by the commit port.
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_csr_ctrl_t                                                  csr_all_ctrl,
    input  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0]                   cmt_ver_load_c4,
    /* verilator lint_on UNUSEDSIGNAL */
    input  obl_rob_mark_t                                                  mark_ver_aged,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                   cmt_ver_store_c4,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                   cmt_ver_store_c5,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                   cmt_ver_store_c6,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0]                   cmt_ver_store_c7,
    // Everything verify holds is younger than any flush point, so only valid is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_flush_t                                                     cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                           ver_cmt_hold,
    output obl_verdict_t        [ COMMIT_LOAD_LANES-1:0]                   ver_cmt_verdict_c7,
    output logic                [ COMMIT_LOAD_LANES-1:0][SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4,
    input  obl_ssn_t            [ COMMIT_LOAD_LANES-1:0]                   svw_ver_ssbf_ssn_c4,
    output obl_line_t           [ COMMIT_LOAD_LANES-1:0]                   ver_svw_stamp_line_c4,
    input  obl_evt_t            [ COMMIT_LOAD_LANES-1:0]                   svw_ver_stamp_c4,
    output logic                [ COMMIT_LOAD_LANES-1:0][ SAL_INDEX_W-1:0] ver_svw_sal_index_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                   svw_ver_sal_c4,
    output logic                [ COMMIT_LOAD_LANES-1:0][ SAL_INDEX_W-1:0] ver_svw_train_index_c5,
    // The training view does not need the entry's evt
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0]                   svw_ver_train_sal_c5,
    /* verilator lint_on UNUSEDSIGNAL */
    output obl_sb_search_req_t                                             ver_sb_search_c5,
    input  obl_sb_search_resp_t                                            sb_ver_search_c6,
    output obl_l1_commit_req_t                                             lsu_l1_commit_req_c5,
    // sc_fail belongs to SC, which does not pass through verify
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_l1_commit_resp_t                                            l1_lsu_commit_resp_c6,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                [                   1:0]                   ver_csr_loads_reexec,
    output logic                                                           ver_csr_reexec_ssbf,
    output logic                                                           ver_csr_reexec_stamp,
    output logic                                                           ver_csr_reexec_bypass,
    output logic                                                           ver_csr_reexec_aged
);

  ver_load_t         [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load_q;
  ver_load_t         [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load_d;
  ver_result_t       [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] result_q;
  ver_result_t       [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] result_d;
  ver_svw_view_t     [COMMIT_LOAD_LANES-1:0]                        view_c5_q;
  ver_svw_view_t     [COMMIT_LOAD_LANES-1:0]                        view_c4;
  obl_reexec_cause_e [COMMIT_LOAD_LANES-1:0]                        filter_cause_c4;
  obl_reexec_cause_e [COMMIT_LOAD_LANES-1:0]                        filter_cause_c5_q;
  logic                                                             reexec_all_c5_q;
  logic              [COMMIT_LOAD_LANES-1:0]                        need_c4;
  logic              [COMMIT_LOAD_LANES-1:0]                        need_c5_q;

  logic                                                             flush;
  logic                                                             hold;
  logic                                                             hold_out;
  logic              [COMMIT_LOAD_LANES-1:0]                        need_c5;
  obl_reexec_cause_e [COMMIT_LOAD_LANES-1:0]                        cause_c5;
  logic              [COMMIT_LOAD_LANES-1:0]                        start_c5;
  obl_reexec_cause_e                                                start_cause_c5;
  logic              [       VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] resp_write;
  logic                                                             resp_miss;
  ver_noted_t        [     NOTED_STORES-1:0]                        noted_c6;
  obl_data_t                                                        merged_c6;
  obl_ssn_t          [COMMIT_LOAD_LANES-1:0]                        ssbf_ssn_fwd_c4;
  obl_sal_entry_t    [COMMIT_LOAD_LANES-1:0]                        sal_fwd_c4;
  logic              [COMMIT_LOAD_LANES-1:0]                        train_logged_c5;
  ver_train_t        [COMMIT_LOAD_LANES-1:0]                        train_c6_q;
  ver_train_t        [COMMIT_LOAD_LANES-1:0]                        train_c7_q;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [COMMIT_LOAD_LANES-1:0]                        issued_c5;
  logic                                                             retry_pending;
  ver_read_t                                                        read_inflight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign flush = cmt_all_flush_c8.valid;

  // C4 table reads
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      ver_svw_ssbf_index_c4[lane] = SSBF_INDEX_W'(cmt_ver_load_c4[lane].granule);
      ver_svw_stamp_line_c4[lane] =
          LINE_ADDR_W'(cmt_ver_load_c4[lane].granule >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
      ver_svw_sal_index_c4[lane] = SAL_INDEX_W'(cmt_ver_load_c4[lane].pred_ssn);
    end
  end

  // C4 forwarding
  // Older stores of the load's own group and every store in C5 to C7 have not
  // written the tables yet. They are matched on the index bits they will
  // write, so the view is what the tables hold once they are in.
  localparam int unsigned C4_CANDIDATES = 4 * COMMIT_STORE_LANES;

  for (genvar lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin : g_forward
    obl_cmt_store_t [C4_CANDIDATES-1:0]                   candidate;
    logic           [C4_CANDIDATES-1:0]                   live;
    logic           [C4_CANDIDATES-1:0][SSBF_INDEX_W-1:0] ssbf_key;
    logic           [C4_CANDIDATES-1:0][ SAL_INDEX_W-1:0] sal_key;
    logic           [C4_CANDIDATES-1:0]                   ssbf_pick;
    logic           [C4_CANDIDATES-1:0]                   sal_pick;

    // Oldest first: C7, C6, C5, then the load's own group in C4
    assign candidate = {cmt_ver_store_c4, cmt_ver_store_c5, cmt_ver_store_c6, cmt_ver_store_c7};

    always_comb begin
      for (int store = 0; store < C4_CANDIDATES; store++) begin
        live[store] = candidate[store].valid &&
            obl_rob_older(candidate[store].rob_id, cmt_ver_load_c4[lane].rob_id);
        ssbf_key[store] = SSBF_INDEX_W'(candidate[store].granule);
        sal_key[store] = SAL_INDEX_W'(candidate[store].ssn);
      end
    end

    obl_verify_forward #(
        .CANDIDATES(C4_CANDIDATES),
        .KEY_W     (SSBF_INDEX_W)
    ) u_ssbf_forward (
        .candidate_live(live),
        .candidate_key (ssbf_key),
        .key           (ver_svw_ssbf_index_c4[lane]),
        .pick          (ssbf_pick)
    );

    obl_verify_forward #(
        .CANDIDATES(C4_CANDIDATES),
        .KEY_W     (SAL_INDEX_W)
    ) u_sal_forward (
        .candidate_live(live),
        .candidate_key (sal_key),
        .key           (ver_svw_sal_index_c4[lane]),
        .pick          (sal_pick)
    );

    // A store still in the pipeline has not drained, so no event can lie
    // between it and this load. Its log evt is set to the load's own stamp,
    // which keeps a stamp compare against it false.
    always_comb begin
      ssbf_ssn_fwd_c4[lane] = |ssbf_pick ? '0 : svw_ver_ssbf_ssn_c4[lane];
      sal_fwd_c4[lane] = |sal_pick ? '0 : svw_ver_sal_c4[lane];
      for (int store = 0; store < C4_CANDIDATES; store++) begin
        if (ssbf_pick[store]) ssbf_ssn_fwd_c4[lane] |= candidate[store].ssn;
        if (sal_pick[store]) begin
          sal_fwd_c4[lane].granule |= candidate[store].granule;
          sal_fwd_c4[lane].mask |= candidate[store].mask;
          sal_fwd_c4[lane].split |= candidate[store].split;
        end
      end
      if (|sal_pick) begin
        sal_fwd_c4[lane].valid = 1'b1;
        sal_fwd_c4[lane].evt   = svw_ver_stamp_c4[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      view_c4[lane] = '{
          ssbf_ssn: ssbf_ssn_fwd_c4[lane],
          stamp: svw_ver_stamp_c4[lane],
          sal: sal_fwd_c4[lane],
          ref_ssn: cmt_ver_load_c4[lane].ref_ssn,
          ref_evt: cmt_ver_load_c4[lane].ref_evt,
          aged: mark_ver_aged.valid &&
              !obl_rob_older(mark_ver_aged.rob_id, cmt_ver_load_c4[lane].rob_id),
          outcome: cmt_ver_load_c4[lane].outcome,
          pred_ssn: cmt_ver_load_c4[lane].pred_ssn,
          bypass_shift: cmt_ver_load_c4[lane].bypass_shift,
          mask: cmt_ver_load_c4[lane].mask
      };
    end
  end

  // Filter decision
  // We judge the view in C4 and register the decision beside it, because the
  // hold it feeds reaches the store buffer, the SSBF and rename in the same
  // cycle. REEXEC_ALL is sampled here too, in the load's last C4 cycle, so a
  // load keeps the mode it entered C5 with while it waits there, and a write
  // to CTRL reaches the loads that enter C5 from the second cycle after it.
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      filter_cause_c4[lane] = ver_filter_cause(view_c4[lane], cmt_ver_load_c4[lane].granule,
                                               cmt_ver_load_c4[lane].offset, 1'b0);
      need_c4[lane] = cmt_ver_load_c4[lane].valid && !cmt_ver_load_c4[lane].fault &&
          (csr_all_ctrl.reexec_all || filter_cause_c4[lane] != OBL_REEXEC_NONE);
    end
  end

  // C5 cause, for the counters and the verdict
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      cause_c5[lane] = OBL_REEXEC_NONE;
      if (load_q[VER_C5][lane].valid && !load_q[VER_C5][lane].fault) begin
        cause_c5[lane] = reexec_all_c5_q ? OBL_REEXEC_FORCED : filter_cause_c5_q[lane];
      end
    end
  end

  assign need_c5 = need_c5_q;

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
    obl_cmt_store_t [NOTED_STORES-1:0]                  candidate;
    logic           [NOTED_STORES-1:0]                  live;
    logic           [NOTED_STORES-1:0][SAL_INDEX_W-1:0] sal_key;
    logic           [NOTED_STORES-1:0]                  logged;
    logic           [NOTED_STORES-1:0]                  pick;

    // Oldest first: C7, C6, C5
    assign candidate = {cmt_ver_store_c5, cmt_ver_store_c6, cmt_ver_store_c7};

    always_comb begin
      for (int store = 0; store < NOTED_STORES; store++) begin
        live[store] = candidate[store].valid &&
            obl_rob_older(candidate[store].rob_id, load_q[VER_C5][lane].rob_id);
        sal_key[store] = SAL_INDEX_W'(candidate[store].ssn);
        logged[store] = candidate[store].granule == load_q[VER_C5][lane].granule &&
            |(candidate[store].mask & view_c5_q[lane].mask);
      end

      // Lane 1 is picked for a split store and speaks for both halves
      for (int store = 1; store < NOTED_STORES; store += 2) begin
        logged[store] |= candidate[store].split && logged[store-1];
      end
    end

    obl_verify_forward #(
        .CANDIDATES(NOTED_STORES),
        .KEY_W     (SAL_INDEX_W)
    ) u_train_forward (
        .candidate_live(live),
        .candidate_key (sal_key),
        .key           (ver_svw_train_index_c5[lane]),
        .pick          (pick)
    );

    always_comb begin
      if (|pick) begin
        train_logged_c5[lane] = |(pick & logged);
      end else begin
        train_logged_c5[lane] = obl_sal_wrote(svw_ver_train_sal_c5[lane],
                                              load_q[VER_C5][lane].granule, view_c5_q[lane].mask);
      end
    end
  end

  // Commit port, SB search and hold
  obl_verify_port u_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_c8     (flush),
      .load         (load_q),
      .need_c4      (need_c4),
      .need_c5      (need_c5),
      .store_c5     (cmt_ver_store_c5),
      .store_c6     (cmt_ver_store_c6),
      .store_c7     (cmt_ver_store_c7),
      .resp_hit_c6  (l1_lsu_commit_resp_c6.hit),
      .hold         (hold),
      .hold_out     (hold_out),
      .l1_req_c5    (lsu_l1_commit_req_c5),
      .sb_search_c5 (ver_sb_search_c5),
      .noted_c6     (noted_c6),
      .resp_write   (resp_write),
      .resp_miss    (resp_miss),
      .start_c5     (start_c5),
      .issued_c5    (issued_c5),
      .retry_pending(retry_pending),
      .read_inflight(read_inflight)
  );

  assign ver_cmt_hold         = hold_out;
  assign ver_csr_loads_reexec = {1'b0, |start_c5};

  // Cause counts, at most one read starts per cycle
  always_comb begin
    start_cause_c5 = OBL_REEXEC_NONE;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      if (start_c5[lane]) start_cause_c5 = cause_c5[lane];
    end
  end

  assign ver_csr_reexec_ssbf   = start_cause_c5 == OBL_REEXEC_SSBF;
  assign ver_csr_reexec_stamp  = start_cause_c5 == OBL_REEXEC_STAMP;
  assign ver_csr_reexec_bypass = start_cause_c5 == OBL_REEXEC_BYPASS;
  assign ver_csr_reexec_aged   = start_cause_c5 == OBL_REEXEC_AGED;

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
        result_d[VER_C6][lane].cause = cause_c5[lane];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_cause_c5_q <= {COMMIT_LOAD_LANES{OBL_REEXEC_NONE}};
      reexec_all_c5_q   <= 1'b0;
    end else if (!hold) begin
      filter_cause_c5_q <= filter_cause_c4;
      reexec_all_c5_q   <= csr_all_ctrl.reexec_all;
    end
  end

  // The decision is cleared with the load, so it needs no valid gate in C5.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_c5_q <= '0;
    end else if (flush) begin
      need_c5_q <= '0;
    end else if (!hold) begin
      need_c5_q <= need_c4;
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
      ver_cmt_verdict_c7[lane].cause = result_q[VER_C7][lane].cause;
      ver_cmt_verdict_c7[lane].train_ssn = train_c7_q[lane].ssn;
      ver_cmt_verdict_c7[lane].train_logged = train_c7_q[lane].logged;
      ver_cmt_verdict_c7[lane].l1_miss = result_q[VER_C7][lane].need && result_q[VER_C7][lane].miss;
      ver_cmt_verdict_c7[lane].mismatch   = result_q[VER_C7][lane].need &&
          !result_q[VER_C7][lane].miss &&
          obl_load_extract(
        {XLEN'(0), result_q[VER_C7][lane].data},
        load_q[VER_C7][lane].offset,
        load_q[VER_C7][lane].size,
        load_q[VER_C7][lane].is_unsigned,
        load_q[VER_C7][lane].is_fp
      ) != load_q[VER_C7][lane].value;
    end
  end

endmodule
