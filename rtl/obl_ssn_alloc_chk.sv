// Assertions of the SSN allocator

// The checkers sample the reset in disable iff, which Verilator reports as a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module obl_ssn_alloc_chk
  import obl_pkg::*;
#(
    parameter int unsigned CKPT_COUNT = obl_pkg::CKPT_COUNT
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           ren_ssn_fire_rn0,
    // Only the valid and checkpoint fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_squash_t                    core_lsu_squash,
    input obl_flush_t                     cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [             1:0] cmt_all_store_retire_c8,
    input obl_ssn_t    [RENAME_WIDTH-1:0] ssn_ren_slot_ssn_rn0,
    input obl_ssn_t                       ssn_rename_ssn,
    input obl_ssn_t                       ssn_commit_ssn,
    input obl_ssn_t    [  CKPT_COUNT-1:0] ckpt_ssn_q,
    input logic        [      SLOT_W-1:0] group_stores
);

  obl_ssn_t in_flight;
  obl_ssn_t squash_ssn;

  assign in_flight  = ssn_rename_ssn - ssn_commit_ssn;
  assign squash_ssn = ckpt_ssn_q[core_lsu_squash.ckpt_id];

  // Inputs
  a_group_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 |-> group_stores <= SLOT_W'(RENAME_STORES));

  a_no_fire_in_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 |-> !core_lsu_squash.valid && !cmt_all_flush_c8.valid);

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

endmodule

bind obl_ssn_alloc obl_ssn_alloc_chk #(
    .CKPT_COUNT(CKPT_COUNT)
) u_ssn_alloc_chk (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .ren_ssn_fire_rn0       (ren_ssn_fire_rn0),
    .core_lsu_squash        (core_lsu_squash),
    .cmt_all_flush_c8       (cmt_all_flush_c8),
    .cmt_all_store_retire_c8(cmt_all_store_retire_c8),
    .ssn_ren_slot_ssn_rn0   (ssn_ren_slot_ssn_rn0),
    .ssn_rename_ssn         (ssn_rename_ssn),
    .ssn_commit_ssn         (ssn_commit_ssn),
    .ckpt_ssn_q             (ckpt_ssn_q),
    .group_stores           (group_stores)
);
