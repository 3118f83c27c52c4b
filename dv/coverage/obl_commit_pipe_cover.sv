// Cover points of the commit pipeline: flush causes, atomics, split accesses,
// deferred loads, commit-port re-reads

module obl_commit_pipe_cover
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input obl_flush_t                                   cmt_all_flush_c8,
    input obl_l1_commit_req_t                           lsu_l1_commit_req_c5,
    input obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6,
    input logic                [ COMMIT_LOAD_LANES-1:0] load_split_c2,
    input obl_vaddr_t          [ COMMIT_LOAD_LANES-1:0] load_vaddr_c2,
    input logic                [COMMIT_STORE_LANES-1:0] store_split_c2,
    input obl_vaddr_t          [COMMIT_STORE_LANES-1:0] store_vaddr_c2,
    input logic                                         deferred_c4,
    input logic                                         deferred_split_c4,
    input logic                                         port_request_c4,
    input logic                                         port_answered_c4,
    input logic                                         port_round_c4,
    input logic                                         port_round_high_c4,
    input logic                                         port_two_granules_c4,
    input logic                [                   1:0] port_hit_c4,
    input logic                                         port_silent_done_c4,
    input logic                [      COMMIT_WIDTH-1:0] slot_valid_c8,
    input obl_cmt_slot_t       [      COMMIT_WIDTH-1:0] slot_c8
);

  typedef enum logic [1:0] {
    CROSS_GRANULE = 2'd0,
    CROSS_LINE    = 2'd1,
    CROSS_PAGE    = 2'd2
  } crossing_e;

  covergroup obl_flush_cause_cg with function sample (obl_flush_cause_e cause);
    cp_cause: coverpoint cause {
      bins misspec = {OBL_FLUSH_MISSPEC};
      bins reexec = {OBL_FLUSH_REEXEC};
      bins exception = {OBL_FLUSH_EXCEPTION};
      bins interrupt = {OBL_FLUSH_INTERRUPT};
      bins tlb_miss = {OBL_FLUSH_TLB_MISS};
    }
  endgroup

  covergroup obl_reservation_cg with function sample (obl_l1_op_e op, logic sc_fail);
    cp_op: coverpoint {
      op, sc_fail
    } {
      bins lr = {{OBL_L1_OP_LR, 1'b0}};
      bins sc_success = {{OBL_L1_OP_SC, 1'b0}};
      bins sc_failure = {{OBL_L1_OP_SC, 1'b1}};
    }
  endgroup

  covergroup obl_amo_cg with function sample (obl_amo_op_e amo_op, obl_size_e size);
    cp_op_size: coverpoint {
      amo_op, size
    } {
      bins swap_w = {{OBL_AMO_SWAP, OBL_SIZE_W}};
      bins swap_d = {{OBL_AMO_SWAP, OBL_SIZE_D}};
      bins add_w = {{OBL_AMO_ADD, OBL_SIZE_W}};
      bins add_d = {{OBL_AMO_ADD, OBL_SIZE_D}};
      bins xor_w = {{OBL_AMO_XOR, OBL_SIZE_W}};
      bins xor_d = {{OBL_AMO_XOR, OBL_SIZE_D}};
      bins and_w = {{OBL_AMO_AND, OBL_SIZE_W}};
      bins and_d = {{OBL_AMO_AND, OBL_SIZE_D}};
      bins or_w = {{OBL_AMO_OR, OBL_SIZE_W}};
      bins or_d = {{OBL_AMO_OR, OBL_SIZE_D}};
      bins min_w = {{OBL_AMO_MIN, OBL_SIZE_W}};
      bins min_d = {{OBL_AMO_MIN, OBL_SIZE_D}};
      bins max_w = {{OBL_AMO_MAX, OBL_SIZE_W}};
      bins max_d = {{OBL_AMO_MAX, OBL_SIZE_D}};
      bins minu_w = {{OBL_AMO_MINU, OBL_SIZE_W}};
      bins minu_d = {{OBL_AMO_MINU, OBL_SIZE_D}};
      bins maxu_w = {{OBL_AMO_MAXU, OBL_SIZE_W}};
      bins maxu_d = {{OBL_AMO_MAXU, OBL_SIZE_D}};
    }
  endgroup

  covergroup obl_split_cg with function sample (logic store, crossing_e crossing);
    cp_kind: coverpoint {
      store, crossing
    } {
      bins load_granule = {{1'b0, CROSS_GRANULE}};
      bins load_line = {{1'b0, CROSS_LINE}};
      bins load_page = {{1'b0, CROSS_PAGE}};
      bins store_granule = {{1'b1, CROSS_GRANULE}};
      bins store_line = {{1'b1, CROSS_LINE}};
      bins store_page = {{1'b1, CROSS_PAGE}};
    }
  endgroup

  typedef enum logic [1:0] {
    DEFERRED_SINGLE = 2'd0,
    DEFERRED_SPLIT  = 2'd1,
    DEFERRED_FAULT  = 2'd2,
    DEFERRED_RETRY  = 2'd3
  } deferred_e;

  covergroup obl_deferred_cg with function sample (deferred_e kind);
    cp_kind: coverpoint kind {
      bins single_performed = {DEFERRED_SINGLE};
      bins split_performed = {DEFERRED_SPLIT};
      bins commit_fault = {DEFERRED_FAULT};
      bins miss_retry = {DEFERRED_RETRY};
    }
  endgroup

  // Rounds that read again only the granule that missed, and deferred loads
  // without a destination that finish without a read
  typedef enum logic [2:0] {
    REREAD_SPLIT_LOW     = 3'd0,
    REREAD_SPLIT_HIGH    = 3'd1,
    REREAD_DEFERRED_LOW  = 3'd2,
    REREAD_DEFERRED_HIGH = 3'd3,
    DEFERRED_SILENT      = 3'd4
  } port_case_e;

  covergroup obl_port_case_cg with function sample (port_case_e kind);
    cp_kind: coverpoint kind {
      bins split_low_only = {REREAD_SPLIT_LOW};
      bins split_high_only = {REREAD_SPLIT_HIGH};
      bins deferred_low_only = {REREAD_DEFERRED_LOW};
      bins deferred_high_only = {REREAD_DEFERRED_HIGH};
      bins deferred_no_read = {DEFERRED_SILENT};
    }
  endgroup

  obl_flush_cause_cg flush_cause = new;
  obl_reservation_cg reservation = new;
  obl_amo_cg amo = new;
  obl_split_cg split = new;
  obl_deferred_cg deferred = new;
  obl_port_case_cg port_case = new;

  // The granule index of the low half tells which boundary an access crosses
  function automatic crossing_e crossing(obl_vaddr_t vaddr);
    if (&vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W]) return CROSS_PAGE;
    if (&vaddr[LINE_OFFSET_W-1:GRANULE_OFFSET_W]) return CROSS_LINE;
    return CROSS_GRANULE;
  endfunction

  // An LR, SC or AMO counts once, in the cycle after the request that hit
  obl_l1_commit_req_t request_c6_q;
  logic               port_request_c6_q;

  always @(posedge clk_i) begin
    request_c6_q      <= lsu_l1_commit_req_c5;
    port_request_c6_q <= port_request_c4;
    if (rst_ni) begin
      // A deferred load counts once when its last answer hit, and a commit
      // fault when it is flushed with a translation fault of its own lookup
      if (deferred_c4 && port_answered_c4) begin
        deferred.sample(deferred_split_c4 ? DEFERRED_SPLIT : DEFERRED_SINGLE);
      end
      if (deferred_c4 && port_request_c6_q && l1_lsu_commit_resp_c6.valid &&
          !l1_lsu_commit_resp_c6.hit) begin
        deferred.sample(DEFERRED_RETRY);
      end
      if (cmt_all_flush_c8.valid && slot_valid_c8[0] && slot_c8[0].deferred &&
          !slot_c8[0].exc_valid && cmt_all_flush_c8.cause == OBL_FLUSH_EXCEPTION) begin
        deferred.sample(DEFERRED_FAULT);
      end

      if (port_round_c4 && port_two_granules_c4 && port_round_high_c4) begin
        port_case.sample(deferred_c4 ? REREAD_DEFERRED_HIGH : REREAD_SPLIT_HIGH);
      end
      if (port_round_c4 && port_two_granules_c4 && !port_round_high_c4 && port_hit_c4[1]) begin
        port_case.sample(deferred_c4 ? REREAD_DEFERRED_LOW : REREAD_SPLIT_LOW);
      end
      if (port_silent_done_c4) port_case.sample(DEFERRED_SILENT);

      if (cmt_all_flush_c8.valid) flush_cause.sample(cmt_all_flush_c8.cause);

      if (request_c6_q.valid && l1_lsu_commit_resp_c6.valid && l1_lsu_commit_resp_c6.hit) begin
        if (request_c6_q.op == OBL_L1_OP_AMO) amo.sample(request_c6_q.amo_op, request_c6_q.size);
        else if (request_c6_q.op != OBL_L1_OP_READ) begin
          reservation.sample(request_c6_q.op, l1_lsu_commit_resp_c6.sc_fail);
        end
      end

      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        if (load_split_c2[l]) split.sample(1'b0, crossing(load_vaddr_c2[l]));
      end
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        if (store_split_c2[s]) split.sample(1'b1, crossing(store_vaddr_c2[s]));
      end
    end
  end

endmodule

bind obl_commit_pipe obl_commit_pipe_cover u_commit_pipe_cover (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cmt_all_flush_c8     (cmt_all_flush_c8),
    .lsu_l1_commit_req_c5 (lsu_l1_commit_req_c5),
    .l1_lsu_commit_resp_c6(l1_lsu_commit_resp_c6),
    .load_split_c2        (u_split.load_split),
    .load_vaddr_c2        (u_split.load_vaddr),
    .store_split_c2       (u_split.store_split),
    .store_vaddr_c2       (u_split.store_vaddr),
    .deferred_c4          (deferred_c4),
    .deferred_split_c4    (deferred_split_c4),
    .port_request_c4      (port_request_c4),
    .port_answered_c4     (u_port.answered),
    .port_round_c4        (u_port.request_first),
    .port_round_high_c4   (u_port.first_high),
    .port_two_granules_c4 (u_port.both_granules),
    .port_hit_c4          (u_port.hit_q),
    .port_silent_done_c4  (u_port.ready && u_port.silent),
    .slot_valid_c8        (slot_valid_q[8]),
    .slot_c8              (slot_q[8])
);
