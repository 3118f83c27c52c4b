// Assertions of the SSN allocator

// The checkers sample the reset in disable iff, which Verilator reports as a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module obl_ssn_alloc_chk
  import obl_pkg::*;
#(
    parameter  int unsigned SRQ_ENTRIES  = obl_pkg::SRQ_ENTRIES,
    parameter  int unsigned CKPT_COUNT   = obl_pkg::CKPT_COUNT,
    localparam int unsigned CKPT_INDEX_W = $clog2(CKPT_COUNT)
) (
    input logic                                                   clk_i,
    input logic                                                   rst_ni,
    input logic                                                   ren_ssn_fire_rn0,
    // Only the valid and checkpoint fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_rename_group_t                                      core_lsu_rename_group_rn0,
    input obl_squash_t                                            core_lsu_squash,
    input obl_flush_t                                             cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [             1:0]                   cmt_all_store_retire_c8,
    input obl_ssn_t          [RENAME_WIDTH-1:0]                   ssn_ren_slot_ssn_rn0,
    input obl_ssn_t                                               ssn_rename_ssn,
    input obl_ssn_t                                               ssn_commit_ssn,
    input obl_ssn_t          [  CKPT_COUNT-1:0]                   ckpt_ssn_q,
    input logic              [      SLOT_W-1:0]                   group_stores,
    input logic              [RENAME_WIDTH-1:0]                   ckpt_write_valid,
    input logic              [RENAME_WIDTH-1:0][CKPT_INDEX_W-1:0] ckpt_write_id,
    input obl_ssn_t          [RENAME_WIDTH-1:0]                   ckpt_write_ssn
);

  obl_ssn_t                    in_flight;
  obl_ssn_t                    squash_ssn;
  logic     [RENAME_WIDTH-1:0] ckpt_write_last;

  assign in_flight  = ssn_rename_ssn - ssn_commit_ssn;

  assign squash_ssn = ckpt_ssn_q[CKPT_INDEX_W'(core_lsu_squash.ckpt_id)];

  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      ckpt_write_last[k] = ckpt_write_valid[k];
      for (int j = k + 1; j < RENAME_WIDTH; j++) begin
        if (ckpt_write_valid[j] && ckpt_write_id[j] == ckpt_write_id[k]) begin
          ckpt_write_last[k] = 1'b0;
        end
      end
    end
  end

  // Inputs
  a_group_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 |-> group_stores <= SLOT_W'(RENAME_STORES));

  a_no_fire_in_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 |-> !core_lsu_squash.valid && !cmt_all_flush_c8.valid);

  // The allocator keeps only the low bits of a checkpoint id
  a_squash_ckpt_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_lsu_squash.valid |-> 32'(core_lsu_squash.ckpt_id) < CKPT_COUNT);

  a_retire_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    SSN_W'(cmt_all_store_retire_c8) <= in_flight);

  // Counters
  a_in_flight_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight <= SSN_W'(SRQ_ENTRIES));

  a_commit_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 ssn_commit_ssn == $past(
      ssn_commit_ssn + SSN_W'(cmt_all_store_retire_c8)
  ));

  a_flush_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmt_all_flush_c8.valid |=> ssn_rename_ssn == ssn_commit_ssn);

  a_squash_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_lsu_squash.valid && !cmt_all_flush_c8.valid |=>
    ssn_rename_ssn == $past(
      squash_ssn
  ));

  a_fire_advance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 |=> ssn_rename_ssn == $past(
      ssn_rename_ssn + SSN_W'(group_stores)
  ));

  a_idle_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ren_ssn_fire_rn0 && !core_lsu_squash.valid && !cmt_all_flush_c8.valid |=>
    ssn_rename_ssn == $past(
      ssn_rename_ssn
  ));

  // Slot SSNs step by one at each store
  for (genvar k = 1; k < RENAME_WIDTH; k++) begin : g_slot
    a_slot_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ssn_ren_slot_ssn_rn0[k] - ssn_ren_slot_ssn_rn0[k-1] <= SSN_W'(1));
  end

  // Checkpoint writes wait one cycle in the slot registers
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_ckpt_write
    a_ckpt_staged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ren_ssn_fire_rn0 && core_lsu_rename_group_rn0[k].valid &&
      core_lsu_rename_group_rn0[k].ckpt_valid |=>
      ckpt_write_valid[k] && ckpt_write_id[k] == $past(
        CKPT_INDEX_W'(core_lsu_rename_group_rn0[k].ckpt_id)
    ) && ckpt_write_ssn[k] == $past(
        ssn_ren_slot_ssn_rn0[k]
    ));

    a_ckpt_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_lsu_rename_group_rn0[k].valid && core_lsu_rename_group_rn0[k].ckpt_valid |->
      32'(core_lsu_rename_group_rn0[k].ckpt_id) < CKPT_COUNT);

    a_ckpt_no_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ren_ssn_fire_rn0 |=> !ckpt_write_valid[k]);

    a_squash_not_staged :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_lsu_squash.valid |-> !(ckpt_write_valid[k] &&
                                  ckpt_write_id[k] == CKPT_INDEX_W'(core_lsu_squash.ckpt_id)));

    a_ckpt_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ckpt_write_last[k] |=> ckpt_ssn_q[$past(
        ckpt_write_id[k]
    )] == $past(
        ckpt_write_ssn[k]
    ));
  end

endmodule

bind obl_ssn_alloc obl_ssn_alloc_chk #(
    .SRQ_ENTRIES(SRQ_ENTRIES),
    .CKPT_COUNT (CKPT_COUNT)
) u_ssn_alloc_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
    .core_lsu_rename_group_rn0(core_lsu_rename_group_rn0),
    .core_lsu_squash          (core_lsu_squash),
    .cmt_all_flush_c8         (cmt_all_flush_c8),
    .cmt_all_store_retire_c8  (cmt_all_store_retire_c8),
    .ssn_ren_slot_ssn_rn0     (ssn_ren_slot_ssn_rn0),
    .ssn_rename_ssn           (ssn_rename_ssn),
    .ssn_commit_ssn           (ssn_commit_ssn),
    .ckpt_ssn_q               (ckpt_ssn_q),
    .group_stores             (group_stores),
    .ckpt_write_valid         (ckpt_write_valid_rn1_q),
    .ckpt_write_id            (ckpt_write_id_rn1_q),
    .ckpt_write_ssn           (ckpt_write_ssn_rn1_q)
);
