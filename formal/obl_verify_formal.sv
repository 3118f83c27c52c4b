// Verify proof harness: no load commits unverified while the SVW says it may be stale
//
// The commit pipe around verify is modelled from its rules in
// obl_verify_env_formal. The SVW read data is free, which stands for every
// table content.

module obl_verify_formal
  import obl_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  obl_csr_ctrl_t                                csr_all_ctrl,
    input  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4,
    input  obl_rob_mark_t                                mark_ver_aged,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c4,
    input  obl_flush_t                                   cmt_all_flush_c8,
    input  obl_ssn_t            [ COMMIT_LOAD_LANES-1:0] svw_ver_ssbf_ssn_c4,
    input  obl_evt_t            [ COMMIT_LOAD_LANES-1:0] svw_ver_stamp_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0] svw_ver_sal_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0] svw_ver_train_sal_c5,
    input  obl_sb_search_resp_t                          sb_ver_search_c6,
    input  obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    input  logic                [ COMMIT_LOAD_LANES-1:0] track_pick,
    output logic                                         ver_cmt_hold
);

  localparam int unsigned LOADS = COMMIT_LOAD_LANES;
  localparam int unsigned STORES = COMMIT_STORE_LANES;
  localparam int unsigned STAGES = 3;
  localparam int unsigned PIPE_STORES = (STAGES + 1) * STORES;

  // Commit pipe, C5 to C7
  obl_cmt_store_t [STAGES-1:0][STORES-1:0] store_q;
  logic                                    flush;
  logic                                    advance;

  obl_verify_env_formal u_env (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmt_ver_load_c4 (cmt_ver_load_c4),
      .cmt_ver_store_c4(cmt_ver_store_c4),
      .cmt_all_flush_c8(cmt_all_flush_c8),
      .ver_cmt_hold    (ver_cmt_hold),
      .pipe_flush      (flush),
      .pipe_advance    (advance),
      .pipe_load_c5_c7 (),
      .pipe_store_c5_c7(store_q)
  );

  // Unit under proof
  obl_verdict_t       [LOADS-1:0]                   verdict_c7;
  logic               [LOADS-1:0][SSBF_INDEX_W-1:0] ssbf_index_c4;
  obl_line_t          [LOADS-1:0]                   stamp_line_c4;
  logic               [LOADS-1:0][ SAL_INDEX_W-1:0] sal_index_c4;
  logic               [LOADS-1:0][ SAL_INDEX_W-1:0] train_index_c5;
  obl_sb_search_req_t                               sb_search_c5;
  obl_l1_commit_req_t                               l1_req_c5;
  logic               [      1:0]                   loads_reexec;
  logic                                             reexec_ssbf;
  logic                                             reexec_stamp;
  logic                                             reexec_bypass;
  logic                                             reexec_aged;

  obl_verify u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .csr_all_ctrl          (csr_all_ctrl),
      .cmt_ver_load_c4       (cmt_ver_load_c4),
      .mark_ver_aged         (mark_ver_aged),
      .cmt_ver_store_c4      (cmt_ver_store_c4),
      .cmt_ver_store_c5      (store_q[0]),
      .cmt_ver_store_c6      (store_q[1]),
      .cmt_ver_store_c7      (store_q[2]),
      .cmt_all_flush_c8      (cmt_all_flush_c8),
      .ver_cmt_hold          (ver_cmt_hold),
      .ver_cmt_verdict_c7    (verdict_c7),
      .ver_svw_ssbf_index_c4 (ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_line_c4 (stamp_line_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_svw_train_index_c5(train_index_c5),
      .svw_ver_train_sal_c5  (svw_ver_train_sal_c5),
      .ver_sb_search_c5      (sb_search_c5),
      .sb_ver_search_c6      (sb_ver_search_c6),
      .lsu_l1_commit_req_c5  (l1_req_c5),
      .l1_lsu_commit_resp_c6 (l1_lsu_commit_resp_c6),
      .ver_csr_loads_reexec  (loads_reexec),
      .ver_csr_reexec_ssbf   (reexec_ssbf),
      .ver_csr_reexec_stamp  (reexec_stamp),
      .ver_csr_reexec_bypass (reexec_bypass),
      .ver_csr_reexec_aged   (reexec_aged)
  );

  // Every store in C4 to C7, youngest stage first
  obl_cmt_store_t [PIPE_STORES-1:0] pipe_store;

  assign pipe_store = {store_q[2], store_q[1], store_q[0], cmt_ver_store_c4};

  // SVW state of each load once every older store in the pipe has written
  // it. The youngest older store of the same index wins, found by age alone.
  // A cache-reading load is stale when that SSBF entry is newer than its
  // ref_ssn, it is no younger than the older event mark (free here), or its
  // line stamp is newer than its ref_evt. A bypassing load is
  // stale when the entry no longer holds its predicted store, or the log
  // entry of that store is missing, split or of another granule, or its line
  // was stamped after that store committed. A store still in the pipe will
  // log an event count no older than the current stamp.
  logic     [LOADS-1:0][PIPE_STORES-1:0] older_match;
  logic     [LOADS-1:0][PIPE_STORES-1:0] older_log;
  logic     [LOADS-1:0][PIPE_STORES-1:0] youngest_match;
  logic     [LOADS-1:0][PIPE_STORES-1:0] youngest_log;
  obl_ssn_t [LOADS-1:0]                  ssbf_now;
  logic     [LOADS-1:0]                  log_ok;
  logic     [LOADS-1:0]                  cache_read;
  logic     [LOADS-1:0]                  stale;
  logic     [LOADS-1:0]                  must_reexec;

  always_comb begin
    for (int l = 0; l < LOADS; l++) begin
      for (int s = 0; s < PIPE_STORES; s++) begin
        older_match[l][s] = pipe_store[s].valid &&
            obl_rob_older(pipe_store[s].rob_id, cmt_ver_load_c4[l].rob_id) &&
            SSBF_INDEX_W'(pipe_store[s].granule) == SSBF_INDEX_W'(cmt_ver_load_c4[l].granule);
        older_log[l][s] = pipe_store[s].valid &&
            obl_rob_older(pipe_store[s].rob_id, cmt_ver_load_c4[l].rob_id) &&
            SAL_INDEX_W'(pipe_store[s].ssn) == SAL_INDEX_W'(cmt_ver_load_c4[l].pred_ssn);
      end
      for (int s = 0; s < PIPE_STORES; s++) begin
        youngest_match[l][s] = older_match[l][s];
        youngest_log[l][s]   = older_log[l][s];
        for (int t = 0; t < PIPE_STORES; t++) begin
          if (obl_rob_older(pipe_store[s].rob_id, pipe_store[t].rob_id)) begin
            youngest_match[l][s] &= !older_match[l][t];
            youngest_log[l][s] &= !older_log[l][t];
          end
        end
      end

      ssbf_now[l] = svw_ver_ssbf_ssn_c4[l];
      log_ok[l] = svw_ver_sal_c4[l].valid && !svw_ver_sal_c4[l].split &&
          svw_ver_sal_c4[l].granule == cmt_ver_load_c4[l].granule &&
          !obl_ssn_newer(svw_ver_stamp_c4[l], svw_ver_sal_c4[l].evt);
      for (int s = 0; s < PIPE_STORES; s++) begin
        if (youngest_match[l][s]) begin
          ssbf_now[l] = pipe_store[s].ssn;
        end
        if (youngest_log[l][s]) begin
          log_ok[l] = !pipe_store[s].split && pipe_store[s].granule == cmt_ver_load_c4[l].granule;
        end
      end

      cache_read[l] = cmt_ver_load_c4[l].outcome == OBL_OUTCOME_NORMAL ||
          cmt_ver_load_c4[l].outcome == OBL_OUTCOME_DELAYED;
      if (cache_read[l]) begin
        stale[l] = obl_ssn_newer(ssbf_now[l], cmt_ver_load_c4[l].ref_ssn) ||
            (mark_ver_aged.valid && !obl_rob_older(mark_ver_aged.rob_id, cmt_ver_load_c4[l].rob_id)) ||
            obl_ssn_newer(svw_ver_stamp_c4[l], cmt_ver_load_c4[l].ref_evt);
      end else begin
        stale[l] = ssbf_now[l] != cmt_ver_load_c4[l].pred_ssn || !log_ok[l];
      end
      must_reexec[l] = rst_ni && advance && !flush && cmt_ver_load_c4[l].valid &&
          !cmt_ver_load_c4[l].fault && stale[l];
    end
  end

  // Tracked load
  logic               tracking_q;
  logic               track_lane_q;
  logic         [1:0] track_stage_q;
  obl_granule_t       track_granule_q;
  logic               track_read_q;
  logic               track_capture;
  logic               track_lane;
  logic               track_leaves;
  obl_verdict_t       track_verdict;

  assign track_capture = !tracking_q && |(track_pick & must_reexec);
  assign track_lane    = !(track_pick[0] && must_reexec[0]);
  assign track_leaves  = tracking_q && track_stage_q == 2'd2 && advance;
  assign track_verdict = verdict_c7[track_lane_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q      <= 1'b0;
      track_lane_q    <= 1'b0;
      track_stage_q   <= '0;
      track_granule_q <= '0;
      track_read_q    <= 1'b0;
    end else if (track_capture) begin
      tracking_q      <= 1'b1;
      track_lane_q    <= track_lane;
      track_stage_q   <= '0;
      track_granule_q <= cmt_ver_load_c4[track_lane].granule;
      track_read_q    <= 1'b0;
    end else if (tracking_q) begin
      if (flush || track_leaves) begin
        tracking_q <= 1'b0;
      end else if (advance) begin
        track_stage_q <= track_stage_q + 2'd1;
      end
      if (l1_req_c5.valid && l1_req_c5.paddr[PA_W-1:GRANULE_OFFSET_W] == track_granule_q) begin
        track_read_q <= 1'b1;
      end
    end
  end

  // A stale load gets a read and leaves C7 marked re-executed
  a_reexecuted :
  assert property (@(posedge clk_i) !track_leaves ||
                   (track_verdict.valid && track_verdict.reexecuted));

  a_read_issued :
  assert property (@(posedge clk_i) !track_leaves || track_read_q);

  // Inductive strengthening
  // The tracked load is followed inside verify, so that k-induction closes
  // the proof without unrolling from reset.
  logic track_state_ok;

  always_comb begin
    track_state_ok = 1'b1;
    if (tracking_q) begin
      if (!u_dut.load_q[track_stage_q][track_lane_q].valid ||
          u_dut.load_q[track_stage_q][track_lane_q].fault ||
          u_dut.load_q[track_stage_q][track_lane_q].granule != track_granule_q ||
          track_stage_q == 2'd3) begin
        track_state_ok = 1'b0;
      end
      if (track_stage_q == 2'd0 && !obl_verify_pkg::ver_filter_reexec(
              u_dut.view_c5_q[track_lane_q],
              u_dut.load_q[0][track_lane_q].granule,
              u_dut.load_q[0][track_lane_q].offset,
              1'b0
          )) begin
        track_state_ok = 1'b0;
      end
      if (track_stage_q == 2'd0 &&
          u_dut.filter_cause_c5_q[track_lane_q] != obl_verify_pkg::ver_filter_cause(
              u_dut.view_c5_q[track_lane_q],
              u_dut.load_q[0][track_lane_q].granule,
              u_dut.load_q[0][track_lane_q].offset,
              1'b0
          )) begin
        track_state_ok = 1'b0;
      end
      if (track_stage_q == 2'd0 && u_dut.u_port.issued_q[track_lane_q] && !track_read_q) begin
        track_state_ok = 1'b0;
      end
      if (track_stage_q != 2'd0 && !(u_dut.result_q[track_stage_q][track_lane_q].need &&
                                      track_read_q)) begin
        track_state_ok = 1'b0;
      end
    end
  end

  a_track_state :
  assert property (@(posedge clk_i) !rst_ni || track_state_ok);

  // Registered decision and hold
  logic [LOADS-1:0] regs_load_valid_c5;
  logic [LOADS-1:0] regs_load_fault_c5;

  always_comb begin
    for (int l = 0; l < LOADS; l++) begin
      regs_load_valid_c5[l] = u_dut.load_q[0][l].valid;
      regs_load_fault_c5[l] = u_dut.load_q[0][l].fault;
    end
  end

  obl_verify_regs_formal u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .need_c5_q        (u_dut.need_c5_q),
      .load_valid_c5    (regs_load_valid_c5),
      .load_fault_c5    (regs_load_fault_c5),
      .reexec_all_c5_q  (u_dut.reexec_all_c5_q),
      .filter_cause_c5_q(u_dut.filter_cause_c5_q),
      .hold_out_q       (u_dut.u_port.hold_out_q),
      .advance_q        (u_dut.u_port.advance_q),
      .retry_valid      (u_dut.u_port.retry_q.valid),
      .read_valid       (u_dut.u_port.read_q.valid),
      .read_retry       (u_dut.u_port.read_q.retry),
      .wait_c5          (u_dut.u_port.wait_c5),
      .grant_c5         (u_dut.u_port.grant_c5)
  );

  c_stale_leaves :
  cover property (@(posedge clk_i) track_leaves && ver_cmt_hold == 1'b0 && track_lane_q);

endmodule
