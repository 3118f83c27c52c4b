// Oberlin-LSU shared parameters, encodings and interface structs

package obl_pkg;

  // Core geometry
  localparam int unsigned XLEN = 64;
  localparam int unsigned VA_W = 64;
  localparam int unsigned PA_W = 56;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned VPN_W = VA_W - PAGE_OFFSET_W;
  localparam int unsigned PPN_W = PA_W - PAGE_OFFSET_W;
  localparam int unsigned GRANULE_BYTES = 8;
  localparam int unsigned GRANULE_OFFSET_W = 3;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned GRANULE_ADDR_W = PA_W - GRANULE_OFFSET_W;
  localparam int unsigned LINE_ADDR_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned IMM_W = 12;
  localparam int unsigned HISTORY_W = 16;

  // Widths of the rename group and the commit pipeline
  localparam int unsigned RENAME_WIDTH = 6;
  localparam int unsigned RENAME_LOADS = 3;
  localparam int unsigned RENAME_STORES = 2;
  localparam int unsigned SLOT_W = $clog2(RENAME_WIDTH);
  localparam int unsigned COMMIT_WIDTH = 6;
  localparam int unsigned COMMIT_LOAD_LANES = 2;
  localparam int unsigned COMMIT_STORE_LANES = 2;
  localparam int unsigned COMMIT_COUNT_W = $clog2(COMMIT_WIDTH + 1);
  localparam int unsigned LOAD_PIPES = 2;
  localparam int unsigned FREE_WIDTH = COMMIT_WIDTH + COMMIT_LOAD_LANES;
  localparam int unsigned COMMIT_READ_PORTS = 2 * (COMMIT_LOAD_LANES + COMMIT_STORE_LANES);
  localparam int unsigned COMMIT_TLB_PORTS = COMMIT_LOAD_LANES + COMMIT_STORE_LANES;

  // Window, registers, checkpoints
  localparam int unsigned ROB_ENTRIES = 256;
  localparam int unsigned ROB_INDEX_W = $clog2(ROB_ENTRIES);
  localparam int unsigned ROB_ID_W = ROB_INDEX_W + 1;
  localparam int unsigned PREG_COUNT = 384;
  localparam int unsigned PREG_W = $clog2(PREG_COUNT);
  localparam int unsigned CKPT_COUNT = 8;
  localparam int unsigned CKPT_W = $clog2(CKPT_COUNT);
  localparam int unsigned SHARE_COUNT_W = 3;
  localparam int unsigned SHARE_LIVE_MAX = 7;

  // Sequence numbers and ordering tables
  localparam int unsigned SSN_W = 16;
  localparam int unsigned EVT_W = 16;
  localparam int unsigned SRQ_ENTRIES = 96;
  localparam int unsigned SRQ_INDEX_W = $clog2(SRQ_ENTRIES);
  localparam int unsigned SB_ENTRIES = 16;
  localparam int unsigned SB_INDEX_W = $clog2(SB_ENTRIES);
  localparam int unsigned SSBF_ENTRIES = 1024;
  localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES);
  localparam int unsigned SSBF_BANKS = 8;
  localparam int unsigned SSBF_ROWS = SSBF_ENTRIES / SSBF_BANKS;
  localparam int unsigned SSBF_ROW_W = $clog2(SSBF_ROWS);
  localparam int unsigned SAL_ENTRIES = 128;
  localparam int unsigned SAL_INDEX_W = $clog2(SAL_ENTRIES);
  localparam int unsigned STAMP_SETS = 32;
  localparam int unsigned STAMP_SET_W = $clog2(STAMP_SETS);
  localparam int unsigned STAMP_WAYS = 4;
  localparam int unsigned STAMP_TAG_W = 10;
  localparam int unsigned SWEEP_PERIOD_W = 13;
  localparam int unsigned SWEEP_LIMIT_W = 12;
  localparam int unsigned DLB_ENTRIES = 8;

  // Bypass prediction results
  localparam int unsigned DIST_W = 7;
  localparam int unsigned CONF_W = 2;

  // Registers
  localparam int unsigned CSR_ADDR_W = 8;
  localparam int unsigned CSR_DATA_W = 64;

  typedef logic [XLEN-1:0] obl_data_t;
  typedef logic [VA_W-1:0] obl_vaddr_t;
  typedef logic [PA_W-1:0] obl_paddr_t;
  typedef logic [PPN_W-1:0] obl_ppn_t;
  typedef logic [VPN_W-1:0] obl_vpn_t;
  typedef logic [GRANULE_ADDR_W-1:0] obl_granule_t;
  typedef logic [LINE_ADDR_W-1:0] obl_line_t;
  typedef logic [GRANULE_BYTES-1:0] obl_byte_mask_t;
  typedef logic [ROB_ID_W-1:0] obl_rob_id_t;
  typedef logic [PREG_W-1:0] obl_preg_t;
  typedef logic [CKPT_W-1:0] obl_ckpt_t;
  typedef logic [SSN_W-1:0] obl_ssn_t;
  typedef logic [EVT_W-1:0] obl_evt_t;
  typedef logic [SRQ_INDEX_W-1:0] obl_srq_index_t;
  typedef logic [SLOT_W-1:0] obl_slot_t;
  typedef logic [DIST_W-1:0] obl_dist_t;
  typedef logic [CONF_W-1:0] obl_conf_t;
  typedef logic [HISTORY_W-1:0] obl_history_t;
  typedef logic [IMM_W-1:0] obl_imm_t;

  // Op kinds seen by the engine
  typedef enum logic [2:0] {
    OBL_KIND_OTHER = 3'd0,
    OBL_KIND_LOAD  = 3'd1,
    OBL_KIND_STORE = 3'd2,
    OBL_KIND_LR    = 3'd3,
    OBL_KIND_SC    = 3'd4,
    OBL_KIND_AMO   = 3'd5,
    OBL_KIND_FENCE = 3'd6
  } obl_kind_e;

  // Access size, log2 of bytes
  typedef enum logic [1:0] {
    OBL_SIZE_B = 2'd0,
    OBL_SIZE_H = 2'd1,
    OBL_SIZE_W = 2'd2,
    OBL_SIZE_D = 2'd3
  } obl_size_e;

  typedef enum logic [3:0] {
    OBL_AMO_SWAP = 4'd0,
    OBL_AMO_ADD  = 4'd1,
    OBL_AMO_XOR  = 4'd2,
    OBL_AMO_AND  = 4'd3,
    OBL_AMO_OR   = 4'd4,
    OBL_AMO_MIN  = 4'd5,
    OBL_AMO_MAX  = 4'd6,
    OBL_AMO_MINU = 4'd7,
    OBL_AMO_MAXU = 4'd8
  } obl_amo_op_e;

  // Load outcome chosen in RN2
  typedef enum logic [1:0] {
    OBL_OUTCOME_NORMAL  = 2'd0,
    OBL_OUTCOME_DELAYED = 2'd1,
    OBL_OUTCOME_DIRECT  = 2'd2,
    OBL_OUTCOME_EXTRACT = 2'd3
  } obl_outcome_e;

  // Exception causes (RISC-V mcause encodings)
  typedef enum logic [4:0] {
    OBL_EXC_LOAD_MISALIGNED  = 5'd4,
    OBL_EXC_LOAD_ACCESS      = 5'd5,
    OBL_EXC_STORE_MISALIGNED = 5'd6,
    OBL_EXC_STORE_ACCESS     = 5'd7,
    OBL_EXC_LOAD_PAGE        = 5'd13,
    OBL_EXC_STORE_PAGE       = 5'd15
  } obl_exc_cause_e;

  typedef enum logic [2:0] {
    OBL_FLUSH_MISSPEC   = 3'd0,
    OBL_FLUSH_REEXEC    = 3'd1,
    OBL_FLUSH_EXCEPTION = 3'd2,
    OBL_FLUSH_INTERRUPT = 3'd3,
    OBL_FLUSH_TLB_MISS  = 3'd4
  } obl_flush_cause_e;

  typedef enum logic [1:0] {
    OBL_REPLAY_L1_MISS  = 2'd0,
    OBL_REPLAY_TLB_MISS = 2'd1,
    OBL_REPLAY_DLB_FULL = 2'd2,
    OBL_REPLAY_PORT     = 2'd3
  } obl_replay_cause_e;

  typedef enum logic [1:0] {
    OBL_L1_OP_READ = 2'd0,
    OBL_L1_OP_LR   = 2'd1,
    OBL_L1_OP_SC   = 2'd2,
    OBL_L1_OP_AMO  = 2'd3
  } obl_l1_op_e;

  // Memory attributes of one op
  typedef struct packed {
    obl_kind_e   kind;
    obl_size_e   size;
    logic        is_unsigned;
    logic        is_fp;
    obl_amo_op_e amo_op;
    logic        aq;
    logic        rl;
    logic [3:0]  fence_pred;
    logic [3:0]  fence_succ;
    logic        fence_tso;
  } obl_mem_attr_t;

  // Rename group op, RN0 input
  typedef struct packed {
    logic          valid;
    obl_rob_id_t   rob_id;
    obl_mem_attr_t attr;
    obl_vaddr_t    pc;
    obl_history_t  history;
    obl_imm_t      imm;
    obl_preg_t     base_tag;
    obl_preg_t     data_tag;
    logic          dest_valid;
    obl_preg_t     dest_tag;
    obl_preg_t     prev_tag;
    logic          ckpt_valid;
    obl_ckpt_t     ckpt_id;
  } obl_rename_op_t;

  typedef obl_rename_op_t [RENAME_WIDTH-1:0] obl_rename_group_t;

  // ROB position that may be empty
  typedef struct packed {
    logic        valid;
    obl_rob_id_t rob_id;
  } obl_rob_mark_t;

  // Per-op ROB payload, written at RN2 and presented back at commit
  typedef struct packed {
    obl_mem_attr_t               attr;
    obl_vaddr_t                  pc;
    obl_history_t                history;
    obl_imm_t                    imm;
    obl_preg_t                   base_tag;
    obl_preg_t                   data_tag;
    logic                        dest_valid;
    obl_preg_t                   dest_tag;
    obl_preg_t                   prev_tag;
    obl_ssn_t                    ssn;
    obl_outcome_e                outcome;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] bypass_shift;
    logic                        extract_valid;
    obl_preg_t                   extract_tag;
  } obl_rob_payload_t;

  // Per-op outcome returned to the rename map and scheduler at RN2
  typedef struct packed {
    logic             valid;
    obl_outcome_e     outcome;
    logic             bypass_in_group;
    obl_slot_t        bypass_slot;
    obl_preg_t        bypass_tag;
    obl_rob_payload_t payload;
  } obl_rename_result_t;

  typedef obl_rename_result_t [RENAME_WIDTH-1:0] obl_rename_result_group_t;

  // Bypass predictor lookup result, one per load slot in RN1
  typedef struct packed {
    logic      hit;
    logic      path_sensitive;
    obl_dist_t distance;
    obl_conf_t confidence;
  } obl_pred_result_t;

  // Predictor training request at a load's retire
  typedef struct packed {
    logic         valid;
    obl_vaddr_t   pc;
    obl_history_t history;
    logic         dependence;
    obl_dist_t    distance;
    logic         bypassed;
    logic         bypass_correct;
  } obl_train_req_t;

  // Branch squash from the core
  typedef struct packed {
    logic        valid;
    obl_ckpt_t   ckpt_id;
    obl_rob_id_t rob_id;
  } obl_squash_t;

  // Full flush raised at C8
  typedef struct packed {
    logic             valid;
    obl_flush_cause_e cause;
    obl_rob_id_t      rob_id;
    obl_vaddr_t       redirect_pc;
    obl_exc_cause_e   exc_cause;
    obl_vaddr_t       exc_tval;
  } obl_flush_t;

  // Scheduler issue to one load pipe, LD0
  typedef struct packed {
    logic                        valid;
    obl_rob_id_t                 rob_id;
    logic                        is_extract;
    obl_mem_attr_t               attr;
    obl_imm_t                    imm;
    obl_preg_t                   src_tag;
    obl_preg_t                   dest_tag;
    logic                        delayed;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] extract_shift;
  } obl_issue_t;

  typedef struct packed {
    logic              valid;
    obl_rob_id_t       rob_id;
    obl_replay_cause_e cause;
  } obl_replay_t;

  typedef struct packed {
    logic      valid;
    obl_preg_t tag;
  } obl_wakeup_t;

  typedef struct packed {
    logic      valid;
    obl_preg_t tag;
    obl_data_t data;
  } obl_prf_write_t;

  // Load completion for the ROB, LD3
  typedef struct packed {
    logic           valid;
    obl_rob_id_t    rob_id;
    logic           fault;
    // No register write and no wake-up: the load is performed at commit
    logic           deferred;
    obl_exc_cause_e cause;
    obl_ssn_t       ref_ssn;
    obl_evt_t       ref_evt;
  } obl_complete_t;

  // ROB head op presented to C1
  typedef struct packed {
    logic             valid;
    obl_rob_id_t      rob_id;
    obl_rob_payload_t payload;
    obl_ssn_t         ref_ssn;
    obl_evt_t         ref_evt;
    logic             deferred;
    logic             exc_valid;
    obl_exc_cause_e   exc_cause;
  } obl_commit_op_t;

  typedef obl_commit_op_t [COMMIT_WIDTH-1:0] obl_commit_group_t;

  // Retire report at C8
  typedef struct packed {
    logic [COMMIT_WIDTH-1:0] valid;
    obl_rob_id_t             rob_id;
  } obl_retire_t;

  typedef struct packed {
    logic      valid;
    obl_preg_t tag;
  } obl_free_t;

  // Data TLB
  typedef struct packed {
    logic     valid;
    obl_vpn_t vpn;
    logic     is_store;
  } obl_tlb_req_t;

  typedef struct packed {
    logic     valid;
    logic     hit;
    obl_ppn_t ppn;
    logic     page_fault;
    logic     access_fault;
  } obl_tlb_resp_t;

  // L1 load port
  typedef struct packed {
    logic       valid;
    obl_vaddr_t vaddr;
  } obl_l1_load_req_t;

  typedef struct packed {
    logic      valid;
    logic      hit;
    obl_ppn_t  ppn;
    obl_data_t data;
  } obl_l1_load_resp_t;

  // L1 commit port
  typedef struct packed {
    logic        valid;
    obl_l1_op_e  op;
    obl_amo_op_e amo_op;
    obl_size_e   size;
    obl_paddr_t  paddr;
    obl_data_t   wdata;
  } obl_l1_commit_req_t;

  typedef struct packed {
    logic      valid;
    logic      hit;
    obl_data_t data;
    logic      sc_fail;
  } obl_l1_commit_resp_t;

  // L1 drain port
  typedef struct packed {
    logic           valid;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
  } obl_l1_drain_t;

  // Invalidation and eviction report
  typedef struct packed {
    logic      valid;
    obl_line_t line;
    logic      eviction;
  } obl_l1_event_t;

  // Register port
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [CSR_ADDR_W-1:0] addr;
    logic [CSR_DATA_W-1:0] wdata;
  } obl_csr_req_t;

  typedef struct packed {
    logic                  valid;
    logic [CSR_DATA_W-1:0] rdata;
  } obl_csr_resp_t;


  // Commit pipeline: one granule access of a load lane, handed to verify at C4
  typedef struct packed {
    logic                        valid;
    obl_rob_id_t                 rob_id;
    logic                        oldest;
    logic                        fault;
    obl_granule_t                granule;
    obl_byte_mask_t              mask;
    logic [GRANULE_OFFSET_W-1:0] offset;
    obl_size_e                   size;
    logic                        is_unsigned;
    logic                        is_fp;
    logic                        split;
    logic                        split_high;
    obl_data_t                   value;
    obl_ssn_t                    ref_ssn;
    obl_evt_t                    ref_evt;
    obl_outcome_e                outcome;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] bypass_shift;
  } obl_cmt_load_t;

  // Commit pipeline: one granule access of a store lane, C4 to C7
  typedef struct packed {
    logic           valid;
    obl_rob_id_t    rob_id;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic           split;
    logic           no_merge;
  } obl_cmt_store_t;

  // Filter term that made a load re-execute
  typedef enum logic [2:0] {
    OBL_REEXEC_NONE   = 3'd0,
    OBL_REEXEC_SSBF   = 3'd1,
    OBL_REEXEC_STAMP  = 3'd2,
    OBL_REEXEC_BYPASS = 3'd3,
    OBL_REEXEC_FORCED = 3'd4,
    OBL_REEXEC_AGED   = 3'd5
  } obl_reexec_cause_e;

  // Verify outcome of one load lane, valid in C7
  typedef struct packed {
    logic              valid;
    logic              reexecuted;
    obl_reexec_cause_e cause;
    logic              mismatch;
    logic              l1_miss;
    // Training view: the SSBF value of the load's granule seen in C4, and
    // whether the store address log shows that store writing the granule
    obl_ssn_t          train_ssn;
    logic              train_logged;
  } obl_verdict_t;

  // Store address log entry, indexed by SSN. A split store keeps its low half
  // in granule and mask, and its high half as a page and a mask. The high
  // granule's page offset is always one past the low one's, modulo the page.
  typedef struct packed {
    logic           valid;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    logic           split;
    obl_ppn_t       high_ppn;
    obl_byte_mask_t high_mask;
    obl_evt_t       evt;
  } obl_sal_entry_t;

  typedef struct packed {
    logic         valid;
    obl_granule_t granule;
  } obl_sb_search_req_t;

  typedef struct packed {
    obl_byte_mask_t mask;
    obl_data_t      data;
  } obl_sb_search_resp_t;

  // Control bits and event pulses of the register block
  typedef struct packed {
    logic reexec_all;
    logic predictor_enable;
    logic counters_enable;
  } obl_csr_ctrl_t;

  typedef struct packed {
    logic [1:0] loads_retired;
    logic [1:0] stores_retired;
    logic [1:0] loads_reexec;
    logic       misspec;
    logic       reexec_miss;
    logic       flush;
    logic       sb_full;
    logic [1:0] load_replays;
    logic [1:0] bypass_direct;
    logic [1:0] bypass_extract;
    logic [1:0] delayed;
    logic       rename_stall;
    logic       reexec_ssbf;
    logic       reexec_stamp;
    logic       reexec_bypass;
    logic       reexec_aged;
  } obl_csr_events_t;

  // Age order on ROB ids with a wrap bit: a is older than b
  function automatic logic obl_rob_older(obl_rob_id_t a, obl_rob_id_t b);
    obl_rob_id_t diff;
    diff = b - a;
    return diff != '0 && !diff[ROB_ID_W-1];
  endfunction

  // Sequence number a is newer than b
  function automatic logic obl_ssn_newer(obl_ssn_t a, obl_ssn_t b);
    obl_ssn_t diff;
    diff = a - b;
    return diff != '0 && !diff[SSN_W-1];
  endfunction

  localparam int unsigned PAGE_GRANULE_W = PAGE_OFFSET_W - GRANULE_OFFSET_W;

  // Log entry of the store in lanes low and high of C7. The high lane counts
  // only when it carries the high half of a split store.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic obl_sal_entry_t obl_sal_entry(obl_cmt_store_t low, obl_cmt_store_t high,
                                                   obl_evt_t evt);
    obl_sal_entry_t entry;
    entry = '{
        valid: 1'b1,
        granule: low.granule,
        mask: low.mask,
        split: low.split,
        high_ppn: '0,
        high_mask: '0,
        evt: evt
    };
    if (low.split) begin
      entry.high_ppn  = high.granule[GRANULE_ADDR_W-1:PAGE_GRANULE_W];
      entry.high_mask = high.mask;
    end
    return entry;
  endfunction

  // The logged store wrote at least one byte of mask in granule
  function automatic logic obl_sal_wrote(obl_sal_entry_t entry, obl_granule_t granule,
                                         obl_byte_mask_t mask);
    logic low_hit;
    logic high_hit;
    low_hit = entry.granule == granule && (entry.mask & mask) != '0;
    high_hit = entry.split && entry.high_ppn == granule[GRANULE_ADDR_W-1:PAGE_GRANULE_W] &&
        entry.granule[PAGE_GRANULE_W-1:0] == granule[PAGE_GRANULE_W-1:0] - 1'b1 &&
        (entry.high_mask & mask) != '0;
    return entry.valid && (low_hit || high_hit);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Load result from the bytes at offset in a granule pair: truncated to size,
  // then zero or sign extended. FP loads narrower than 8 bytes are NaN-boxed.
  function automatic obl_data_t obl_load_extract(logic [2*XLEN-1:0] data,
                                                 logic [GRANULE_OFFSET_W-1:0] offset,
                                                 obl_size_e size, logic is_unsigned, logic is_fp);
    obl_data_t shifted;
    logic      fill;
    shifted = XLEN'(data >> {offset, 3'b000});
    case (size)
      OBL_SIZE_B: begin
        fill = is_fp || (shifted[7] && !is_unsigned);
        return {{56{fill}}, shifted[7:0]};
      end
      OBL_SIZE_H: begin
        fill = is_fp || (shifted[15] && !is_unsigned);
        return {{48{fill}}, shifted[15:0]};
      end
      OBL_SIZE_W: begin
        fill = is_fp || (shifted[31] && !is_unsigned);
        return {{32{fill}}, shifted[31:0]};
      end
      default: return shifted;
    endcase
  endfunction

  function automatic logic [3:0] obl_size_bytes(obl_size_e size);
    return 4'd1 << size;
  endfunction

endpackage
