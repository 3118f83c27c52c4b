// Cover points of the commit pipeline: flush causes, atomics, split accesses

module obl_commit_pipe_cover
  import obl_pkg::*;
(
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input obl_flush_t                                  cmt_all_flush_c8,
    input obl_l1_commit_req_t                          lsu_l1_commit_req_c5,
    input obl_l1_commit_resp_t                         l1_lsu_commit_resp_c6,
    input logic                [ COMMIT_LOAD_LANES-1:0] load_split_c2,
    input obl_vaddr_t          [ COMMIT_LOAD_LANES-1:0] load_vaddr_c2,
    input logic                [COMMIT_STORE_LANES-1:0] store_split_c2,
    input obl_vaddr_t          [COMMIT_STORE_LANES-1:0] store_vaddr_c2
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
    cp_op: coverpoint {op, sc_fail} {
      bins lr = {{OBL_L1_OP_LR, 1'b0}};
      bins sc_success = {{OBL_L1_OP_SC, 1'b0}};
      bins sc_failure = {{OBL_L1_OP_SC, 1'b1}};
    }
  endgroup

  covergroup obl_amo_cg with function sample (obl_amo_op_e amo_op, obl_size_e size);
    cp_op_size: coverpoint {amo_op, size} {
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
    cp_kind: coverpoint {store, crossing} {
      bins load_granule = {{1'b0, CROSS_GRANULE}};
      bins load_line = {{1'b0, CROSS_LINE}};
      bins load_page = {{1'b0, CROSS_PAGE}};
      bins store_granule = {{1'b1, CROSS_GRANULE}};
      bins store_line = {{1'b1, CROSS_LINE}};
      bins store_page = {{1'b1, CROSS_PAGE}};
    }
  endgroup

  obl_flush_cause_cg flush_cause = new;
  obl_reservation_cg reservation = new;
  obl_amo_cg amo = new;
  obl_split_cg split = new;

  // The granule index of the low half tells which boundary an access crosses
  function automatic crossing_e crossing(obl_vaddr_t vaddr);
    if (&vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W]) return CROSS_PAGE;
    if (&vaddr[LINE_OFFSET_W-1:GRANULE_OFFSET_W]) return CROSS_LINE;
    return CROSS_GRANULE;
  endfunction

  // An LR, SC or AMO counts once, in the cycle after the request that hit
  obl_l1_commit_req_t request_c6_q;

  always @(posedge clk_i) begin
    request_c6_q <= lsu_l1_commit_req_c5;
    if (rst_ni) begin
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
    .store_vaddr_c2       (u_split.store_vaddr)
);
