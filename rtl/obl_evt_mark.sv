// Event block age marks
//
// Each time the event count enters a new block of 2^13 reports, we mark the
// youngest op renamed before that cycle and keep the marks of the last two
// blocks. A group joins the youngest op a cycle after it fires, from a
// register, so that the rename fire decision does not reach the marks. A load
// at or before the older mark may have read L1 more than two blocks ago, so
// verify re-executes it rather than trust its 16-bit ref_evt. A mark follows
// the ROB: a squash pulls it back to the branch, and it is dropped when its op
// retires or a flush empties the ROB, so a mark never outlives the ops it
// covers however long the reports stop.

module obl_evt_mark
  import obl_pkg::*;
#(
    parameter int unsigned BLOCK_SHIFT = SWEEP_PERIOD_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              ren_ssn_fire_rn0,
    // Only the valid and rob_id fields and the block bits of the count are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_rename_group_t core_lsu_rename_group_rn0,
    input  obl_squash_t       core_lsu_squash,
    input  obl_flush_t        cmt_all_flush_c8,
    input  obl_retire_t       lsu_rob_retire_c8,
    input  obl_evt_t          svw_event_count,
    /* verilator lint_on UNUSEDSIGNAL */
    output obl_rob_mark_t     mark_ver_aged
);

  localparam int unsigned BLOCK_W = EVT_W - BLOCK_SHIFT;
  localparam int unsigned MARKS = 2;

  typedef logic [BLOCK_W-1:0] block_t;

  obl_rob_mark_t                      youngest_q;
  obl_rob_mark_t                      youngest_d;
  obl_rob_mark_t                      group_youngest_rn0;
  obl_rob_mark_t                      group_youngest_rn1_q;
  obl_rob_mark_t                      group_youngest_rn1_d;
  obl_rob_mark_t                      renamed_youngest;
  obl_rob_mark_t [         MARKS-1:0] mark_q;
  obl_rob_mark_t [         MARKS-1:0] mark_d;
  block_t                             block_q;
  logic                               block_start;
  logic                               retire_any;
  obl_rob_id_t                        retire_next;
  logic          [COMMIT_COUNT_W-1:0] retire_count;

  // Youngest op of the RN0 group
  always_comb begin
    group_youngest_rn0 = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (core_lsu_rename_group_rn0[k].valid) begin
        group_youngest_rn0 = '{valid: 1'b1, rob_id: core_lsu_rename_group_rn0[k].rob_id};
      end
    end
  end

  // A group joins the youngest op in the cycle after it fires, so a block that
  // starts in its fire cycle leaves it out. None of its loads can have read L1
  // by then. A squash or flush in the joining cycle acts on it through
  // follow_rob below.
  always_comb begin
    group_youngest_rn1_d       = group_youngest_rn0;
    group_youngest_rn1_d.valid = ren_ssn_fire_rn0 && group_youngest_rn0.valid;
  end

  assign renamed_youngest = group_youngest_rn1_q.valid ? group_youngest_rn1_q : youngest_q;

  // First ROB id after the retiring ops, the mask is contiguous from bit 0
  always_comb begin
    retire_count = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      retire_count += COMMIT_COUNT_W'(lsu_rob_retire_c8.valid[k]);
    end
  end

  assign retire_any  = lsu_rob_retire_c8.valid != '0;
  assign retire_next = lsu_rob_retire_c8.rob_id + ROB_ID_W'(retire_count);

  // A squash keeps the branch, and every op a mark covers that survives it is
  // no younger than the branch. The retire test is made after the pull-back,
  // because the branch may retire in the squash cycle.
  function automatic obl_rob_mark_t follow_rob(obl_rob_mark_t mark);
    obl_rob_mark_t next;
    next = mark;
    if (core_lsu_squash.valid && obl_rob_older(core_lsu_squash.rob_id, next.rob_id)) begin
      next.rob_id = core_lsu_squash.rob_id;
    end
    if (retire_any && obl_rob_older(next.rob_id, retire_next)) next.valid = 1'b0;
    if (cmt_all_flush_c8.valid) next.valid = 1'b0;
    return next;
  endfunction

  assign block_start = svw_event_count[EVT_W-1:BLOCK_SHIFT] != block_q;
  assign youngest_d  = follow_rob(renamed_youngest);

  always_comb begin
    if (block_start) begin
      mark_d[0] = youngest_d;
      mark_d[1] = follow_rob(mark_q[0]);
    end else begin
      mark_d[0] = follow_rob(mark_q[0]);
      mark_d[1] = follow_rob(mark_q[1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      youngest_q <= '0;
      mark_q     <= '0;
      block_q    <= '0;
    end else begin
      youngest_q <= youngest_d;
      mark_q     <= mark_d;
      block_q    <= svw_event_count[EVT_W-1:BLOCK_SHIFT];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_youngest_rn1_q <= '0;
    end else begin
      group_youngest_rn1_q <= group_youngest_rn1_d;
    end
  end

  assign mark_ver_aged = mark_q[1];

endmodule
