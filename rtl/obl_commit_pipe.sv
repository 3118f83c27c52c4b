// Oberlin-LSU in-order commit pipeline, C1 to C8
//
// Up to six ops enter C1 from the ROB head each cycle on two load lanes and
// two store lanes. The lanes read their registers in C1, regenerate their
// addresses in C2, where an access that crosses a granule takes two lanes,
// and translate them in C3 and C4. There loads are handed to verify, and LR,
// SC, AMO, split loads and deferred loads use the L1 commit port as the
// oldest op. Stores write the store buffer and the SVW in C7, and C8 retires
// the group or flushes from its oldest failing op.

module obl_commit_pipe
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ROB
    input  obl_commit_group_t                      rob_lsu_commit_c1,
    output logic              [COMMIT_COUNT_W-1:0] lsu_rob_commit_count_c1,
    output obl_retire_t                            lsu_rob_retire_c8,

    // SSN wrap sweep behind
    input logic svw_cmt_store_hold,

    // Physical register file
    output obl_preg_t      [COMMIT_READ_PORTS-1:0] lsu_prf_commit_read_tag_c1,
    input  obl_data_t      [COMMIT_READ_PORTS-1:0] prf_lsu_commit_read_data_c2,
    output obl_prf_write_t                         lsu_prf_commit_write,

    // Data TLB
    output obl_tlb_req_t  [COMMIT_TLB_PORTS-1:0] lsu_tlb_commit_req_c3,
    input  obl_tlb_resp_t [COMMIT_TLB_PORTS-1:0] tlb_lsu_commit_resp_c4,

    // Interrupt, flush and retire
    input  logic                                   core_lsu_irq,
    output obl_flush_t                             lsu_core_flush_c8,
    output obl_flush_t                             cmt_all_flush_c8,
    output obl_free_t      [       FREE_WIDTH-1:0] cmt_ren_release_c8,
    output obl_free_t      [COMMIT_LOAD_LANES-1:0] cmt_ren_bypass_retire_c8,
    output obl_train_req_t [COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8,
    output logic           [                  1:0] cmt_all_store_retire_c8,
    // Only the bound checker reads the commit SSN.
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_ssn_t                               ssn_commit_ssn,
    /* verilator lint_on UNUSEDSIGNAL */

    // Verify
    output obl_cmt_load_t  [ COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4,
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_ver_store_c4,
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_ver_store_c5,
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_ver_store_c6,
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_ver_store_c7,
    input  logic                                    ver_cmt_hold,
    input  obl_verdict_t   [ COMMIT_LOAD_LANES-1:0] ver_cmt_verdict_c7,

    // L1 commit port, shared with verify
    input  obl_l1_commit_req_t  ver_cmt_l1_req_c5,
    output obl_l1_commit_req_t  lsu_l1_commit_req_c5,
    input  obl_l1_commit_resp_t l1_lsu_commit_resp_c6,

    // Store buffer and SVW
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7,
    output obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_svw_write_c7,
    output logic                                    cmt_sb_fence,
    input  logic           [          SB_INDEX_W:0] sb_cmt_free_count,
    input  logic                                    sb_empty,

    // Counters
    output logic [1:0] cmt_csr_loads_retired,
    output logic [1:0] cmt_csr_stores_retired,
    output logic       cmt_csr_flush,
    output logic       cmt_csr_misspec,
    output logic       cmt_csr_reexec_miss
);

  localparam int unsigned FIRST = 2;
  localparam int unsigned LAST = 8;

  // Stage valids (reset) and payloads (loaded with the stage)
  logic                 [      COMMIT_WIDTH-1:0] slot_valid_q           [FIRST:LAST];
  logic                 [ COMMIT_LOAD_LANES-1:0] load_valid_q           [FIRST:LAST];
  logic                 [COMMIT_STORE_LANES-1:0] store_valid_q          [FIRST:LAST];
  logic                                          serial_q               [FIRST:LAST];
  logic                                          irq_c8_q;

  obl_cmt_slot_t        [      COMMIT_WIDTH-1:0] slot_q                 [FIRST:LAST];
  obl_rob_id_t                                   group_rob_q            [FIRST:LAST];
  obl_cmt_load_c2_t     [ COMMIT_LOAD_LANES-1:0] load_c2_q;
  obl_cmt_load_c3_t     [ COMMIT_LOAD_LANES-1:0] load_mid_q             [       3:4];
  obl_cmt_load_c5_t     [ COMMIT_LOAD_LANES-1:0] load_tail_q            [       5:8];
  obl_cmt_store_c2_t    [COMMIT_STORE_LANES-1:0] store_c2_q;
  obl_cmt_store_c3_t    [COMMIT_STORE_LANES-1:0] store_mid_q            [       3:4];
  obl_cmt_store_c5_t    [COMMIT_STORE_LANES-1:0] store_tail_q           [       5:7];
  obl_cmt_store_c8_t    [COMMIT_STORE_LANES-1:0] store_c8_q;
  obl_exc_cause_e       [      COMMIT_WIDTH-1:0] exc_cause_c2_q;
  obl_exc_cause_e                                own_cause_q            [       3:4];
  obl_cmt_first_fault_t                          first_fault_q          [       5:8];

  // Register values are only on the read ports in the first cycle in C2
  logic                                          operand_fresh_q;
  obl_data_t            [ COMMIT_READ_PORTS-1:0] operand_saved_q;
  obl_data_t            [ COMMIT_READ_PORTS-1:0] operand_c2;

  // Translation of the C4 lanes and repeated lookups
  logic                 [  COMMIT_TLB_PORTS-1:0] tlb_due_q;
  logic                 [  COMMIT_TLB_PORTS-1:0] tlb_retry_q;
  obl_tlb_resp_t        [  COMMIT_TLB_PORTS-1:0] tlb_saved_q;
  obl_tlb_resp_t        [  COMMIT_TLB_PORTS-1:0] xlat_c4;
  logic                 [  COMMIT_TLB_PORTS-1:0] need_c3;
  logic                 [  COMMIT_TLB_PORTS-1:0] need_c4;
  logic                 [  COMMIT_TLB_PORTS-1:0] miss_c4;
  logic                 [  COMMIT_TLB_PORTS-1:0] first_c4;
  obl_cmt_fault_t       [  COMMIT_TLB_PORTS-1:0] fault_c4;
  obl_granule_t         [  COMMIT_TLB_PORTS-1:0] granule_c4;

  // Verdicts seen while C7 was held, and the C8 copy
  obl_verdict_t         [ COMMIT_LOAD_LANES-1:0] verdict_held_q;
  obl_verdict_t         [ COMMIT_LOAD_LANES-1:0] verdict_c7;
  obl_verdict_t         [ COMMIT_LOAD_LANES-1:0] verdict_c8_q;

  // Training decisions, formed in C7 and sent from C8
  obl_cmt_train_t       [ COMMIT_LOAD_LANES-1:0] train_c7;
  obl_cmt_train_t       [ COMMIT_LOAD_LANES-1:0] train_c8_q;

  logic                                          active_q;
  logic                                          fence_wait_q;

  // Stage control
  logic                                          hold;
  logic                                          flush_now;
  logic                                          move;
  logic                                          back_empty;
  logic                                          c4_stall;
  logic                                          front_stall;
  logic                                          load_c4;
  logic                                          load_front;
  logic                                          serial_busy;
  logic                                          admit_enable;
  logic                 [          SB_INDEX_W:0] stores_in_flight;
  logic                 [          SB_INDEX_W:0] store_lanes_ahead;
  logic                 [                   1:0] store_room_c2;

  // C1 results
  logic                 [      COMMIT_WIDTH-1:0] slot_valid_c1;
  obl_cmt_slot_t        [      COMMIT_WIDTH-1:0] slot_c1;
  obl_rob_id_t                                   group_rob_c1;
  obl_exc_cause_e       [      COMMIT_WIDTH-1:0] exc_cause_c1;
  logic                 [ COMMIT_LOAD_LANES-1:0] load_valid_c1;
  obl_cmt_load_c2_t     [ COMMIT_LOAD_LANES-1:0] load_c1;
  logic                 [COMMIT_STORE_LANES-1:0] store_valid_c1;
  obl_cmt_store_c2_t    [COMMIT_STORE_LANES-1:0] store_c1;
  logic                                          serial_c1;
  obl_cmt_atomic_t                               atomic_c1;

  // C2 results: the lanes that go on, and the rest of a cut group
  logic                                          cut_c2;
  logic                 [      COMMIT_WIDTH-1:0] slot_valid_c2_out;
  logic                 [ COMMIT_LOAD_LANES-1:0] load_valid_c2_out;
  obl_cmt_load_c3_t     [ COMMIT_LOAD_LANES-1:0] load_c2_out;
  logic                 [COMMIT_STORE_LANES-1:0] store_valid_c2_out;
  obl_cmt_store_c3_t    [COMMIT_STORE_LANES-1:0] store_c2_out;
  logic                 [      COMMIT_WIDTH-1:0] slot_valid_rest;
  obl_cmt_slot_t        [      COMMIT_WIDTH-1:0] slot_rest;
  obl_rob_id_t                                   group_rob_rest;
  obl_exc_cause_e       [      COMMIT_WIDTH-1:0] exc_cause_rest;
  obl_exc_cause_e                                own_cause_c2;
  logic                 [ COMMIT_LOAD_LANES-1:0] load_valid_rest;
  obl_cmt_load_c2_t     [ COMMIT_LOAD_LANES-1:0] load_rest;
  logic                 [COMMIT_STORE_LANES-1:0] store_valid_rest;
  obl_cmt_store_c2_t    [COMMIT_STORE_LANES-1:0] store_rest;
  obl_data_t            [ COMMIT_READ_PORTS-1:0] operand_rest;

  // LR, SC, AMO, split loads and deferred loads on the commit port
  logic                                          atomic_c4;
  logic                                          atomic_is_load;
  logic                                          split_load_c4;
  logic                                          deferred_c4;
  logic                                          deferred_split_c4;
  logic                                          port_fault_c4;
  logic                                          port_exception_c4;
  logic                                          port_new_c4;
  logic                                          split_mismatch_c4;
  obl_paddr_t                                    port_paddr_high_c4;
  logic                                          port_wait_c4;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                          port_request_c4;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          atomic_sc_failed_c4;
  logic                                          port_leave_c4;
  obl_paddr_t                                    port_paddr_c4;

  // C4 results
  obl_cmt_fault_t       [  COMMIT_TLB_PORTS-1:0] lane_fault_c4;
  obl_vaddr_t           [  COMMIT_TLB_PORTS-1:0] tval_c4;
  obl_vaddr_t           [  COMMIT_TLB_PORTS-1:0] lane_tval_c4;
  obl_cmt_first_fault_t                          first_fault_c4;
  obl_cmt_load_c5_t     [ COMMIT_LOAD_LANES-1:0] load_c4_out;
  obl_cmt_store_c5_t    [COMMIT_STORE_LANES-1:0] store_c4_out;

  // C7 and C8 results
  obl_flush_t                                    flush_c8;
  obl_retire_t                                   retire_c8;
  logic                 [COMMIT_STORE_LANES-1:0] store_write_c7;
  logic                                          irq_take_c7;
  logic                                          fence_in_c8;
  logic                                          sb_fence_c8;
  logic                                          serial_fence_retire_c8;
  logic                 [                   1:0] store_retire_c8;
  logic                 [                   1:0] load_retire_c8;
  obl_free_t            [        FREE_WIDTH-1:0] early_release_c8;
  obl_free_t            [ COMMIT_LOAD_LANES-1:0] early_bypass_retire_c8;
  obl_train_req_t       [ COMMIT_LOAD_LANES-1:0] train_request_c8;

  // Pipeline control. A verify hold freezes every stage. A DTLB miss of the
  // oldest op, or an op that has not finished on the commit port, freezes C1
  // to C4 while C5 takes bubbles. The cycle after each stalled C4 cycle
  // repeats the C4 lookups that missed in it. C1 to C3 hold in each cycle that
  // carries such a repeat, even when C4 moves on, so that C3 gets its own
  // lookup on the ports.
  assign hold        = ver_cmt_hold;
  assign flush_now   = flush_c8.valid;
  assign move        = !hold && !flush_now;
  assign front_stall = c4_stall || |tlb_retry_q;
  assign load_c4     = move && !c4_stall;
  assign load_front  = move && !front_stall;

  always_comb begin
    back_empty  = 1'b1;
    serial_busy = 1'b0;
    for (int n = 5; n <= LAST; n++) back_empty = back_empty && !slot_valid_q[n][0];
    for (int n = FIRST; n <= LAST; n++) serial_busy = serial_busy || serial_q[n];
  end

  // Store-buffer room. From C3 on each lane is one granule, and C2 still
  // counts one per store, so C2 checks its split stores against the room
  // again before they go on.
  always_comb begin
    store_lanes_ahead = '0;
    for (int n = 3; n <= 7; n++) begin
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        store_lanes_ahead = store_lanes_ahead + (SB_INDEX_W + 1)'(store_valid_q[n][s]);
      end
    end
    stores_in_flight = store_lanes_ahead;
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      stores_in_flight = stores_in_flight + (SB_INDEX_W + 1)'(store_valid_q[FIRST][s]);
    end
    if (store_lanes_ahead + (SB_INDEX_W + 1)'(2) <= sb_cmt_free_count) begin
      store_room_c2 = 2'd2;
    end else if (store_lanes_ahead < sb_cmt_free_count) begin
      store_room_c2 = 2'd1;
    end else begin
      store_room_c2 = 2'd0;
    end
  end

  // C1
  assign admit_enable = active_q && load_front && !cut_c2 && !serial_busy &&
                        !(fence_wait_q && !sb_empty);

  obl_commit_admit u_admit (
      .rob_lsu_commit_c1(rob_lsu_commit_c1),
      .admit_enable_c1  (admit_enable),
      .sb_cmt_free_count(sb_cmt_free_count),
      .stores_in_flight (stores_in_flight),
      .store_hold_c1    (svw_cmt_store_hold),
      .admit_count_c1   (lsu_rob_commit_count_c1),
      .read_tag_c1      (lsu_prf_commit_read_tag_c1),
      .slot_valid_c1    (slot_valid_c1),
      .slot_c1          (slot_c1),
      .group_rob_c1     (group_rob_c1),
      .exc_cause_c1     (exc_cause_c1),
      .load_valid_c1    (load_valid_c1),
      .load_c1          (load_c1),
      .store_valid_c1   (store_valid_c1),
      .store_c1         (store_c1),
      .serial_c1        (serial_c1),
      .atomic_c1        (atomic_c1)
  );

  // C2 operands
  assign operand_c2 = operand_fresh_q ? prf_lsu_commit_read_data_c2 : operand_saved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_fresh_q <= 1'b0;
    end else begin
      operand_fresh_q <= load_front && !cut_c2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_front && cut_c2) begin
      operand_saved_q <= operand_rest;
    end else if (operand_fresh_q) begin
      operand_saved_q <= prf_lsu_commit_read_data_c2;
    end
  end

  // C2 address generation and granule lanes
  obl_commit_split u_split (
      .slot_valid_c2   (slot_valid_q[FIRST]),
      .slot_c2         (slot_q[FIRST]),
      .group_rob_c2    (group_rob_q[FIRST]),
      .exc_cause_c2    (exc_cause_c2_q),
      .load_valid_c2   (load_valid_q[FIRST]),
      .load_c2         (load_c2_q),
      .store_valid_c2  (store_valid_q[FIRST]),
      .store_c2        (store_c2_q),
      .operand_c2      (operand_c2),
      .store_room_c2   (store_room_c2),
      .cut_c2          (cut_c2),
      .slot_valid_c3   (slot_valid_c2_out),
      .load_valid_c3   (load_valid_c2_out),
      .load_c3         (load_c2_out),
      .store_valid_c3  (store_valid_c2_out),
      .store_c3        (store_c2_out),
      .slot_valid_rest (slot_valid_rest),
      .slot_rest       (slot_rest),
      .group_rob_rest  (group_rob_rest),
      .exc_cause_rest  (exc_cause_rest),
      .load_valid_rest (load_valid_rest),
      .load_rest       (load_rest),
      .store_valid_rest(store_valid_rest),
      .store_rest      (store_rest),
      .operand_rest    (operand_rest)
  );

  // C3 lookups. Ports 0 and 1 serve the load lanes, 2 and 3 the store lanes.
  // While a repeat is pending the ports carry the C4 lanes instead.
  always_comb begin
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      logic     store_port;
      obl_vpn_t vpn_c3;
      obl_vpn_t vpn_c4;
      store_port = p >= COMMIT_LOAD_LANES;
      if (store_port) begin
        need_c3[p] = store_valid_q[3][p-COMMIT_LOAD_LANES] &&
                     !store_mid_q[3][p-COMMIT_LOAD_LANES].skip &&
                     !store_mid_q[3][p-COMMIT_LOAD_LANES].misaligned;
        need_c4[p] = store_valid_q[4][p-COMMIT_LOAD_LANES] &&
                     !store_mid_q[4][p-COMMIT_LOAD_LANES].skip &&
                     !store_mid_q[4][p-COMMIT_LOAD_LANES].misaligned;
        vpn_c3 = store_mid_q[3][p-COMMIT_LOAD_LANES].vaddr[VA_W-1:PAGE_OFFSET_W];
        vpn_c4 = store_mid_q[4][p-COMMIT_LOAD_LANES].vaddr[VA_W-1:PAGE_OFFSET_W];
        first_c4[p] = store_mid_q[4][p-COMMIT_LOAD_LANES].pos == '0;
      end else begin
        need_c3[p] = load_valid_q[3][p] && !load_mid_q[3][p].skip && !load_mid_q[3][p].misaligned;
        need_c4[p] = load_valid_q[4][p] && !load_mid_q[4][p].skip && !load_mid_q[4][p].misaligned;
        vpn_c3 = load_mid_q[3][p].vaddr[VA_W-1:PAGE_OFFSET_W];
        vpn_c4 = load_mid_q[4][p].vaddr[VA_W-1:PAGE_OFFSET_W];
        first_c4[p] = load_mid_q[4][p].pos == '0;
      end
      lsu_tlb_commit_req_c3[p].is_store = store_port;
      if (|tlb_retry_q) begin
        lsu_tlb_commit_req_c3[p].valid = tlb_retry_q[p];
        lsu_tlb_commit_req_c3[p].vpn   = vpn_c4;
      end else begin
        lsu_tlb_commit_req_c3[p].valid = need_c3[p];
        lsu_tlb_commit_req_c3[p].vpn   = vpn_c3;
      end
    end
  end

  // C4 translation
  always_comb begin
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      logic       store_port;
      logic       skip;
      logic       misaligned;
      logic       high;
      obl_vaddr_t vaddr;
      store_port = p >= COMMIT_LOAD_LANES;
      if (store_port) begin
        skip       = store_mid_q[4][p-COMMIT_LOAD_LANES].skip;
        misaligned = store_mid_q[4][p-COMMIT_LOAD_LANES].misaligned;
        high       = store_mid_q[4][p-COMMIT_LOAD_LANES].split_high;
        vaddr      = store_mid_q[4][p-COMMIT_LOAD_LANES].vaddr;
      end else begin
        skip       = load_mid_q[4][p].skip;
        misaligned = load_mid_q[4][p].misaligned;
        high       = load_mid_q[4][p].split_high;
        vaddr      = load_mid_q[4][p].vaddr;
      end
      xlat_c4[p] = tlb_due_q[p] ? tlb_lsu_commit_resp_c4[p] : tlb_saved_q[p];
      miss_c4[p] = need_c4[p] && !(xlat_c4[p].valid && xlat_c4[p].hit);
      fault_c4[p] = obl_cmt_fault_decode(
        store_port,
        skip,
        misaligned,
        xlat_c4[p].valid && xlat_c4[p].hit,
        xlat_c4[p].page_fault,
        xlat_c4[p].access_fault
      );
      granule_c4[p] = {xlat_c4[p].ppn, vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W]};
      // The high half of a split access reports the start of its granule
      tval_c4[p] = high ? {vaddr[VA_W-1:GRANULE_OFFSET_W], {GRANULE_OFFSET_W{1'b0}}} : vaddr;
    end
  end

  // Both halves of a split access carry the fault of the op
  always_comb begin
    lane_fault_c4 = fault_c4;
    lane_tval_c4  = tval_c4;
    for (int p = 0; p < COMMIT_TLB_PORTS; p += 2) begin
      logic split;
      logic high_first;
      split = p < COMMIT_LOAD_LANES ? load_mid_q[4][0].split && load_valid_q[4][1] :
                                      store_mid_q[4][0].split && store_valid_q[4][1];
      high_first = obl_cmt_high_fault_first(fault_c4[p], fault_c4[p+1]);
      if (split) begin
        lane_fault_c4[p]   = high_first ? fault_c4[p+1] : fault_c4[p];
        lane_fault_c4[p+1] = lane_fault_c4[p];
        lane_tval_c4[p]    = high_first ? tval_c4[p+1] : tval_c4[p];
        lane_tval_c4[p+1]  = lane_tval_c4[p];
      end
    end
  end

  // Own exception of the oldest op of C2 that has one. When a cut leaves it
  // in C2, the part that goes on has no own exception and never reads it.
  always_comb begin
    own_cause_c2 = obl_exc_cause_e'('0);
    for (int i = COMMIT_WIDTH - 1; i >= 0; i--) begin
      if (slot_valid_q[FIRST][i] && slot_q[FIRST][i].exc_valid) own_cause_c2 = exc_cause_c2_q[i];
    end
  end

  // First fault record of the C4 group: the own exception or lane fault of
  // its oldest op that has one. A flush that reports an exception or a DTLB
  // miss always comes from this op, so one record is carried to C8.
  always_comb begin
    logic      found;
    obl_slot_t first_pos;
    found          = 1'b0;
    first_pos      = '0;
    first_fault_c4 = '0;
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      logic      lane_valid;
      obl_slot_t lane_pos;
      if (p >= COMMIT_LOAD_LANES) begin
        lane_valid = store_valid_q[4][p-COMMIT_LOAD_LANES];
        lane_pos   = store_mid_q[4][p-COMMIT_LOAD_LANES].pos;
      end else begin
        lane_valid = load_valid_q[4][p];
        lane_pos   = load_mid_q[4][p].pos;
      end
      if (lane_valid && lane_fault_c4[p].fault && (!found || lane_pos < first_pos)) begin
        found                    = 1'b1;
        first_pos                = lane_pos;
        first_fault_c4.cause     = lane_fault_c4[p].cause;
        first_fault_c4.exc_cause = lane_fault_c4[p].exc_cause;
        first_fault_c4.tval      = lane_tval_c4[p];
      end
    end
    for (int i = COMMIT_WIDTH - 1; i >= 0; i--) begin
      if (slot_valid_q[4][i] && slot_q[4][i].exc_valid && (!found || obl_slot_t'(i) <= first_pos)) begin
        first_fault_c4.cause     = OBL_FLUSH_EXCEPTION;
        first_fault_c4.exc_cause = own_cause_q[4];
        first_fault_c4.tval      = '0;
      end
    end
  end

  always_comb begin
    c4_stall = port_wait_c4;
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      c4_stall = c4_stall || (miss_c4[p] && first_c4[p] && back_empty);
    end
  end

  // LR, SC, AMO and deferred loads at C4. They are always alone, so they sit
  // on lane 0, and a deferred load that crosses a granule also on lane 1. A
  // split load is always the first op of its group and sits on load lanes 0
  // and 1. Without a destination its value is not visible and needs no check.
  assign atomic_c4 = slot_valid_q[4][0] && slot_q[4][0].atomic;
  assign atomic_is_load = load_valid_q[4][0];
  assign deferred_c4 = load_valid_q[4][0] && slot_q[4][0].deferred;
  assign deferred_split_c4 = deferred_c4 && load_mid_q[4][0].split;
  assign split_load_c4 = load_valid_q[4][0] && load_mid_q[4][0].split &&
                         load_mid_q[4][0].dest_valid && load_mid_q[4][0].pos == '0 &&
                         !slot_q[4][0].deferred;
  assign port_leave_c4 = load_c4;
  assign port_paddr_c4 = atomic_is_load ?
      {xlat_c4[0].ppn, load_mid_q[4][0].vaddr[PAGE_OFFSET_W-1:0]} :
      {xlat_c4[COMMIT_LOAD_LANES].ppn, store_mid_q[4][0].vaddr[PAGE_OFFSET_W-1:0]};
  assign port_paddr_high_c4 = {xlat_c4[1].ppn, load_mid_q[4][1].vaddr[PAGE_OFFSET_W-1:0]};

  always_comb begin
    if (split_load_c4 || deferred_split_c4) begin
      port_fault_c4     = lane_fault_c4[0].fault;
      port_exception_c4 = lane_fault_c4[0].fault && lane_fault_c4[0].cause == OBL_FLUSH_EXCEPTION;
      port_new_c4       = tlb_due_q[0] || tlb_due_q[1];
    end else if (atomic_is_load) begin
      port_fault_c4     = fault_c4[0].fault;
      port_exception_c4 = fault_c4[0].fault && fault_c4[0].cause == OBL_FLUSH_EXCEPTION;
      port_new_c4       = tlb_due_q[0];
    end else begin
      port_fault_c4 = fault_c4[COMMIT_LOAD_LANES].fault;
      port_exception_c4 = fault_c4[COMMIT_LOAD_LANES].fault &&
                          fault_c4[COMMIT_LOAD_LANES].cause == OBL_FLUSH_EXCEPTION;
      port_new_c4 = tlb_due_q[COMMIT_LOAD_LANES];
    end
  end

  obl_commit_port u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .flush_c8             (flush_now),
      .capture_c1           (load_front && serial_c1),
      .atomic_c1            (atomic_c1),
      .atomic_c4            (atomic_c4),
      .split_load_c4        (split_load_c4),
      .deferred_c4          (deferred_c4),
      .deferred_split_c4    (deferred_split_c4),
      .fault_c4             (port_fault_c4),
      .exception_c4         (port_exception_c4),
      .translation_new_c4   (port_new_c4),
      .paddr_c4             (port_paddr_c4),
      .paddr_high_c4        (port_paddr_high_c4),
      .wdata_c4             (store_mid_q[4][0].data),
      .load_size_c4         (load_mid_q[4][0].size),
      .load_unsigned_c4     (load_mid_q[4][0].is_unsigned),
      .load_fp_c4           (load_mid_q[4][0].is_fp),
      .load_value_c4        (load_mid_q[4][0].value),
      .back_empty           (back_empty),
      .sb_empty             (sb_empty),
      .leave_c4             (port_leave_c4),
      .ver_cmt_l1_req_c5    (ver_cmt_l1_req_c5),
      .lsu_l1_commit_req_c5 (lsu_l1_commit_req_c5),
      .l1_lsu_commit_resp_c6(l1_lsu_commit_resp_c6),
      .wait_c4              (port_wait_c4),
      .request_c4           (port_request_c4),
      .sc_failed_c4         (atomic_sc_failed_c4),
      .mismatch_c4          (split_mismatch_c4),
      .lsu_prf_commit_write (lsu_prf_commit_write)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlb_due_q   <= '0;
      tlb_retry_q <= '0;
    end else begin
      tlb_retry_q <= c4_stall && !flush_now ? miss_c4 : '0;
      if (load_front) begin
        tlb_due_q <= need_c3;
      end else if (!load_c4 && !flush_now) begin
        tlb_due_q <= tlb_retry_q;
      end else begin
        tlb_due_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      if (tlb_due_q[p]) tlb_saved_q[p] <= tlb_lsu_commit_resp_c4[p];
    end
  end

  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_c4_out[l].pos = load_mid_q[4][l].pos;
      load_c4_out[l].fault = lane_fault_c4[l].fault;
      load_c4_out[l].split = load_mid_q[4][l].split;
      load_c4_out[l].split_high = load_mid_q[4][l].split_high;
      load_c4_out[l].mismatch = split_load_c4 && split_mismatch_c4 && !lane_fault_c4[l].fault;
      load_c4_out[l].extract_valid = load_mid_q[4][l].extract_valid;
      load_c4_out[l].extract_tag = load_mid_q[4][l].extract_tag;
      load_c4_out[l].trainable     = !load_mid_q[4][l].atomic && load_mid_q[4][l].dest_valid &&
                                     !load_mid_q[4][l].split_high;
      load_c4_out[l].outcome = load_mid_q[4][l].outcome;
      load_c4_out[l].dest_tag = load_mid_q[4][l].dest_tag;
      load_c4_out[l].history = load_mid_q[4][l].history;
      load_c4_out[l].ssn = load_mid_q[4][l].ssn;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_c4_out[s].pos        = store_mid_q[4][s].pos;
      store_c4_out[s].rob_id     = store_mid_q[4][s].rob_id;
      store_c4_out[s].fault      = lane_fault_c4[COMMIT_LOAD_LANES+s].fault;
      store_c4_out[s].split      = store_mid_q[4][s].split;
      store_c4_out[s].split_high = store_mid_q[4][s].split_high;
      store_c4_out[s].atomic     = store_mid_q[4][s].atomic;
      store_c4_out[s].sc_failed  = store_mid_q[4][s].atomic && atomic_sc_failed_c4;
      store_c4_out[s].granule    = granule_c4[COMMIT_LOAD_LANES+s];
      store_c4_out[s].mask       = store_mid_q[4][s].mask;
      store_c4_out[s].data       = store_mid_q[4][s].data;
      store_c4_out[s].ssn        = store_mid_q[4][s].ssn;
      store_c4_out[s].no_merge   = store_mid_q[4][s].no_merge;
    end
  end

  // C4 accesses for verify. During a C4 stall C4 shows nothing, so verify
  // sees the bubbles that enter C5. LR and deferred loads are performed here,
  // and a split load is compared here, so verify only sees them as lanes
  // without a value check.
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      cmt_ver_load_c4[l].valid = load_valid_q[4][l] && !c4_stall;
      cmt_ver_load_c4[l].rob_id = load_mid_q[4][l].rob_id;
      cmt_ver_load_c4[l].oldest = back_empty && load_mid_q[4][l].pos == '0;
      // A load without a destination has no value to check, so verify only
      // sees whether it faults.
      cmt_ver_load_c4[l].fault        = lane_fault_c4[l].fault || !load_mid_q[4][l].dest_valid ||
                                        load_mid_q[4][l].atomic || load_mid_q[4][l].split ||
                                        slot_q[4][0].deferred;
      cmt_ver_load_c4[l].granule = granule_c4[l];
      cmt_ver_load_c4[l].mask = load_mid_q[4][l].mask;
      cmt_ver_load_c4[l].offset = load_mid_q[4][l].offset;
      cmt_ver_load_c4[l].size = load_mid_q[4][l].size;
      cmt_ver_load_c4[l].is_unsigned = load_mid_q[4][l].is_unsigned;
      cmt_ver_load_c4[l].is_fp = load_mid_q[4][l].is_fp;
      cmt_ver_load_c4[l].split = 1'b0;
      cmt_ver_load_c4[l].split_high = 1'b0;
      cmt_ver_load_c4[l].value = load_mid_q[4][l].value;
      cmt_ver_load_c4[l].ref_ssn = load_mid_q[4][l].ref_ssn;
      cmt_ver_load_c4[l].ref_evt = load_mid_q[4][l].ref_evt;
      cmt_ver_load_c4[l].outcome = load_mid_q[4][l].outcome;
      cmt_ver_load_c4[l].pred_ssn = load_mid_q[4][l].pred_ssn;
      cmt_ver_load_c4[l].bypass_shift = load_mid_q[4][l].bypass_shift;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      cmt_ver_store_c4[s] = obl_cmt_store_view(store_valid_q[4][s] && !c4_stall, store_c4_out[s]);
      cmt_ver_store_c5[s] = obl_cmt_store_view(store_valid_q[5][s], store_tail_q[5][s]);
      cmt_ver_store_c6[s] = obl_cmt_store_view(store_valid_q[6][s], store_tail_q[6][s]);
      cmt_ver_store_c7[s] = obl_cmt_store_view(store_valid_q[7][s], store_tail_q[7][s]);
    end
  end

  // C7 verdicts. A verdict presented while C7 is held is kept, in case verify
  // moves on to the other lane before the group leaves C7.
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      verdict_c7[l] = ver_cmt_verdict_c7[l].valid ? ver_cmt_verdict_c7[l] : verdict_held_q[l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_held_q <= '0;
    end else if (!hold) begin
      verdict_held_q <= '0;
    end else begin
      verdict_held_q <= verdict_c7;
    end
  end

  // C7 training view. The distance subtract and its range check are done here
  // and registered, so C8 only gates the request with the retire decision.
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      obl_ssn_t distance;
      distance = load_tail_q[7][l].ssn - verdict_c7[l].train_ssn;
      train_c7[l].valid = load_tail_q[7][l].trainable && !load_tail_q[7][l].fault &&
                          verdict_c7[l].valid;
      train_c7[l].dependence = verdict_c7[l].train_logged && distance <= SSN_W'(TRAIN_DISTANCE_MAX);
      train_c7[l].distance = obl_dist_t'(distance);
      train_c7[l].bypassed = load_tail_q[7][l].outcome inside {OBL_OUTCOME_DIRECT,
                                                                OBL_OUTCOME_EXTRACT};
      train_c7[l].bypass_correct = train_c7[l].bypassed && !verdict_c7[l].mismatch &&
                                   !load_tail_q[7][l].mismatch;
    end
  end

  // C7 store writes. SC and AMO have already performed at L1, so they only
  // write the SVW, and a failed SC writes neither.
  always_comb begin
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      cmt_svw_write_c7[s] = cmt_ver_store_c7[s];
      cmt_svw_write_c7[s].valid = store_write_c7[s] && !store_tail_q[7][s].sc_failed;
      cmt_svw_write_c7[s].no_merge = store_tail_q[7][s].no_merge || fence_in_c8;
      cmt_sb_write_c7[s] = cmt_svw_write_c7[s];
      cmt_sb_write_c7[s].valid = store_write_c7[s] && !store_tail_q[7][s].atomic;
    end
  end

  // C7 and C8
  obl_commit_retire u_retire (
      .ver_cmt_hold          (hold),
      .core_lsu_irq          (core_lsu_irq),
      .slot_valid_c7         (slot_valid_q[7]),
      .slot_c7               (slot_q[7]),
      .load_valid_c7         (load_valid_q[7]),
      .load_c7               (load_tail_q[7]),
      .verdict_c7            (verdict_c7),
      .store_valid_c7        (store_valid_q[7]),
      .store_c7              (store_tail_q[7]),
      .slot_valid_c8         (slot_valid_q[8]),
      .slot_c8               (slot_q[8]),
      .group_rob_c8          (group_rob_q[8]),
      .load_valid_c8         (load_valid_q[8]),
      .load_c8               (load_tail_q[8]),
      .verdict_c8            (verdict_c8_q),
      .train_c8              (train_c8_q),
      .first_fault_c8        (first_fault_q[8]),
      .store_valid_c8        (store_valid_q[8]),
      .store_c8              (store_c8_q),
      .irq_c8                (irq_c8_q),
      .flush_c8              (flush_c8),
      .retire_c8             (retire_c8),
      .train_request_c8      (train_request_c8),
      .store_retire_c8       (store_retire_c8),
      .load_retire_c8        (load_retire_c8),
      .sb_fence_c8           (sb_fence_c8),
      .serial_fence_retire_c8(serial_fence_retire_c8),
      .irq_take_c7           (irq_take_c7),
      .store_write_c7        (store_write_c7),
      .fence_in_c8           (fence_in_c8)
  );

  // The releases for rename come from a retire mask registered at C7, which
  // keeps the C8 flush search off the path into the sharing counters.
  obl_commit_release u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold            (hold),
      .flush_c8        (flush_now),
      .irq_take_c7     (irq_take_c7),
      .slot_valid_c7   (slot_valid_q[7]),
      .slot_c7         (slot_q[7]),
      .load_valid_c7   (load_valid_q[7]),
      .load_c7         (load_tail_q[7]),
      .verdict_c7      (verdict_c7),
      .store_valid_c7  (store_valid_q[7]),
      .store_c7        (store_tail_q[7]),
      .slot_c8         (slot_q[8]),
      .load_c8         (load_tail_q[8]),
      .release_c8      (early_release_c8),
      .bypass_retire_c8(early_bypass_retire_c8)
  );

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = FIRST; n <= LAST; n++) begin
        slot_valid_q[n]  <= '0;
        load_valid_q[n]  <= '0;
        store_valid_q[n] <= '0;
        serial_q[n]      <= 1'b0;
      end
      irq_c8_q <= 1'b0;
    end else if (flush_now) begin
      for (int n = FIRST; n <= LAST; n++) begin
        slot_valid_q[n]  <= '0;
        load_valid_q[n]  <= '0;
        store_valid_q[n] <= '0;
        serial_q[n]      <= 1'b0;
      end
      irq_c8_q <= 1'b0;
    end else if (!hold) begin
      for (int n = 6; n <= LAST; n++) begin
        slot_valid_q[n]  <= slot_valid_q[n-1];
        load_valid_q[n]  <= load_valid_q[n-1];
        store_valid_q[n] <= store_valid_q[n-1];
        serial_q[n]      <= serial_q[n-1];
      end
      irq_c8_q <= irq_take_c7;
      if (c4_stall) begin
        slot_valid_q[5]  <= '0;
        load_valid_q[5]  <= '0;
        store_valid_q[5] <= '0;
        serial_q[5]      <= 1'b0;
      end else begin
        slot_valid_q[5]  <= slot_valid_q[4];
        load_valid_q[5]  <= load_valid_q[4];
        store_valid_q[5] <= store_valid_q[4];
        serial_q[5]      <= serial_q[4];
        if (front_stall) begin
          slot_valid_q[4]  <= '0;
          load_valid_q[4]  <= '0;
          store_valid_q[4] <= '0;
          serial_q[4]      <= 1'b0;
        end else begin
          slot_valid_q[4]  <= slot_valid_q[3];
          load_valid_q[4]  <= load_valid_q[3];
          store_valid_q[4] <= store_valid_q[3];
          serial_q[4]      <= serial_q[3];
          slot_valid_q[3]  <= slot_valid_c2_out;
          load_valid_q[3]  <= load_valid_c2_out;
          store_valid_q[3] <= store_valid_c2_out;
          serial_q[3]      <= serial_q[FIRST];
          if (cut_c2) begin
            slot_valid_q[FIRST]  <= slot_valid_rest;
            load_valid_q[FIRST]  <= load_valid_rest;
            store_valid_q[FIRST] <= store_valid_rest;
          end else begin
            slot_valid_q[FIRST]  <= slot_valid_c1;
            load_valid_q[FIRST]  <= load_valid_c1;
            store_valid_q[FIRST] <= store_valid_c1;
            serial_q[FIRST]      <= serial_c1;
          end
        end
      end
    end
  end

  // Stage payloads
  always_ff @(posedge clk_i) begin
    if (move) begin
      for (int n = 6; n <= LAST; n++) begin
        slot_q[n]      <= slot_q[n-1];
        group_rob_q[n] <= group_rob_q[n-1];
      end
      load_tail_q[8] <= load_tail_q[7];
      load_tail_q[7] <= load_tail_q[6];
      load_tail_q[6] <= load_tail_q[5];
      for (int n = 6; n <= LAST; n++) first_fault_q[n] <= first_fault_q[n-1];
      store_tail_q[7] <= store_tail_q[6];
      store_tail_q[6] <= store_tail_q[5];
      verdict_c8_q    <= verdict_c7;
      train_c8_q      <= train_c7;
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        store_c8_q[s].pos        <= store_tail_q[7][s].pos;
        store_c8_q[s].fault      <= store_tail_q[7][s].fault;
        store_c8_q[s].split_high <= store_tail_q[7][s].split_high;
      end
    end
    if (load_c4) begin
      slot_q[5]        <= slot_q[4];
      group_rob_q[5]   <= group_rob_q[4];
      load_tail_q[5]   <= load_c4_out;
      store_tail_q[5]  <= store_c4_out;
      first_fault_q[5] <= first_fault_c4;
    end
    if (load_front) begin
      slot_q[4]      <= slot_q[3];
      slot_q[3]      <= slot_q[FIRST];
      group_rob_q[4] <= group_rob_q[3];
      group_rob_q[3] <= group_rob_q[FIRST];
      own_cause_q[4] <= own_cause_q[3];
      own_cause_q[3] <= own_cause_c2;
      load_mid_q[4]  <= load_mid_q[3];
      load_mid_q[3]  <= load_c2_out;
      store_mid_q[4] <= store_mid_q[3];
      store_mid_q[3] <= store_c2_out;
      if (cut_c2) begin
        slot_q[FIRST]      <= slot_rest;
        group_rob_q[FIRST] <= group_rob_rest;
        exc_cause_c2_q     <= exc_cause_rest;
        load_c2_q          <= load_rest;
        store_c2_q         <= store_rest;
      end else begin
        slot_q[FIRST]      <= slot_c1;
        group_rob_q[FIRST] <= group_rob_c1;
        exc_cause_c2_q     <= exc_cause_c1;
        load_c2_q          <= load_c1;
        store_c2_q         <= store_c1;
      end
    end
  end

  // Serializing fences, and the count gate out of reset. The count is
  // combinational from the ROB head, so it is held at 0 until the first edge
  // after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      fence_wait_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (serial_fence_retire_c8) begin
        fence_wait_q <= 1'b1;
      end else if (sb_empty) begin
        fence_wait_q <= 1'b0;
      end
    end
  end

  // Outputs
  assign lsu_rob_retire_c8        = retire_c8;
  assign lsu_core_flush_c8        = flush_c8;
  assign cmt_all_flush_c8         = flush_c8;
  assign cmt_ren_release_c8       = early_release_c8;
  assign cmt_ren_bypass_retire_c8 = early_bypass_retire_c8;
  assign cmt_pred_train_c8        = train_request_c8;
  assign cmt_all_store_retire_c8  = store_retire_c8;
  assign cmt_sb_fence             = sb_fence_c8;
  assign cmt_csr_loads_retired    = load_retire_c8;
  assign cmt_csr_stores_retired   = store_retire_c8;
  assign cmt_csr_flush            = flush_now;
  assign cmt_csr_misspec          = flush_now && flush_c8.cause == OBL_FLUSH_MISSPEC;
  assign cmt_csr_reexec_miss      = flush_now && flush_c8.cause == OBL_FLUSH_REEXEC;

endmodule
