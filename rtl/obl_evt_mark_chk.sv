// Assertions of the event block age marks

// The checkers sample the reset in disable iff, which Verilator reports as a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module obl_evt_mark_chk
  import obl_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ren_ssn_fire_rn0,
    // Only the valid fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_squash_t         core_lsu_squash,
    input obl_flush_t          cmt_all_flush_c8,
    /* verilator lint_on UNUSEDSIGNAL */
    input obl_rob_mark_t       group_youngest_rn0,
    input obl_rob_mark_t       group_youngest_rn1_q,
    input obl_evt_t            svw_event_count,
    input obl_rob_mark_t       youngest_q,
    input obl_rob_mark_t [1:0] mark_q,
    input logic                block_start
);

  // Inputs
  a_event_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ##1 svw_event_count - $past(
      svw_event_count
  ) <= EVT_W'(1));

  // Fired group, one cycle late
  a_group_staged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ren_ssn_fire_rn0 && group_youngest_rn0.valid |=> group_youngest_rn1_q == $past(
      group_youngest_rn0
  ));

  a_group_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ren_ssn_fire_rn0 |=> !group_youngest_rn1_q.valid);

  a_group_joins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_youngest_rn1_q.valid && !core_lsu_squash.valid && !cmt_all_flush_c8.valid |=>
    youngest_q.rob_id == $past(
      group_youngest_rn1_q.rob_id
  ));

  // Marks
  a_marks_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_q[0].valid && mark_q[1].valid |-> !obl_rob_older(
      mark_q[0].rob_id, mark_q[1].rob_id
  ));

  a_mark_not_past_youngest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_q[0].valid |-> youngest_q.valid && !obl_rob_older(
      youngest_q.rob_id, mark_q[0].rob_id
  ));

  a_mark_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_start |=> mark_q[0] == youngest_q);

  a_flush_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmt_all_flush_c8.valid |=> !youngest_q.valid && !mark_q[0].valid && !mark_q[1].valid);

  a_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_start && !mark_q[0].valid |=> !mark_q[1].valid);

endmodule

bind obl_evt_mark obl_evt_mark_chk u_evt_mark_chk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ren_ssn_fire_rn0    (ren_ssn_fire_rn0),
    .core_lsu_squash     (core_lsu_squash),
    .cmt_all_flush_c8    (cmt_all_flush_c8),
    .svw_event_count     (svw_event_count),
    .group_youngest_rn0  (group_youngest_rn0),
    .group_youngest_rn1_q(group_youngest_rn1_q),
    .youngest_q          (youngest_q),
    .mark_q              (mark_q),
    .block_start         (block_start)
);
