// Port protocol assertions of obl_top, bound into the design

module obl_tb_if_chk
  import obl_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             core_lsu_rename_valid_rn0,
  input obl_rename_group_t                core_lsu_rename_group_rn0,
  input logic                             lsu_core_rename_ready_rn0,
  input obl_rename_result_group_t         lsu_core_rename_result_rn2,
  input obl_free_t [FREE_WIDTH-1:0]       lsu_core_free,
  input obl_squash_t                      core_lsu_squash,
  input logic                             core_lsu_irq,
  input obl_flush_t                       lsu_core_flush_c8,
  input obl_issue_t [LOAD_PIPES-1:0]      core_lsu_issue_ld0,
  input logic [LOAD_PIPES-1:0]            lsu_core_issue_ready_ld0,
  input obl_wakeup_t [LOAD_PIPES-1:0]     lsu_core_wakeup_ld2,
  input obl_replay_t [LOAD_PIPES-1:0]     lsu_core_replay_ld2,
  input obl_complete_t [LOAD_PIPES-1:0]   lsu_core_complete_ld3,
  input obl_prf_write_t [LOAD_PIPES-1:0]  lsu_prf_load_write_ld3,
  input obl_prf_write_t                   lsu_prf_commit_write,
  input obl_commit_group_t                rob_lsu_commit_c1,
  input logic [COMMIT_COUNT_W-1:0]        lsu_rob_commit_count_c1,
  input obl_retire_t                      lsu_rob_retire_c8,
  input obl_tlb_req_t [LOAD_PIPES-1:0]    lsu_tlb_load_req_ld1,
  input obl_tlb_req_t [COMMIT_TLB_PORTS-1:0] lsu_tlb_commit_req_c3,
  input obl_l1_load_req_t [LOAD_PIPES-1:0] lsu_l1_load_req_ld1,
  input obl_l1_commit_req_t               lsu_l1_commit_req_c5,
  input obl_l1_drain_t [COMMIT_STORE_LANES-1:0] lsu_l1_drain,
  input logic [COMMIT_STORE_LANES-1:0]    l1_lsu_drain_ready,
  input obl_l1_event_t                    l1_lsu_event,
  input logic                             lsu_l1_event_ready,
  input obl_csr_req_t                     csr_lsu_req,
  input obl_csr_resp_t                    lsu_csr_resp
);
  import obl_tb_pkg::tb_error;

  // Reset release seen at the ports: two quiet cycles after rst_ni rises
  logic [1:0] release_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_count <= 2'd0;
    else if (release_count != 2'd3) release_count <= release_count + 2'd1;
  end

  logic quiet;
  assign quiet = !rst_ni || release_count < 2'd2;

  // First rising clock edge of the run, tracked by a flop that reset does not clear
  logic power_on_edge;
  initial power_on_edge = 1'b1;
  always @(posedge clk_i) power_on_edge <= 1'b0;

  // Every valid and ready output
  logic any_output;
  always_comb begin
    any_output = lsu_core_rename_ready_rn0 || lsu_core_flush_c8.valid || lsu_rob_retire_c8.valid != '0 ||
                 lsu_rob_commit_count_c1 != '0 || lsu_prf_commit_write.valid ||
                 lsu_l1_commit_req_c5.valid || lsu_l1_event_ready || lsu_csr_resp.valid;
    for (int i = 0; i < RENAME_WIDTH; i++) any_output |= lsu_core_rename_result_rn2[i].valid;
    for (int i = 0; i < FREE_WIDTH; i++) any_output |= lsu_core_free[i].valid;
    for (int p = 0; p < LOAD_PIPES; p++)
      any_output |= lsu_core_issue_ready_ld0[p] || lsu_core_wakeup_ld2[p].valid ||
                    lsu_core_replay_ld2[p].valid || lsu_core_complete_ld3[p].valid ||
                    lsu_prf_load_write_ld3[p].valid || lsu_tlb_load_req_ld1[p].valid ||
                    lsu_l1_load_req_ld1[p].valid;
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) any_output |= lsu_tlb_commit_req_c3[p].valid;
    for (int p = 0; p < COMMIT_STORE_LANES; p++) any_output |= lsu_l1_drain[p].valid;
  end

  function automatic string active_outputs();
    string names;
    names = "";
    if (lsu_core_rename_ready_rn0) names = {names, " rename_ready"};
    if (lsu_core_flush_c8.valid) names = {names, " flush"};
    if (lsu_rob_retire_c8.valid != '0) names = {names, " retire"};
    if (lsu_rob_commit_count_c1 != '0) names = {names, " commit_count"};
    if (lsu_prf_commit_write.valid) names = {names, " commit_write"};
    if (lsu_l1_commit_req_c5.valid) names = {names, " l1_commit_req"};
    if (lsu_l1_event_ready) names = {names, " event_ready"};
    if (lsu_csr_resp.valid) names = {names, " csr_resp"};
    for (int i = 0; i < RENAME_WIDTH; i++)
      if (lsu_core_rename_result_rn2[i].valid) names = {names, $sformatf(" rename_result[%0d]", i)};
    for (int i = 0; i < FREE_WIDTH; i++)
      if (lsu_core_free[i].valid) names = {names, $sformatf(" free[%0d]", i)};
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (lsu_core_issue_ready_ld0[p]) names = {names, $sformatf(" issue_ready[%0d]", p)};
      if (lsu_core_wakeup_ld2[p].valid) names = {names, $sformatf(" wakeup[%0d]", p)};
      if (lsu_core_replay_ld2[p].valid) names = {names, $sformatf(" replay[%0d]", p)};
      if (lsu_core_complete_ld3[p].valid) names = {names, $sformatf(" complete[%0d]", p)};
      if (lsu_prf_load_write_ld3[p].valid) names = {names, $sformatf(" load_write[%0d]", p)};
      if (lsu_tlb_load_req_ld1[p].valid) names = {names, $sformatf(" tlb_load_req[%0d]", p)};
      if (lsu_l1_load_req_ld1[p].valid) names = {names, $sformatf(" l1_load_req[%0d]", p)};
    end
    for (int p = 0; p < COMMIT_TLB_PORTS; p++)
      if (lsu_tlb_commit_req_c3[p].valid) names = {names, $sformatf(" tlb_commit_req[%0d]", p)};
    for (int p = 0; p < COMMIT_STORE_LANES; p++)
      if (lsu_l1_drain[p].valid) names = {names, $sformatf(" drain[%0d]", p)};
    return names;
  endfunction

  // Helper counts
  int unsigned retire_count;
  int unsigned offered_count;
  logic        offered_packed;
  always_comb begin
    retire_count = 0;
    for (int i = 0; i < COMMIT_WIDTH; i++) retire_count += int'(lsu_rob_retire_c8.valid[i]);
    offered_count = 0;
    offered_packed = 1'b1;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      offered_count += int'(rob_lsu_commit_c1[i].valid);
      if (i > 0 && rob_lsu_commit_c1[i].valid && !rob_lsu_commit_c1[i-1].valid) offered_packed = 1'b0;
    end
  end

  // Free entries that no retire of the previous cycle can explain carry tags of discarded bypasses.
  // Entries 6 and 7 belong to the load lanes, so any retire may explain them.
  logic [FREE_WIDTH-1:0] retire_slot;
  logic [FREE_WIDTH-1:0] retire_slot_q;
  for (genvar i = 0; i < FREE_WIDTH; i++) begin : g_retire_slot
    if (i < COMMIT_WIDTH) begin : g_op
      assign retire_slot[i] = lsu_rob_retire_c8.valid[i];
    end else begin : g_lane
      assign retire_slot[i] = lsu_rob_retire_c8.valid != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) retire_slot_q <= '0;
    else retire_slot_q <= retire_slot;

  int free_unexplained;
  always_comb begin
    free_unexplained = 0;
    for (int i = 0; i < FREE_WIDTH; i++)
      free_unexplained += int'(lsu_core_free[i].valid && !retire_slot_q[i]);
  end

  obl_rob_id_t flush_distance;
  assign flush_distance = lsu_core_flush_c8.rob_id - lsu_rob_retire_c8.rob_id;

  logic [RENAME_WIDTH-1:0] rename_valids;
  always_comb for (int i = 0; i < RENAME_WIDTH; i++) rename_valids[i] = core_lsu_rename_group_rn0[i].valid;

  logic [RENAME_WIDTH-1:0] result_valids;
  always_comb for (int i = 0; i < RENAME_WIDTH; i++) result_valids[i] = lsu_core_rename_result_rn2[i].valid;

  logic rename_fire;
  assign rename_fire = core_lsu_rename_valid_rn0 && lsu_core_rename_ready_rn0;

  logic [LOAD_PIPES-1:0] issue_fire;
  always_comb for (int p = 0; p < LOAD_PIPES; p++) issue_fire[p] = core_lsu_issue_ld0[p].valid && lsu_core_issue_ready_ld0[p];

  // A load leaving the delayed-load buffer enters LD1 of a pipe whose ready was low
  logic [LOAD_PIPES-1:0] pipe_start;
  always_comb for (int p = 0; p < LOAD_PIPES; p++) pipe_start[p] = issue_fire[p] || !lsu_core_issue_ready_ld0[p];

  logic kill;
  assign kill = core_lsu_squash.valid || lsu_core_flush_c8.valid;

  // Refetch id: set in the cycle after a MISSPEC or REEXEC flush, cleared by any other full flush
  // and by the completion of the load it names
  logic        refetch_valid;
  obl_rob_id_t refetch_id;
  logic        refetch_completed;

  always_comb begin
    refetch_completed = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++)
      refetch_completed |= lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].rob_id == refetch_id;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refetch_valid <= 1'b0;
      refetch_id <= '0;
    end else if (lsu_core_flush_c8.valid) begin
      refetch_valid <= lsu_core_flush_c8.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC};
      refetch_id <= lsu_core_flush_c8.rob_id;
    end else if (refetch_completed) begin
      refetch_valid <= 1'b0;
    end
  end

  // A load issued with the refetch id, and its id per pipe
  logic        [LOAD_PIPES-1:0] refetch_issue;
  obl_rob_id_t [LOAD_PIPES-1:0] refetch_issue_id;
  logic        [LOAD_PIPES-1:0] refetch_done;
  logic        [LOAD_PIPES-1:0] refetch_done_ok;

  always_comb
    for (int p = 0; p < LOAD_PIPES; p++)
      refetch_issue[p] = issue_fire[p] && !core_lsu_issue_ld0[p].is_extract && refetch_valid &&
                         core_lsu_issue_ld0[p].rob_id == refetch_id && !kill;

  always_ff @(posedge clk_i or negedge rst_ni)
    if (!rst_ni) refetch_issue_id <= '0;
    else
      for (int p = 0; p < LOAD_PIPES; p++)
        if (refetch_issue[p]) refetch_issue_id[p] <= core_lsu_issue_ld0[p].rob_id;

  always_comb
    for (int p = 0; p < LOAD_PIPES; p++) begin
      refetch_done[p] = lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].rob_id == refetch_issue_id[p];
      refetch_done_ok[p] = refetch_done[p] && lsu_core_complete_ld3[p].deferred && !lsu_core_complete_ld3[p].fault &&
                           !lsu_prf_load_write_ld3[p].valid;
    end

  // Ops in C1 to C8, and the deferred load among them with the ops still ahead of it. A deferred
  // load enters alone and nothing enters behind it, so once the ops ahead have retired every
  // commit-port request and commit write is its own.
  int unsigned in_flight;
  logic        deferred_entry;
  logic        deferred_valid;
  obl_rob_id_t deferred_id;
  logic        deferred_dest_valid;
  obl_preg_t   deferred_dest_tag;
  int unsigned deferred_ahead;
  logic        deferred_written;
  logic        deferred_head;
  logic        deferred_retire;

  always_comb begin
    deferred_entry = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++)
      deferred_entry |= i < int'(lsu_rob_commit_count_c1) && rob_lsu_commit_c1[i].valid && rob_lsu_commit_c1[i].deferred;
  end

  assign deferred_head = deferred_valid && deferred_ahead == 0;
  assign deferred_retire = deferred_head && lsu_rob_retire_c8.valid[0] && lsu_rob_retire_c8.rob_id == deferred_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight <= 0;
      deferred_valid <= 1'b0;
      deferred_id <= '0;
      deferred_dest_valid <= 1'b0;
      deferred_dest_tag <= '0;
      deferred_ahead <= 0;
      deferred_written <= 1'b0;
    end else begin
      in_flight <= lsu_core_flush_c8.valid ? 0 : in_flight + int'(lsu_rob_commit_count_c1) - retire_count;
      if (lsu_core_flush_c8.valid || deferred_retire) begin
        deferred_valid <= 1'b0;
      end else if (deferred_entry) begin
        deferred_valid <= 1'b1;
        deferred_id <= rob_lsu_commit_c1[0].rob_id;
        deferred_dest_valid <= rob_lsu_commit_c1[0].payload.dest_valid;
        deferred_dest_tag <= rob_lsu_commit_c1[0].payload.dest_tag;
        deferred_ahead <= in_flight - retire_count;
        deferred_written <= 1'b0;
      end else if (deferred_valid) begin
        deferred_ahead <= deferred_ahead > retire_count ? deferred_ahead - retire_count : 0;
        if (deferred_head && lsu_prf_commit_write.valid) deferred_written <= 1'b1;
      end
    end
  end

  // Reset
  // The first edge of the run is skipped. With random initial state the synchronized reset
  // inside the block can start low, so it sees no falling edge and acts only at that clock edge,
  // where a level-sensitive reset in silicon would already hold. Later resets are checked from
  // their first edge.
  a_quiet_in_reset: assert property (@(posedge clk_i) quiet && !power_on_edge |-> !any_output)
    else tb_error($sformatf("SVA: valid or ready output in reset or in the two cycles after its release (%s)",
                            active_outputs()));

  // Rename
  a_ready_low_squash: assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_lsu_squash.valid |-> !lsu_core_rename_ready_rn0)
    else tb_error("SVA: rename ready high in a squash cycle");
  a_ready_low_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_flush_c8.valid |-> !lsu_core_rename_ready_rn0)
    else tb_error("SVA: rename ready high in a flush cycle");
  a_result_timing: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rename_fire ##1 !kill ##1 !kill |-> result_valids == $past(rename_valids, 2))
    else tb_error("SVA: rename result valids differ from the group taken two cycles earlier");
  a_result_after_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill |=> result_valids == '0 || $past(rename_fire))
    else tb_error("SVA: rename result for a group taken before a squash or flush");
  a_result_needs_group: assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valids != '0 |-> $past(rename_fire, 2))
    else tb_error("SVA: rename result without a group taken two cycles earlier");

  // Flush and retire
  a_flush_one_cycle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_flush_c8.valid |=> !lsu_core_flush_c8.valid)
    else tb_error("SVA: flush valid for more than one cycle");
  a_no_retire_after_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_flush_c8.valid |=> lsu_rob_retire_c8.valid == '0)
    else tb_error("SVA: retire in the cycle after a flush");
  a_retire_older_than_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_flush_c8.valid && lsu_rob_retire_c8.valid != '0 |->
      int'(flush_distance) >= int'(retire_count) && !flush_distance[ROB_ID_W-1])
    else tb_error("SVA: retire of an op not older than the flush in the same cycle");
  a_retire_contiguous: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lsu_rob_retire_c8.valid & (lsu_rob_retire_c8.valid + 1'b1)) == '0)
    else tb_error("SVA: retire mask not contiguous from bit 0");
  a_no_entry_in_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_core_flush_c8.valid |-> lsu_rob_commit_count_c1 == '0)
    else tb_error("SVA: ops entered C1 in a flush cycle");
  a_count_in_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    int'(lsu_rob_commit_count_c1) <= int'(offered_count))
    else tb_error("SVA: commit count larger than the number of presented ops");
  a_free_after_retire: assert property (@(posedge clk_i) disable iff (!rst_ni)
    free_unexplained <= 2)
    else tb_error($sformatf("SVA: %0d tags returned in free entries without a retire in the previous cycle, at most 2 may come from discarded bypasses",
                            free_unexplained));

  // Load pipes
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe
    a_wakeup_after_issue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_wakeup_ld2[p].valid |-> $past(pipe_start[p], 2))
      else tb_error($sformatf("SVA: pipe %0d wake-up without an issue or a buffer exit two cycles earlier", p));
    a_replay_after_issue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_replay_ld2[p].valid |-> $past(pipe_start[p], 2))
      else tb_error($sformatf("SVA: pipe %0d replay without an issue two cycles earlier", p));
    a_complete_after_issue: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_complete_ld3[p].valid || lsu_prf_load_write_ld3[p].valid |-> $past(pipe_start[p], 3))
      else tb_error($sformatf("SVA: pipe %0d completion or write without an issue three cycles earlier", p));
    a_wakeup_or_replay: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(lsu_core_wakeup_ld2[p].valid && lsu_core_replay_ld2[p].valid))
      else tb_error($sformatf("SVA: pipe %0d wake-up and replay in one cycle", p));
    a_wakeup_then_write: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_wakeup_ld2[p].valid && !kill ##1 !kill |->
        lsu_prf_load_write_ld3[p].valid && lsu_prf_load_write_ld3[p].tag == $past(lsu_core_wakeup_ld2[p].tag) &&
        lsu_core_complete_ld3[p].valid && !lsu_core_complete_ld3[p].fault)
      else tb_error($sformatf("SVA: pipe %0d wake-up not followed by its write and completion", p));
    a_replay_no_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_replay_ld2[p].valid |=> !lsu_core_complete_ld3[p].valid && !lsu_prf_load_write_ld3[p].valid)
      else tb_error($sformatf("SVA: pipe %0d completes a replayed load", p));

    // A deferred completion wrote no register and woke nothing, and every fault is deferred
    a_deferred_quiet: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].deferred |->
        !lsu_prf_load_write_ld3[p].valid && !$past(lsu_core_wakeup_ld2[p].valid))
      else tb_error($sformatf("SVA: pipe %0d deferred completion of rob %0d with a register write or a wake-up", p,
                              lsu_core_complete_ld3[p].rob_id));
    a_fault_deferred: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lsu_core_complete_ld3[p].valid && lsu_core_complete_ld3[p].fault |-> lsu_core_complete_ld3[p].deferred)
      else tb_error($sformatf("SVA: pipe %0d faulting completion of rob %0d without deferred", p,
                              lsu_core_complete_ld3[p].rob_id));

    // Refetched load: no request, no LD2 result, and a deferred completion with the timing of a
    // hit, one cycle later when it crosses a granule
    a_refetch_no_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_issue[p] |=> !lsu_tlb_load_req_ld1[p].valid && !lsu_l1_load_req_ld1[p].valid)
      else tb_error($sformatf("SVA: pipe %0d DTLB or L1 request in LD1 of rob %0d, issued with the refetch id", p,
                              refetch_issue_id[p]));
    a_refetch_no_result: assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_issue[p] ##1 !kill |=> !lsu_core_wakeup_ld2[p].valid && !lsu_core_replay_ld2[p].valid)
      else tb_error($sformatf("SVA: pipe %0d wake-up or replay in LD2 of rob %0d, issued with the refetch id", p,
                              refetch_issue_id[p]));
    a_refetch_complete: assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_issue[p] ##1 !kill ##1 !kill |=> refetch_done_ok[p] || (!refetch_done[p] &&
        !lsu_core_wakeup_ld2[p].valid && !(lsu_core_replay_ld2[p].valid && lsu_core_replay_ld2[p].rob_id == refetch_issue_id[p])))
      else tb_error($sformatf("SVA: pipe %0d rob %0d, issued with the refetch id, completes without deferred, with fault or a write, or has an LD2 result three cycles after its issue",
                              p, refetch_issue_id[p]));
    a_refetch_complete_split: assert property (@(posedge clk_i) disable iff (!rst_ni)
      refetch_issue[p] ##1 !kill ##1 !kill ##1 (!refetch_done[p] && !kill) |=> refetch_done_ok[p])
      else tb_error($sformatf("SVA: pipe %0d rob %0d, issued with the refetch id, has no deferred completion three or four cycles after its issue",
                              p, refetch_issue_id[p]));
  end

  // L1 ports
  a_drain_port1_with_port0: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_l1_drain[1].valid |-> lsu_l1_drain[0].valid)
    else tb_error("SVA: drain port 1 valid without port 0");
  a_drain_ready_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_lsu_drain_ready[1] |-> l1_lsu_drain_ready[0])
    else tb_error("SVA: testbench drain ready 1 without ready 0");
  a_event_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_lsu_event.valid && !lsu_l1_event_ready |=> l1_lsu_event.valid && $stable(l1_lsu_event))
    else tb_error("SVA: testbench dropped or changed an event report before it was taken");

  // Registers
  a_csr_response: assert property (@(posedge clk_i) disable iff (quiet)
    csr_lsu_req.valid |=> lsu_csr_resp.valid)
    else tb_error("SVA: no register response in the cycle after a request");
  a_csr_no_spurious: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_csr_resp.valid |-> $past(csr_lsu_req.valid))
    else tb_error("SVA: register response without a request");

  // A commit write follows the answer to an LR, SC or AMO request, or to a deferred load's read,
  // by one cycle
  a_commit_write_after_request: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_prf_commit_write.valid |->
      $past(lsu_l1_commit_req_c5.valid && (lsu_l1_commit_req_c5.op != OBL_L1_OP_READ || deferred_head), 2))
    else tb_error("SVA: commit register write two cycles after no LR, SC, AMO or deferred load request");

  // Deferred loads at commit
  a_deferred_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    deferred_entry |-> lsu_rob_commit_count_c1 == COMMIT_COUNT_W'(1) && !deferred_valid)
    else tb_error($sformatf("SVA: deferred load entered C1 with %0d ops or behind another deferred load",
                            lsu_rob_commit_count_c1));
  a_deferred_nothing_behind: assert property (@(posedge clk_i) disable iff (!rst_ni)
    deferred_valid |-> lsu_rob_commit_count_c1 == '0)
    else tb_error($sformatf("SVA: ops entered C1 behind deferred rob %0d before it retired", deferred_id));
  a_deferred_read: assert property (@(posedge clk_i) disable iff (!rst_ni)
    deferred_head && lsu_l1_commit_req_c5.valid |->
      lsu_l1_commit_req_c5.op == OBL_L1_OP_READ && lsu_l1_commit_req_c5.size == OBL_SIZE_D &&
      lsu_l1_commit_req_c5.paddr[2:0] == 3'b000 && lsu_l1_commit_req_c5.wdata == '0)
    else tb_error($sformatf("SVA: commit-port request op %0d size %0d paddr %0h of deferred rob %0d, expected a read of size D at a granule address with wdata 0",
                            lsu_l1_commit_req_c5.op, lsu_l1_commit_req_c5.size, lsu_l1_commit_req_c5.paddr, deferred_id));
  a_deferred_write_tag: assert property (@(posedge clk_i) disable iff (!rst_ni)
    deferred_head && lsu_prf_commit_write.valid |->
      deferred_dest_valid && lsu_prf_commit_write.tag == deferred_dest_tag && !deferred_written)
    else tb_error($sformatf("SVA: commit write of tag %0d for deferred rob %0d (destination valid %0b tag %0d, written before %0b)",
                            lsu_prf_commit_write.tag, deferred_id, deferred_dest_valid, deferred_dest_tag, deferred_written));
  a_deferred_written: assert property (@(posedge clk_i) disable iff (!rst_ni)
    deferred_retire |-> !deferred_dest_valid || deferred_written)
    else tb_error($sformatf("SVA: deferred rob %0d retires without its commit write to tag %0d", deferred_id,
                            deferred_dest_tag));

  // Presented ops are packed, a testbench rule
  a_offer_packed: assert property (@(posedge clk_i) disable iff (!rst_ni) offered_packed)
    else tb_error("SVA: testbench presented commit ops with a gap");
endmodule

bind obl_top obl_tb_if_chk u_obl_tb_if_chk (
  .clk_i                      (clk_i),
  .rst_ni                     (rst_ni),
  .core_lsu_rename_valid_rn0  (core_lsu_rename_valid_rn0),
  .core_lsu_rename_group_rn0  (core_lsu_rename_group_rn0),
  .lsu_core_rename_ready_rn0  (lsu_core_rename_ready_rn0),
  .lsu_core_rename_result_rn2 (lsu_core_rename_result_rn2),
  .lsu_core_free              (lsu_core_free),
  .core_lsu_squash            (core_lsu_squash),
  .core_lsu_irq               (core_lsu_irq),
  .lsu_core_flush_c8          (lsu_core_flush_c8),
  .core_lsu_issue_ld0         (core_lsu_issue_ld0),
  .lsu_core_issue_ready_ld0   (lsu_core_issue_ready_ld0),
  .lsu_core_wakeup_ld2        (lsu_core_wakeup_ld2),
  .lsu_core_replay_ld2        (lsu_core_replay_ld2),
  .lsu_core_complete_ld3      (lsu_core_complete_ld3),
  .lsu_prf_load_write_ld3     (lsu_prf_load_write_ld3),
  .lsu_prf_commit_write       (lsu_prf_commit_write),
  .rob_lsu_commit_c1          (rob_lsu_commit_c1),
  .lsu_rob_commit_count_c1    (lsu_rob_commit_count_c1),
  .lsu_rob_retire_c8          (lsu_rob_retire_c8),
  .lsu_tlb_load_req_ld1       (lsu_tlb_load_req_ld1),
  .lsu_tlb_commit_req_c3      (lsu_tlb_commit_req_c3),
  .lsu_l1_load_req_ld1        (lsu_l1_load_req_ld1),
  .lsu_l1_commit_req_c5       (lsu_l1_commit_req_c5),
  .lsu_l1_drain               (lsu_l1_drain),
  .l1_lsu_drain_ready         (l1_lsu_drain_ready),
  .l1_lsu_event               (l1_lsu_event),
  .lsu_l1_event_ready         (lsu_l1_event_ready),
  .csr_lsu_req                (csr_lsu_req),
  .lsu_csr_resp               (lsu_csr_resp)
);
