// Commit pipeline stage records and helpers

package obl_commit_pipe_pkg;

  import obl_pkg::*;

  // One op of a commit group, C2 to C8
  typedef struct packed {
    obl_rob_id_t    rob_id;
    obl_vaddr_t     pc;
    logic           dest_valid;
    obl_preg_t      prev_tag;
    logic           exc_valid;
    obl_exc_cause_e exc_cause;
    logic           sb_fence;
    logic           serial_fence;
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
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic           no_merge;
  } obl_cmt_store_c3_t;

  // Load lane in C5 to C8. A trainable load is a plain load (not LR) with a
  // destination, because only those get a value check from verify.
  typedef struct packed {
    obl_slot_t      pos;
    obl_cmt_fault_t fault;
    obl_vaddr_t     vaddr;
    logic           extract_valid;
    obl_preg_t      extract_tag;
    logic           trainable;
    obl_outcome_e   outcome;
    obl_preg_t      dest_tag;
    obl_history_t   history;
    obl_ssn_t       ssn;
  } obl_cmt_load_c5_t;

  // Store lane in C5 to C7
  typedef struct packed {
    obl_slot_t      pos;
    obl_rob_id_t    rob_id;
    obl_cmt_fault_t fault;
    obl_vaddr_t     vaddr;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic           no_merge;
  } obl_cmt_store_c5_t;

  // Store lane in C8
  typedef struct packed {
    obl_slot_t      pos;
    obl_cmt_fault_t fault;
    obl_vaddr_t     vaddr;
  } obl_cmt_store_c8_t;

  // Largest store distance a table entry holds
  localparam int unsigned TRAIN_DISTANCE_MAX = (1 << DIST_W) - 1;

  // Bits of the FENCE predecessor and successor sets, as in the instruction
  localparam int unsigned FENCE_W = 0;
  localparam int unsigned FENCE_R = 1;
  localparam int unsigned FENCE_O = 2;
  localparam int unsigned FENCE_I = 3;

  // Store lane as verify and the store buffer see it. Split halves are not
  // built, so split is always clear. Position, fault cause and address stay
  // in the commit pipeline.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic obl_cmt_store_t obl_cmt_store_view(logic valid, obl_cmt_store_c5_t lane);
    obl_cmt_store_t view;
    view.valid    = valid && !lane.fault.fault;
    view.rob_id   = lane.rob_id;
    view.granule  = lane.granule;
    view.mask     = lane.mask;
    view.data     = lane.data;
    view.ssn      = lane.ssn;
    view.split    = 1'b0;
    view.no_merge = lane.no_merge;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Store data moved onto its granule byte lanes, other bytes zero
  function automatic obl_data_t obl_cmt_align_data(
      obl_data_t data, logic [GRANULE_OFFSET_W-1:0] offset, obl_byte_mask_t mask);
    obl_data_t shifted;
    shifted = data << {offset, 3'b000};
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (!mask[b]) shifted[8*b+:8] = 8'h00;
    end
    return shifted;
  endfunction

  // Lane flush request from alignment, translation and op kind. The order is
  // the RISC-V exception priority: misaligned, page fault, access fault.
  function automatic obl_cmt_fault_t obl_cmt_fault_decode(logic is_store, logic skip,
                                                          logic misaligned, logic atomic, logic hit,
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
    end else if (access_fault || atomic) begin
      // LR, SC and AMO have no commit-port sequence yet, so they trap as an
      // access fault instead of performing.
      result.fault = 1'b1;
    end
    return result;
  endfunction

endpackage
