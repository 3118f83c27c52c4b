// Store sequence number allocator
//
// We keep SSN_rename (the youngest renamed store) and SSN_commit (the youngest
// retired store) and hand every op of the rename group its SSN in RN0. A branch
// op saves SSN_rename as it stands after its own slot in its checkpoint, a
// branch squash restores it from there, and a full flush pulls it back to
// SSN_commit. The checkpoint is written a cycle after its group fires, from a
// register per slot, so that the rename fire decision only reaches flop
// enables here. A squash names a branch whose rename result has been
// returned, so it never finds its checkpoint still in a slot register.

module obl_ssn_alloc
  import obl_pkg::*;
#(
    parameter  int unsigned SRQ_ENTRIES  = obl_pkg::SRQ_ENTRIES,
    parameter  int unsigned CKPT_COUNT   = obl_pkg::CKPT_COUNT,
    localparam int unsigned CKPT_INDEX_W = $clog2(CKPT_COUNT)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 ren_ssn_fire_rn0,
    input  obl_rename_group_t                    core_lsu_rename_group_rn0,
    // Only the valid and checkpoint fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_squash_t                          core_lsu_squash,
    input  obl_flush_t                           cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [             1:0] cmt_all_store_retire_c8,
    output obl_ssn_t          [RENAME_WIDTH-1:0] ssn_ren_slot_ssn_rn0,
    output obl_ssn_t                             ssn_rename_ssn,
    output obl_ssn_t                             ssn_commit_ssn
);

  // Checkpoint ids keep the width of the full CKPT_COUNT, so at a reduced
  // count we index and stage only their low bits
  typedef logic [CKPT_INDEX_W-1:0] ckpt_index_t;

  obl_ssn_t                                   rename_ssn_q;
  obl_ssn_t                                   rename_ssn_d;
  logic                                       rename_ssn_en;
  obl_ssn_t                                   commit_ssn_q;
  obl_ssn_t                                   commit_ssn_d;
  logic                                       commit_ssn_en;
  obl_ssn_t    [  CKPT_COUNT-1:0]             ckpt_ssn_q;
  obl_ssn_t    [  CKPT_COUNT-1:0]             ckpt_ssn_d;
  logic        [  CKPT_COUNT-1:0]             ckpt_ssn_en;
  logic        [RENAME_WIDTH-1:0]             slot_is_branch;
  logic        [RENAME_WIDTH-1:0]             ckpt_write_valid_rn1_q;
  ckpt_index_t [RENAME_WIDTH-1:0]             ckpt_write_id_rn1_q;
  obl_ssn_t    [RENAME_WIDTH-1:0]             ckpt_write_ssn_rn1_q;
  logic        [RENAME_WIDTH-1:0]             slot_is_store;
  logic        [RENAME_WIDTH-1:0][SLOT_W-1:0] stores_before;
  logic        [      SLOT_W-1:0]             group_stores;

  // Store ranks within the group
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_is_store[k] = core_lsu_rename_group_rn0[k].valid &&
                         (core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_STORE ||
                          core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_SC ||
                          core_lsu_rename_group_rn0[k].attr.kind == OBL_KIND_AMO);
    end

    for (int k = 0; k < RENAME_WIDTH; k++) begin
      stores_before[k] = '0;
      for (int j = 0; j < k; j++) begin
        stores_before[k] += SLOT_W'(slot_is_store[j]);
      end
    end
  end

  assign group_stores = stores_before[RENAME_WIDTH-1] + SLOT_W'(slot_is_store[RENAME_WIDTH-1]);

  // Per-slot SSN
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      ssn_ren_slot_ssn_rn0[k] = rename_ssn_q + SSN_W'(stores_before[k]) + SSN_W'(slot_is_store[k]);
    end
  end

  // Commit side
  assign commit_ssn_en = cmt_all_store_retire_c8 != '0;
  assign commit_ssn_d  = commit_ssn_q + SSN_W'(cmt_all_store_retire_c8);

  // Rename side
  assign rename_ssn_en = cmt_all_flush_c8.valid || core_lsu_squash.valid || ren_ssn_fire_rn0;

  always_comb begin
    if (cmt_all_flush_c8.valid) begin
      rename_ssn_d = commit_ssn_d;
    end else if (core_lsu_squash.valid) begin
      rename_ssn_d = ckpt_ssn_q[ckpt_index_t'(core_lsu_squash.ckpt_id)];
    end else begin
      rename_ssn_d = rename_ssn_q + SSN_W'(group_stores);
    end
  end

  // Branch slots and their SSNs, one cycle late
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      slot_is_branch[k] = core_lsu_rename_group_rn0[k].valid &&
                          core_lsu_rename_group_rn0[k].ckpt_valid;
    end
  end

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_slot
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ckpt_write_valid_rn1_q[k] <= 1'b0;
      end else begin
        ckpt_write_valid_rn1_q[k] <= ren_ssn_fire_rn0 && slot_is_branch[k];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ckpt_write_id_rn1_q[k]  <= '0;
        ckpt_write_ssn_rn1_q[k] <= '0;
      end else if (slot_is_branch[k]) begin
        ckpt_write_id_rn1_q[k]  <= ckpt_index_t'(core_lsu_rename_group_rn0[k].ckpt_id);
        ckpt_write_ssn_rn1_q[k] <= ssn_ren_slot_ssn_rn0[k];
      end
    end
  end

  // Checkpoint writes, the youngest slot wins
  always_comb begin
    ckpt_ssn_en = '0;
    ckpt_ssn_d  = ckpt_ssn_q;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (ckpt_write_valid_rn1_q[k]) begin
        ckpt_ssn_en[ckpt_write_id_rn1_q[k]] = 1'b1;
        ckpt_ssn_d[ckpt_write_id_rn1_q[k]]  = ckpt_write_ssn_rn1_q[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ssn_q <= '0;
    end else if (commit_ssn_en) begin
      commit_ssn_q <= commit_ssn_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rename_ssn_q <= '0;
    end else if (rename_ssn_en) begin
      rename_ssn_q <= rename_ssn_d;
    end
  end

  for (genvar c = 0; c < CKPT_COUNT; c++) begin : g_ckpt
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ckpt_ssn_q[c] <= '0;
      end else if (ckpt_ssn_en[c]) begin
        ckpt_ssn_q[c] <= ckpt_ssn_d[c];
      end
    end
  end

  assign ssn_rename_ssn = rename_ssn_q;
  assign ssn_commit_ssn = commit_ssn_q;

endmodule
