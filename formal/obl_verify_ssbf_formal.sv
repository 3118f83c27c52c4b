// SSBF and verify proof harness: no load commits unverified while its SSBF
// entry is newer than its ref_ssn
//
// Stores reach C7 and write a small SSBF there, loads read it in C4 through
// verify's forwarding, and the commit pipe around them is the one of the
// verify harness (obl_verify_env_formal). A shadow copy of the SSBF is kept
// from the same writes, and a cache-reading load that leaves C7 without
// re-execution must have a ref_ssn no older than the shadow entry of its
// granule once every older store has written.

module obl_verify_ssbf_formal
  import obl_pkg::*;
#(
    parameter  int unsigned SSBF_ENTRIES = 4,
    parameter  int unsigned SSBF_BANKS   = 2,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  obl_csr_ctrl_t                                csr_all_ctrl,
    input  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4,
    input  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c4,
    input  obl_flush_t                                   cmt_all_flush_c8,
    input  obl_evt_t            [ COMMIT_LOAD_LANES-1:0] svw_ver_stamp_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0] svw_ver_sal_c4,
    input  obl_sal_entry_t      [ COMMIT_LOAD_LANES-1:0] svw_ver_train_sal_c5,
    input  obl_sb_search_resp_t                          sb_ver_search_c6,
    input  obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    output logic                                         ver_cmt_hold
);

  localparam int unsigned LOADS = COMMIT_LOAD_LANES;
  localparam int unsigned STORES = COMMIT_STORE_LANES;
  localparam int unsigned STAGES = 3;
  localparam int unsigned C7 = STAGES - 1;

  typedef logic [SSBF_INDEX_W-1:0] index_t;

  // Commit pipe, C5 to C7
  obl_cmt_load_t  [STAGES-1:0][ LOADS-1:0] load_q;
  obl_cmt_store_t [STAGES-1:0][STORES-1:0] store_q;
  logic           [STAGES-1:0][ LOADS-1:0] load_read;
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
      .pipe_load_c5_c7 (load_q),
      .pipe_store_c5_c7(store_q)
  );

  always_comb begin
    for (int g = 0; g < STAGES; g++) begin
      for (int l = 0; l < LOADS; l++) begin
        load_read[g][l] = load_q[g][l].outcome inside {OBL_OUTCOME_NORMAL, OBL_OUTCOME_DELAYED};
      end
    end
  end

  // C7 store writes, as the commit pipe gates them
  logic [STORES-1:0] write_valid_c7;
  index_t [STORES-1:0] write_index_c7;
  obl_ssn_t [STORES-1:0] write_ssn_c7;

  always_comb begin
    for (int s = 0; s < STORES; s++) begin
      write_valid_c7[s] = rst_ni && store_q[C7][s].valid && advance && !flush;
      write_index_c7[s] = index_t'(store_q[C7][s].granule);
      write_ssn_c7[s]   = store_q[C7][s].ssn;
    end
  end

  // Units under proof
  obl_ssn_t [LOADS-1:0] ssbf_ssn_c4;
  index_t   [LOADS-1:0] ssbf_index_c4;
  logic                 sweep_conflict;

  // The wrap sweep is held idle here. The SVW checker covers it in simulation,
  // where it keeps every SSBF value inside the sweep window.
  obl_ssbf #(
      .SSBF_ENTRIES(SSBF_ENTRIES),
      .SSBF_BANKS  (SSBF_BANKS)
  ) u_ssbf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_valid_c7(write_valid_c7),
      .write_index_c7(write_index_c7),
      .write_ssn_c7  (write_ssn_c7),
      .read_index_c4 (ssbf_index_c4),
      .read_ssn_c4   (ssbf_ssn_c4),
      .sweep_valid   (1'b0),
      .sweep_row     ('0),
      .sweep_block   ('0),
      .sweep_conflict(sweep_conflict)
  );

  obl_verdict_t       [LOADS-1:0]                  verdict_c7;
  obl_line_t          [LOADS-1:0]                  stamp_line_c4;
  logic               [LOADS-1:0][SAL_INDEX_W-1:0] sal_index_c4;
  logic               [LOADS-1:0][SAL_INDEX_W-1:0] train_index_c5;
  obl_sb_search_req_t                              sb_search_c5;
  obl_l1_commit_req_t                              l1_req_c5;
  logic               [      1:0]                  loads_reexec;
  logic                                            reexec_ssbf;
  logic                                            reexec_stamp;
  logic                                            reexec_bypass;

  obl_verify #(
      .SSBF_ENTRIES(SSBF_ENTRIES)
  ) u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .csr_all_ctrl          (csr_all_ctrl),
      .cmt_ver_load_c4       (cmt_ver_load_c4),
      .cmt_ver_store_c4      (cmt_ver_store_c4),
      .cmt_ver_store_c5      (store_q[0]),
      .cmt_ver_store_c6      (store_q[1]),
      .cmt_ver_store_c7      (store_q[2]),
      .cmt_all_flush_c8      (cmt_all_flush_c8),
      .ver_cmt_hold          (ver_cmt_hold),
      .ver_cmt_verdict_c7    (verdict_c7),
      .ver_svw_ssbf_index_c4 (ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (ssbf_ssn_c4),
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
      .ver_csr_reexec_bypass (reexec_bypass)
  );

  // Shadow SSBF, written by the same C7 stores, lane 1 last
  obl_ssn_t [SSBF_ENTRIES-1:0] shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= '0;
    end else begin
      for (int s = 0; s < STORES; s++) begin
        if (write_valid_c7[s]) begin
          shadow_q[write_index_c7[s]] <= write_ssn_c7[s];
        end
      end
    end
  end

  // Shadow entry a load in stage from_stage sees once every older store in
  // C5 to C7 has written. Stores are visited oldest first (C7 lane 0 to C5
  // lane 1), so the last match is the youngest older store.
  function automatic obl_ssn_t shadow_after(int from_stage, obl_rob_id_t rob, index_t index,
                                            obl_ssn_t [SSBF_ENTRIES-1:0] shadow,
                                            obl_cmt_store_t [STAGES-1:0][STORES-1:0] stores);
    obl_ssn_t ssn;
    ssn = shadow[index];
    for (int g = STAGES - 1; g >= from_stage; g--) begin
      for (int s = 0; s < STORES; s++) begin
        if (stores[g][s].valid && obl_rob_older(
                stores[g][s].rob_id, rob
            ) && index_t'(stores[g][s].granule) == index) begin
          ssn = stores[g][s].ssn;
        end
      end
    end
    return ssn;
  endfunction

  // Loads leaving C7 unverified
  logic     [LOADS-1:0] leaves_unverified;
  obl_ssn_t [LOADS-1:0] shadow_c7;
  logic     [LOADS-1:0] commit_ok;

  always_comb begin
    for (int l = 0; l < LOADS; l++) begin
      leaves_unverified[l] = rst_ni && !flush && verdict_c7[l].valid &&
          !verdict_c7[l].reexecuted && load_q[C7][l].valid && !load_q[C7][l].fault &&
          load_read[C7][l];
      shadow_c7[l] = shadow_after(C7, load_q[C7][l].rob_id, index_t'(load_q[C7][l].granule),
                                  shadow_q, store_q);
      commit_ok[l] = !leaves_unverified[l] || !obl_ssn_newer(shadow_c7[l], load_q[C7][l].ref_ssn);
    end
  end

`ifdef FORMAL
  // Committed load, in the form the proof engines take
  for (genvar l = 0; l < LOADS; l++) begin : g_commit
    a_ref_covers_shadow :
    assert property (@(posedge clk_i) commit_ok[l]);
  end
`else
  for (genvar l = 0; l < LOADS; l++) begin : g_commit
    a_ref_covers_shadow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) leaves_unverified[l] |-> !obl_ssn_newer(
        shadow_c7[l], load_q[C7][l].ref_ssn
    ));
  end
`endif

  // Inductive strengthening
  // The SSBF matches its shadow, verify's stages hold the loads of the pipe
  // model, and the C5 view and the C6 and C7 need bits agree with the shadow
  // a load will see. Together these close k-induction without unrolling
  // from reset.
  logic ssbf_ok;
  logic stages_ok;

  always_comb begin
    ssbf_ok = 1'b1;
    for (int i = 0; i < SSBF_ENTRIES; i++) begin
      if (u_ssbf.ssn_q[i%SSBF_BANKS][i/SSBF_BANKS] != shadow_q[i]) begin
        ssbf_ok = 1'b0;
      end
    end

    stages_ok = 1'b1;
    for (int g = 0; g < STAGES; g++) begin
      for (int l = 0; l < LOADS; l++) begin
        if (u_dut.load_q[g][l].valid != load_q[g][l].valid) begin
          stages_ok = 1'b0;
        end
        if (load_q[g][l].valid && (u_dut.load_q[g][l].rob_id != load_q[g][l].rob_id ||
            u_dut.load_q[g][l].fault != load_q[g][l].fault ||
            index_t'(u_dut.load_q[g][l].granule) != index_t'(load_q[g][l].granule))) begin
          stages_ok = 1'b0;
        end
        if (load_q[g][l].valid && !load_q[g][l].fault && load_read[g][l]) begin
          if (g == 0) begin
            if (u_dut.view_c5_q[l].ssbf_ssn != shadow_after(
                    0, load_q[0][l].rob_id, index_t'(load_q[0][l].granule), shadow_q, store_q
                ) || u_dut.view_c5_q[l].ref_ssn != load_q[0][l].ref_ssn || !(
                    u_dut.view_c5_q[l].outcome inside {OBL_OUTCOME_NORMAL, OBL_OUTCOME_DELAYED}) ||
                    u_dut.filter_cause_c5_q[l] != obl_verify_pkg::ver_filter_cause(
                    u_dut.view_c5_q[l], u_dut.load_q[0][l].granule, u_dut.load_q[0][l].offset, 1'b0
                )) begin
              stages_ok = 1'b0;
            end
          end else if (!u_dut.result_q[g][l].need && obl_ssn_newer(
                  shadow_after(
                      g, load_q[g][l].rob_id, index_t'(load_q[g][l].granule), shadow_q, store_q
                  ),
                  load_q[g][l].ref_ssn
              )) begin
            stages_ok = 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  a_ssbf_shadow :
  assert property (@(posedge clk_i) !rst_ni || ssbf_ok);

  a_stages :
  assert property (@(posedge clk_i) !rst_ni || stages_ok);
`else
  a_ssbf_shadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ssbf_ok);

  a_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_ok);
`endif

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

  // A store in C7 writes the entry a load of the same granule reads in C4
  c_race :
  cover property (@(posedge clk_i) rst_ni && write_valid_c7[0] && cmt_ver_load_c4[0].valid &&
                  write_index_c7[0] == ssbf_index_c4[0] &&
                  obl_rob_older(
      store_q[C7][0].rob_id, cmt_ver_load_c4[0].rob_id
  ) && u_dut.filter_cause_c4[0] == OBL_REEXEC_SSBF);

  // A load leaves clean after an older store of its own group wrote its entry
  c_group_clean :
  cover property (@(posedge clk_i) leaves_unverified[1] && store_q[C7][0].valid &&
                  write_index_c7[0] == index_t'(load_q[C7][1].granule) &&
                  obl_rob_older(
      store_q[C7][0].rob_id, load_q[C7][1].rob_id
  ));

endmodule
