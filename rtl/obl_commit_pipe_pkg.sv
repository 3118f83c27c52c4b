// Commit pipeline stage records and helpers

package obl_commit_pipe_pkg;

  import obl_pkg::*;

  // One op of a commit group, C2 to C8. The ROB presents ops with
  // consecutive ids, so an op's id is that of position 0 plus its position.
  // A deferred load has no out-of-order value and is performed at commit.
  typedef struct packed {
    obl_vaddr_t pc;
    logic       dest_valid;
    obl_preg_t  prev_tag;
    logic       exc_valid;
    logic       sb_fence;
    logic       serial_fence;
    logic       atomic;
    logic       deferred;
  } obl_cmt_slot_t;

  // Flush request of one lane, known from C4 on
  typedef struct packed {
    logic             fault;
    obl_flush_cause_e cause;
    obl_exc_cause_e   exc_cause;
  } obl_cmt_fault_t;

  // Load lane entering C2
  typedef struct packed {
    obl_slot_t                   pos;
    obl_rob_id_t                 rob_id;
    logic                        atomic;
    logic                        skip;
    obl_imm_t                    imm;
    obl_size_e                   size;
    logic                        is_unsigned;
    logic                        is_fp;
    logic                        dest_valid;
    obl_preg_t                   dest_tag;
    obl_history_t                history;
    obl_ssn_t                    ssn;
    obl_ssn_t                    ref_ssn;
    obl_evt_t                    ref_evt;
    obl_outcome_e                outcome;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] bypass_shift;
    logic                        extract_valid;
    obl_preg_t                   extract_tag;
  } obl_cmt_load_c2_t;

  // Store lane entering C2
  typedef struct packed {
    obl_slot_t   pos;
    obl_rob_id_t rob_id;
    logic        atomic;
    logic        skip;
    obl_imm_t    imm;
    obl_size_e   size;
    obl_ssn_t    ssn;
    logic        no_merge;
  } obl_cmt_store_c2_t;

  // Load lane in C3 and C4
  typedef struct packed {
    obl_slot_t                   pos;
    obl_rob_id_t                 rob_id;
    logic                        atomic;
    logic                        skip;
    obl_size_e                   size;
    logic                        is_unsigned;
    logic                        is_fp;
    logic                        dest_valid;
    obl_preg_t                   dest_tag;
    obl_history_t                history;
    obl_ssn_t                    ssn;
    obl_ssn_t                    ref_ssn;
    obl_evt_t                    ref_evt;
    obl_outcome_e                outcome;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] bypass_shift;
    logic                        extract_valid;
    obl_preg_t                   extract_tag;
    obl_vaddr_t                  vaddr;
    logic [GRANULE_OFFSET_W-1:0] offset;
    obl_byte_mask_t              mask;
    logic                        misaligned;
    logic                        split;
    logic                        split_high;
    obl_data_t                   value;
  } obl_cmt_load_c3_t;

  // Store lane in C3 and C4
  typedef struct packed {
    obl_slot_t      pos;
    obl_rob_id_t    rob_id;
    logic           atomic;
    logic           skip;
    obl_vaddr_t     vaddr;
    obl_byte_mask_t mask;
    logic           misaligned;
    logic           split;
    logic           split_high;
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic           no_merge;
  } obl_cmt_store_c3_t;

  // Load lane in C5 to C8. A trainable load is a plain load (not LR) with a
  // destination, because only those get a value check. The high half of a
  // split load is not trainable and carries no extract source, and a split
  // load brings its own compare result (mismatch) from C4.
  typedef struct packed {
    obl_slot_t    pos;
    logic         fault;
    logic         split;
    logic         split_high;
    logic         mismatch;
    logic         extract_valid;
    obl_preg_t    extract_tag;
    logic         trainable;
    obl_outcome_e outcome;
    obl_preg_t    dest_tag;
    obl_history_t history;
    obl_ssn_t     ssn;
  } obl_cmt_load_c5_t;

  // Store lane in C5 to C7. SC and AMO (atomic) have performed at L1 and never
  // enter the store buffer, and a failed SC writes nothing at all.
  typedef struct packed {
    obl_slot_t      pos;
    obl_rob_id_t    rob_id;
    logic           fault;
    logic           split;
    logic           split_high;
    logic           atomic;
    logic           sc_failed;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic           no_merge;
  } obl_cmt_store_c5_t;

  // Store lane in C8
  typedef struct packed {
    obl_slot_t pos;
    logic      fault;
    logic      split_high;
  } obl_cmt_store_c8_t;

  // Exception or lane fault of the oldest op that has one, C5 to C8. An
  // exception or DTLB miss flush always comes from this op.
  typedef struct packed {
    obl_flush_cause_e cause;
    obl_exc_cause_e   exc_cause;
    obl_vaddr_t       tval;
  } obl_cmt_first_fault_t;

  // Training decision of a load lane, made at C7. C8 adds the PC and history
  // from its own stage records.
  typedef struct packed {
    logic      valid;
    logic      dependence;
    obl_dist_t distance;
    logic      bypassed;
    logic      bypass_correct;
  } obl_cmt_train_t;

  // LR, SC, AMO or deferred load, kept from C1 until it has performed. A
  // serializing op is alone in the pipeline, so one record is enough.
  typedef struct packed {
    obl_kind_e   kind;
    obl_amo_op_e amo_op;
    obl_size_e   size;
    logic        dest_valid;
    obl_preg_t   dest_tag;
  } obl_cmt_atomic_t;

  // Largest store distance a table entry holds
  localparam int unsigned TRAIN_DISTANCE_MAX = (1 << DIST_W) - 1;

  // Bits of the FENCE predecessor and successor sets, as in the instruction
  localparam int unsigned FENCE_W = 0;
  localparam int unsigned FENCE_R = 1;
  localparam int unsigned FENCE_O = 2;
  localparam int unsigned FENCE_I = 3;

  // Store lane as verify and the SVW see it. A failed SC is not shown.
  // Position, fault cause and address stay in the commit pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic obl_cmt_store_t obl_cmt_store_view(logic valid, obl_cmt_store_c5_t lane);
    obl_cmt_store_t view;
    view.valid    = valid && !lane.fault && !lane.sc_failed;
    view.rob_id   = lane.rob_id;
    view.granule  = lane.granule;
    view.mask     = lane.mask;
    view.data     = lane.data;
    view.ssn      = lane.ssn;
    view.split    = lane.split;
    view.no_merge = lane.no_merge;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Store data moved onto the byte lanes of its two granules, other bytes
  // zero. The upper half only holds bytes of a split store.
  function automatic logic [2*XLEN-1:0] obl_cmt_align_data(
      obl_data_t data, logic [GRANULE_OFFSET_W-1:0] offset, obl_byte_mask_t mask,
      obl_byte_mask_t mask_high);
    logic [2*XLEN-1:0] shifted;
    shifted = {{XLEN{1'b0}}, data} << {offset, 3'b000};
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (!mask[b]) shifted[8*b+:8] = 8'h00;
      if (!mask_high[b]) shifted[XLEN+8*b+:8] = 8'h00;
    end
    return shifted;
  endfunction

  // Fault of a split access from its two halves. A DTLB miss of either half
  // comes first, then a page fault, then an access fault, and the low half
  // wins a tie.
  function automatic logic obl_cmt_high_fault_first(obl_cmt_fault_t low, obl_cmt_fault_t high);
    logic [1:0] rank_low;
    logic [1:0] rank_high;
    rank_low  = low.cause == OBL_FLUSH_TLB_MISS ? 2'd0 :
                (low.exc_cause inside {OBL_EXC_LOAD_PAGE, OBL_EXC_STORE_PAGE} ? 2'd1 : 2'd2);
    rank_high = high.cause == OBL_FLUSH_TLB_MISS ? 2'd0 :
                (high.exc_cause inside {OBL_EXC_LOAD_PAGE, OBL_EXC_STORE_PAGE} ? 2'd1 : 2'd2);
    return high.fault && (!low.fault || rank_high < rank_low);
  endfunction

  // Lane flush request from alignment, translation and op kind. The order is
  // the RISC-V exception priority: misaligned, page fault, access fault.
  function automatic obl_cmt_fault_t obl_cmt_fault_decode(logic is_store, logic skip,
                                                          logic misaligned, logic hit,
                                                          logic page_fault, logic access_fault);
    obl_cmt_fault_t result;
    result           = '0;
    result.cause     = OBL_FLUSH_EXCEPTION;
    result.exc_cause = is_store ? OBL_EXC_STORE_ACCESS : OBL_EXC_LOAD_ACCESS;
    if (skip) begin
      result.fault = 1'b1;
    end else if (misaligned) begin
      result.fault     = 1'b1;
      result.exc_cause = is_store ? OBL_EXC_STORE_MISALIGNED : OBL_EXC_LOAD_MISALIGNED;
    end else if (!hit) begin
      result.fault = 1'b1;
      result.cause = OBL_FLUSH_TLB_MISS;
    end else if (page_fault) begin
      result.fault     = 1'b1;
      result.exc_cause = is_store ? OBL_EXC_STORE_PAGE : OBL_EXC_LOAD_PAGE;
    end else if (access_fault) begin
      result.fault = 1'b1;
    end
    return result;
  endfunction

  // Flush requests of one stage, by slot. A load lane asks for a flush on a
  // lane fault, its own compare mismatch or a verify verdict (verdict_flush),
  // and a store lane on a lane fault.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [COMMIT_WIDTH-1:0] obl_cmt_flush_requests(
      logic [COMMIT_WIDTH-1:0] slot_valid, obl_cmt_slot_t [COMMIT_WIDTH-1:0] slot,
      logic [COMMIT_LOAD_LANES-1:0] load_valid, obl_cmt_load_c5_t [COMMIT_LOAD_LANES-1:0] load,
      logic [COMMIT_LOAD_LANES-1:0] verdict_flush, logic [COMMIT_STORE_LANES-1:0] store_valid,
      obl_slot_t [COMMIT_STORE_LANES-1:0] store_pos, logic [COMMIT_STORE_LANES-1:0] store_fault);
    logic [COMMIT_WIDTH-1:0] request;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      request[i] = slot_valid[i] && slot[i].exc_valid;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      if (load_valid[l] && (load[l].fault || load[l].mismatch || verdict_flush[l])) begin
        request[load[l].pos] = 1'b1;
      end
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      if (store_valid[s] && store_fault[s]) request[store_pos[s]] = 1'b1;
    end
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Retire mask of a stage, every valid op older than the first request, none
  // when an interrupt is taken (stop)
  function automatic logic [COMMIT_WIDTH-1:0] obl_cmt_retire_mask(
      logic [COMMIT_WIDTH-1:0] slot_valid, logic [COMMIT_WIDTH-1:0] request, logic stop);
    logic [COMMIT_WIDTH-1:0] mask;
    logic                    seen;
    seen = stop;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      mask[i] = slot_valid[i] && !request[i] && !seen;
      seen    = seen || request[i];
    end
    return mask;
  endfunction

endpackage
