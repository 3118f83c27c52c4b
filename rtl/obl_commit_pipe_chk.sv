// Commit pipeline assertions, bound into obl_commit_pipe

module obl_commit_pipe_chk
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input obl_commit_group_t                            rob_lsu_commit_c1,
    input logic                [    COMMIT_COUNT_W-1:0] lsu_rob_commit_count_c1,
    input obl_retire_t                                  lsu_rob_retire_c8,
    input obl_flush_t                                   lsu_core_flush_c8,
    input obl_flush_t                                   cmt_all_flush_c8,
    input obl_free_t           [        FREE_WIDTH-1:0] cmt_ren_release_c8,
    input obl_free_t           [ COMMIT_LOAD_LANES-1:0] cmt_ren_bypass_retire_c8,
    input obl_train_req_t      [ COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8,
    input logic                [                   1:0] cmt_all_store_retire_c8,
    input logic                                         core_lsu_irq,
    input logic                                         ver_cmt_hold,
    input obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7,
    input obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_svw_write_c7,
    input logic                                         cmt_sb_fence,
    input logic                [          SB_INDEX_W:0] sb_cmt_free_count,
    input logic                                         sb_empty,
    input logic                                         svw_cmt_store_hold,
    input obl_l1_commit_req_t                           ver_cmt_l1_req_c5,
    input obl_l1_commit_req_t                           lsu_l1_commit_req_c5,
    // Only the hit flag of an answer is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    /* verilator lint_on UNUSEDSIGNAL */
    // The data of the commit write is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_prf_write_t                               lsu_prf_commit_write,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pipeline state
    input logic              [      COMMIT_WIDTH-1:0] slot_valid_q       [2:8],
    input logic              [ COMMIT_LOAD_LANES-1:0] load_valid_q       [2:8],
    input logic              [COMMIT_STORE_LANES-1:0] store_valid_q      [2:8],
    input logic                                       serial_q           [2:8],
    input obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_q             [2:8],
    input obl_rob_id_t                                group_rob_q        [2:8],
    input obl_cmt_load_c2_t  [ COMMIT_LOAD_LANES-1:0] load_c2_q,
    input obl_cmt_load_c3_t  [ COMMIT_LOAD_LANES-1:0] load_mid_q         [3:4],
    input obl_cmt_load_c5_t  [ COMMIT_LOAD_LANES-1:0] load_tail_q        [5:8],
    input obl_cmt_store_c2_t [COMMIT_STORE_LANES-1:0] store_c2_q,
    input obl_cmt_store_c3_t [COMMIT_STORE_LANES-1:0] store_mid_q        [3:4],
    input obl_cmt_store_c5_t [COMMIT_STORE_LANES-1:0] store_tail_q       [5:7],
    input obl_cmt_store_c8_t [COMMIT_STORE_LANES-1:0] store_c8_q,
    input obl_verdict_t      [ COMMIT_LOAD_LANES-1:0] verdict_c7,
    input obl_cmt_train_t    [ COMMIT_LOAD_LANES-1:0] train_c8_q,
    input logic                                       irq_c8_q,
    input logic                                       irq_take_c7,
    input logic              [          SB_INDEX_W:0] store_lanes_ahead,
    input logic              [COMMIT_STORE_LANES-1:0] store_write_c7,
    input logic                                       cut_c2,
    input logic                                       port_request_c4,
    input logic                                       deferred_c4,
    input logic                                       port_leave_c4,
    input logic                                       back_empty,
    input logic              [      COMMIT_WIDTH-1:0] early_retire_mask_q
);

  logic [COMMIT_WIDTH-1:0] retire_mask;
  logic [3:0] retire_count;
  logic [1:0] write_count;
  logic [1:0] written_q;
  logic [COMMIT_WIDTH-1:0] request_c7;
  logic [COMMIT_WIDTH-1:0] older_request_c7;
  logic [COMMIT_STORE_LANES-1:0] write_blocked;
  logic retire_younger;
  logic verdict_missing;
  logic [FREE_WIDTH-1:0] release_valid;
  obl_free_t [FREE_WIDTH-1:0] release_expected;
  obl_free_t [COMMIT_LOAD_LANES-1:0] bypass_retire_expected;
  logic [COMMIT_LOAD_LANES-1:0] train_valid;
  logic [COMMIT_LOAD_LANES-1:0] bypass_retire_valid;
  logic [COMMIT_LOAD_LANES-1:0] train_allowed;
  logic [COMMIT_LOAD_LANES-1:0] bypass_retire_allowed;
  logic misspec_trained;
  logic admitted_store;
  logic rob_ids_apart;
  logic admitted_deferred;
  logic deferred_in_flight;
  logic deferred_retire;
  logic deferred_write;
  logic deferred_written_q;
  obl_preg_t deferred_tag_q;
  logic port_read_q;
  obl_granule_t port_granule_q;
  logic [1:0] kept_valid_q;
  obl_granule_t [1:0] kept_granule_q;
  logic read_of_kept;

  always_comb begin
    admitted_store = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (COMMIT_COUNT_W'(i) < lsu_rob_commit_count_c1 && rob_lsu_commit_c1[i].payload.attr.kind
          inside {OBL_KIND_STORE, OBL_KIND_SC, OBL_KIND_AMO}) begin
        admitted_store = 1'b1;
      end
    end
  end

  // Granules of the C4 op whose commit-port read hit, until it leaves C4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_read_q  <= 1'b0;
      kept_valid_q <= '0;
    end else begin
      port_read_q <= port_request_c4 && lsu_l1_commit_req_c5.op == OBL_L1_OP_READ &&
                     !lsu_core_flush_c8.valid;
      if (lsu_core_flush_c8.valid || port_leave_c4) begin
        kept_valid_q <= '0;
      end else if (port_read_q && l1_lsu_commit_resp_c6.hit) begin
        kept_valid_q <= {kept_valid_q[0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    port_granule_q <= lsu_l1_commit_req_c5.paddr[PA_W-1:GRANULE_OFFSET_W];
    if (port_read_q && l1_lsu_commit_resp_c6.hit) begin
      kept_granule_q <= {kept_granule_q[0], port_granule_q};
    end
  end

  always_comb begin
    read_of_kept = 1'b0;
    for (int g = 0; g < 2; g++) begin
      read_of_kept = read_of_kept || (kept_valid_q[g] &&
                     kept_granule_q[g] == lsu_l1_commit_req_c5.paddr[PA_W-1:GRANULE_OFFSET_W]);
    end
  end

  // Deferred loads, admitted and in C2 to C8
  always_comb begin
    admitted_deferred = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (COMMIT_COUNT_W'(i) < lsu_rob_commit_count_c1 && rob_lsu_commit_c1[i].deferred &&
          rob_lsu_commit_c1[i].payload.attr.kind == OBL_KIND_LOAD) begin
        admitted_deferred = 1'b1;
      end
    end
    deferred_in_flight = 1'b0;
    for (int n = 2; n <= 8; n++) begin
      deferred_in_flight = deferred_in_flight || (slot_valid_q[n][0] && slot_q[n][0].deferred);
    end
  end

  assign deferred_retire = slot_valid_q[8][0] && slot_q[8][0].deferred &&
                           lsu_rob_retire_c8.valid[0];
  assign deferred_write = lsu_prf_commit_write.valid && deferred_c4;

  // Commit write of the deferred load in the pipeline, until it leaves C8
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_written_q <= 1'b0;
    end else if (lsu_core_flush_c8.valid || deferred_retire) begin
      deferred_written_q <= 1'b0;
    end else if (deferred_write) begin
      deferred_written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deferred_write) deferred_tag_q <= lsu_prf_commit_write.tag;
  end

  // The stages keep only the id of position 0
  always_comb begin
    rob_ids_apart = 1'b0;
    for (int i = 1; i < COMMIT_WIDTH; i++) begin
      if (rob_lsu_commit_c1[i].valid &&
          rob_lsu_commit_c1[i].rob_id != rob_lsu_commit_c1[0].rob_id + ROB_ID_W'(i)) begin
        rob_ids_apart = 1'b1;
      end
    end
  end

  // Whole pipeline state, for the hold check
  logic [($bits(slot_q[2])+ROB_ID_W)*7-1:0] slot_state;
  logic [COMMIT_WIDTH*7-1:0] slot_valid_state;
  logic [(COMMIT_LOAD_LANES+COMMIT_STORE_LANES+1)*7-1:0] lane_valid_state;
  logic [$bits(
load_c2_q
)+$bits(
store_c2_q
)+2*$bits(
load_mid_q[3]
  )+2*$bits(
store_mid_q[3]
  )-1:0] front_state;
  logic [4*$bits(load_tail_q[5])+3*$bits(store_tail_q[5])+$bits(store_c8_q)-1:0] back_state;

  always_comb begin
    for (int n = 2; n <= 8; n++) begin
      slot_state[(n-2)*($bits(slot_q[2])+ROB_ID_W)+:$bits(slot_q[2])+ROB_ID_W] = {group_rob_q[n],
                                                                                  slot_q[n]};
      slot_valid_state[(n-2)*COMMIT_WIDTH+:COMMIT_WIDTH] = slot_valid_q[n];
      lane_valid_state[(n-2)*5+:5] = {load_valid_q[n], store_valid_q[n], serial_q[n]};
    end
    front_state = {
      load_c2_q, store_c2_q, load_mid_q[3], load_mid_q[4], store_mid_q[3], store_mid_q[4]
    };
    back_state = {
      load_tail_q[5],
      load_tail_q[6],
      load_tail_q[7],
      load_tail_q[8],
      store_tail_q[5],
      store_tail_q[6],
      store_tail_q[7],
      store_c8_q
    };
  end

  always_comb begin
    for (int i = 0; i < FREE_WIDTH; i++) release_valid[i] = cmt_ren_release_c8[i].valid;
  end

  // Releases and direct-bypass retires that the retire report calls for
  always_comb begin
    release_expected = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      release_expected[i].valid = lsu_rob_retire_c8.valid[i] && slot_q[8][i].dest_valid;
      release_expected[i].tag   = slot_q[8][i].prev_tag;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      logic retiring;
      retiring = load_valid_q[8][l] && lsu_rob_retire_c8.valid[load_tail_q[8][l].pos];
      release_expected[COMMIT_WIDTH+l].valid = retiring && load_tail_q[8][l].extract_valid;
      release_expected[COMMIT_WIDTH+l].tag = load_tail_q[8][l].extract_tag;
      bypass_retire_expected[l].valid = retiring && !load_tail_q[8][l].split_high &&
                                        load_tail_q[8][l].outcome == OBL_OUTCOME_DIRECT;
      bypass_retire_expected[l].tag = load_tail_q[8][l].dest_tag;
    end
  end

  // Training requests and bypass retires against the retire mask and flush
  always_comb begin
    misspec_trained = 1'b0;
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      obl_slot_t pos;
      logic      flush_here;
      pos = load_tail_q[8][l].pos;
      flush_here = lsu_core_flush_c8.valid &&
                   lsu_core_flush_c8.rob_id == group_rob_q[8] + ROB_ID_W'(pos);
      train_valid[l] = cmt_pred_train_c8[l].valid;
      bypass_retire_valid[l] = cmt_ren_bypass_retire_c8[l].valid;
      train_allowed[l] = load_valid_q[8][l] && load_tail_q[8][l].trainable &&
                         !load_tail_q[8][l].fault &&
                         (lsu_rob_retire_c8.valid[pos] ||
                          (flush_here && lsu_core_flush_c8.cause == OBL_FLUSH_MISSPEC));
      bypass_retire_allowed[l] = load_valid_q[8][l] && lsu_rob_retire_c8.valid[pos] &&
                                 load_tail_q[8][l].outcome == OBL_OUTCOME_DIRECT &&
                                 cmt_ren_bypass_retire_c8[l].tag == load_tail_q[8][l].dest_tag;
      misspec_trained = misspec_trained || (train_valid[l] && flush_here);
    end
  end

  // Retire count and position of the flushing op
  assign retire_mask = lsu_rob_retire_c8.valid;

  // Stores written at C7 count once per op, so the high half of a split store
  // and the SVW-only write of SC and AMO are counted by the gate, not the SB.
  always_comb begin
    retire_count = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) retire_count = retire_count + 4'(retire_mask[i]);
    write_count = '0;
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      write_count = write_count + 2'(store_write_c7[s] && !store_tail_q[7][s].split_high);
    end
  end

  always_comb begin
    retire_younger = 1'b0;
    if (lsu_core_flush_c8.valid && retire_count != 0) begin
      retire_younger = retire_count >= 4'(COMMIT_WIDTH) ||
                       group_rob_q[8] + ROB_ID_W'(retire_count[2:0]) != lsu_core_flush_c8.rob_id ||
                       !obl_rob_older(lsu_rob_retire_c8.rob_id, lsu_core_flush_c8.rob_id);
    end
  end

  // C7 flush requests, recomputed from the stage contents
  always_comb begin
    logic seen;
    request_c7 = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      request_c7[i] = slot_valid_q[7][i] && slot_q[7][i].exc_valid;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      if (load_valid_q[7][l] && (load_tail_q[7][l].fault ||
                                 (verdict_c7[l].valid &&
                                  (verdict_c7[l].mismatch || verdict_c7[l].l1_miss)))) begin
        request_c7[load_tail_q[7][l].pos] = 1'b1;
      end
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      if (store_valid_q[7][s] && store_tail_q[7][s].fault) begin
        request_c7[store_tail_q[7][s].pos] = 1'b1;
      end
    end
    seen = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      seen = seen || request_c7[i];
      older_request_c7[i] = seen;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      write_blocked[s] = older_request_c7[store_tail_q[7][s].pos];
    end
  end

  // Every load that leaves C7 without a fault has a verdict
  always_comb begin
    verdict_missing = 1'b0;
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      verdict_missing = verdict_missing ||
                        (load_valid_q[7][l] && !load_tail_q[7][l].fault &&
                         !verdict_c7[l].valid && slot_valid_q[7][0] &&
                         !irq_take_c7 && !ver_cmt_hold && !lsu_core_flush_c8.valid);
    end
  end

  // Stores written at C7 and their retire one stage later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (!ver_cmt_hold) begin
      written_q <= write_count;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  retire_contiguous :
  assert property ((retire_mask & (retire_mask + 1'b1)) == '0);

  flush_single_cycle :
  assert property (lsu_core_flush_c8.valid |=> !lsu_core_flush_c8.valid);

  // Retire mask registered at C7
  early_mask_matches_retire :
  assert property (!ver_cmt_hold |-> early_retire_mask_q == lsu_rob_retire_c8.valid);

  early_release_matches_retire :
  assert property (cmt_ren_release_c8 == release_expected);

  early_bypass_retire_matches_retire :
  assert property (cmt_ren_bypass_retire_c8 == bypass_retire_expected);

  flush_copies_match :
  assert property (lsu_core_flush_c8 == cmt_all_flush_c8);

  flush_no_younger_retire :
  assert property (!retire_younger);

  interrupt_needs_request :
  assert property (irq_take_c7 |-> core_lsu_irq);

  interrupt_retires_nothing :
  assert property (lsu_core_flush_c8.valid && lsu_core_flush_c8.cause == OBL_FLUSH_INTERRUPT
                   |-> retire_mask == '0);

  write_not_with_c8_flush :
  assert property (|store_write_c7 |-> !lsu_core_flush_c8.valid && !irq_take_c7);

  write_not_behind_c7_request_0 :
  assert property (store_write_c7[0] |-> store_valid_q[7][0] && !write_blocked[0]);

  write_not_behind_c7_request_1 :
  assert property (store_write_c7[1] |-> store_valid_q[7][1] && !write_blocked[1]);

  sb_write_is_gated_0 :
  assert property (cmt_sb_write_c7[0].valid |-> store_write_c7[0] && !store_tail_q[7][0].atomic);

  sb_write_is_gated_1 :
  assert property (cmt_sb_write_c7[1].valid |-> store_write_c7[1] && !store_tail_q[7][1].atomic);

  svw_write_is_gated_0 :
  assert property (cmt_svw_write_c7[0].valid |-> store_write_c7[0]);

  svw_write_is_gated_1 :
  assert property (cmt_svw_write_c7[1].valid |-> store_write_c7[1]);

  // Split halves travel together on lanes 0 and 1
  split_store_pairs :
  assert property (store_valid_q[7][0] && store_tail_q[7][0].split
                   |-> store_valid_q[7][1] && store_tail_q[7][1].split_high &&
                       store_tail_q[7][1].ssn == store_tail_q[7][0].ssn);

  split_load_pairs :
  assert property (load_valid_q[8][0] && load_tail_q[8][0].split
                   |-> load_valid_q[8][1] && load_tail_q[8][1].split_high &&
                       load_tail_q[8][1].pos == load_tail_q[8][0].pos);

  split_writes_together :
  assert property (store_valid_q[7][0] && store_tail_q[7][0].split
                   |-> store_write_c7[0] == store_write_c7[1]);

  // A cut group keeps C1 closed
  cut_admits_nothing :
  assert property (cut_c2 |-> lsu_rob_commit_count_c1 == '0);

  // LR, SC, AMO, split loads and deferred loads on the commit port
  atomic_port_free :
  assert property (port_request_c4 |-> !ver_cmt_l1_req_c5.valid);

  atomic_oldest_and_drained :
  assert property (port_request_c4 |-> back_empty && sb_empty && slot_valid_q[4][0] &&
                   (slot_valid_q[4] == COMMIT_WIDTH'(1) &&
                    (slot_q[4][0].atomic || slot_q[4][0].deferred) ||
                    load_valid_q[4][0] && load_mid_q[4][0].split && load_mid_q[4][0].dest_valid &&
                    load_mid_q[4][0].pos == '0));

  atomic_port_request :
  assert property (port_request_c4 |-> lsu_l1_commit_req_c5.valid &&
                   (lsu_l1_commit_req_c5.op != OBL_L1_OP_READ) == slot_q[4][0].atomic);

  split_load_first :
  assert property (load_valid_q[4][0] && load_mid_q[4][0].split && load_mid_q[4][0].dest_valid
                   |-> load_mid_q[4][0].pos == '0);

  verify_port_passes :
  assert property (!port_request_c4 |-> lsu_l1_commit_req_c5 == ver_cmt_l1_req_c5);

  commit_write_after_request :
  assert property (lsu_prf_commit_write.valid |-> $past(port_request_c4, 2));

  atomic_never_interrupted :
  assert property (irq_take_c7 |-> !slot_q[7][0].atomic && !slot_q[7][0].deferred);

  // Loads performed at commit
  deferred_enters_alone :
  assert property (admitted_deferred |-> lsu_rob_commit_count_c1 == COMMIT_COUNT_W'(1));

  deferred_blocks_entry :
  assert property (deferred_in_flight |-> lsu_rob_commit_count_c1 == '0);

  deferred_serial :
  assert property (slot_valid_q[2][0] && slot_q[2][0].deferred
                   |-> serial_q[2] && slot_valid_q[2] == COMMIT_WIDTH'(1));

  deferred_port_read :
  assert property (port_request_c4 && deferred_c4
                   |-> lsu_l1_commit_req_c5.valid && lsu_l1_commit_req_c5.op == OBL_L1_OP_READ &&
                       lsu_l1_commit_req_c5.size == OBL_SIZE_D &&
                       lsu_l1_commit_req_c5.paddr[GRANULE_OFFSET_W-1:0] == '0 &&
                       lsu_l1_commit_req_c5.wdata == '0 &&
                       lsu_l1_commit_req_c5.amo_op == obl_amo_op_e'('0));

  // Only a granule that missed is read again
  port_kept_not_read :
  assert property (port_request_c4 && lsu_l1_commit_req_c5.op == OBL_L1_OP_READ |-> !read_of_kept);

  port_two_hits_at_most :
  assert property (port_read_q && l1_lsu_commit_resp_c6.hit |-> !kept_valid_q[1]);

  deferred_no_dest_silent :
  assert property (deferred_c4 && !load_mid_q[4][0].dest_valid |-> !port_request_c4);

  deferred_write_to_dest :
  assert property (deferred_write |-> load_mid_q[4][0].dest_valid && !deferred_written_q &&
                   lsu_prf_commit_write.tag == load_mid_q[4][0].dest_tag);

  deferred_retires_written :
  assert property (deferred_retire && slot_q[8][0].dest_valid
                   |-> deferred_written_q && deferred_tag_q == load_tail_q[8][0].dest_tag);

  deferred_never_compared :
  assert property (lsu_core_flush_c8.valid && slot_valid_q[8][0] && slot_q[8][0].deferred &&
                   lsu_core_flush_c8.rob_id == group_rob_q[8]
                   |-> !(lsu_core_flush_c8.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC,
                                                         OBL_FLUSH_TLB_MISS}));

  // SSN wrap hold
  store_hold_admits_no_store :
  assert property (svw_cmt_store_hold |-> !admitted_store);

  store_retire_matches_writes :
  assert property (!ver_cmt_hold |-> cmt_all_store_retire_c8 == written_q);

  hold_freezes_stages :
  assert property (ver_cmt_hold |=> $stable(
      slot_state
  ) && $stable(
      slot_valid_state
  ) && $stable(
      lane_valid_state
  ) && $stable(
      front_state
  ) && $stable(
      back_state
  ) && $stable(
      irq_c8_q
  ) && $stable(
      train_c8_q
  ));

  hold_quiet :
  assert property (ver_cmt_hold |-> lsu_rob_commit_count_c1 == '0 && retire_mask == '0 &&
                   !lsu_core_flush_c8.valid && write_count == '0 && !cmt_sb_fence &&
                   release_valid == '0 && train_valid == '0 && bypass_retire_valid == '0);

  rob_ids_consecutive :
  assert property (!rob_ids_apart);

  flush_admits_nothing :
  assert property (lsu_core_flush_c8.valid |-> lsu_rob_commit_count_c1 == '0);

  serial_alone :
  assert property (serial_q[2] |-> slot_valid_q[2] == COMMIT_WIDTH'(1));

  count_within_presented :
  assert property (lsu_rob_commit_count_c1 == '0 ||
                   rob_lsu_commit_c1[lsu_rob_commit_count_c1 - 1'b1].valid);

  store_room :
  assert property (store_lanes_ahead <= sb_cmt_free_count);

  verdict_present :
  assert property (!verdict_missing);

  train_only_at_retire_or_misspec :
  assert property ((train_valid & ~train_allowed) == '0);

  train_on_misspec :
  assert property (lsu_core_flush_c8.valid && lsu_core_flush_c8.cause == OBL_FLUSH_MISSPEC
                   |-> misspec_trained);

  bypass_retire_only_direct :
  assert property ((bypass_retire_valid & ~bypass_retire_allowed) == '0);

endmodule

bind obl_commit_pipe obl_commit_pipe_chk u_commit_pipe_chk (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .rob_lsu_commit_c1       (rob_lsu_commit_c1),
    .lsu_rob_commit_count_c1 (lsu_rob_commit_count_c1),
    .lsu_rob_retire_c8       (lsu_rob_retire_c8),
    .lsu_core_flush_c8       (lsu_core_flush_c8),
    .cmt_all_flush_c8        (cmt_all_flush_c8),
    .cmt_ren_release_c8      (cmt_ren_release_c8),
    .cmt_ren_bypass_retire_c8(cmt_ren_bypass_retire_c8),
    .cmt_pred_train_c8       (cmt_pred_train_c8),
    .cmt_all_store_retire_c8 (cmt_all_store_retire_c8),
    .core_lsu_irq            (core_lsu_irq),
    .ver_cmt_hold            (ver_cmt_hold),
    .cmt_sb_write_c7         (cmt_sb_write_c7),
    .cmt_svw_write_c7        (cmt_svw_write_c7),
    .cmt_sb_fence            (cmt_sb_fence),
    .sb_cmt_free_count       (sb_cmt_free_count),
    .sb_empty                (sb_empty),
    .svw_cmt_store_hold      (svw_cmt_store_hold),
    .ver_cmt_l1_req_c5       (ver_cmt_l1_req_c5),
    .lsu_l1_commit_req_c5    (lsu_l1_commit_req_c5),
    .l1_lsu_commit_resp_c6   (l1_lsu_commit_resp_c6),
    .lsu_prf_commit_write    (lsu_prf_commit_write),
    .slot_valid_q            (slot_valid_q),
    .load_valid_q            (load_valid_q),
    .store_valid_q           (store_valid_q),
    .serial_q                (serial_q),
    .slot_q                  (slot_q),
    .group_rob_q             (group_rob_q),
    .load_c2_q               (load_c2_q),
    .load_mid_q              (load_mid_q),
    .load_tail_q             (load_tail_q),
    .store_c2_q              (store_c2_q),
    .store_mid_q             (store_mid_q),
    .store_tail_q            (store_tail_q),
    .store_c8_q              (store_c8_q),
    .verdict_c7              (verdict_c7),
    .train_c8_q              (train_c8_q),
    .irq_c8_q                (irq_c8_q),
    .irq_take_c7             (irq_take_c7),
    .store_lanes_ahead       (store_lanes_ahead),
    .store_write_c7          (store_write_c7),
    .cut_c2                  (cut_c2),
    .port_request_c4         (port_request_c4),
    .deferred_c4             (deferred_c4),
    .port_leave_c4           (port_leave_c4),
    .back_empty              (back_empty),
    .early_retire_mask_q     (u_release.retire_mask_q)
);
