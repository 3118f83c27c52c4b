// Unit testbench of the commit pipeline
//
// The testbench plays the ROB, register file, DTLB, verify, the L1 commit port
// and the store buffer. Expected results come from a model of the commit rules
// in the interface specification: admission count, order and content of
// retires, releases, store writes, verify accesses, split accesses, LR, SC,
// AMO and deferred loads on the commit port with their results, and the cause
// and op of every flush. A load flushed for a mismatch or a re-execution miss
// is presented again with deferred, as the ROB does after its refetch.

module tb_commit_pipe;

  import obl_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned ROB_IDS = 1 << ROB_ID_W;

  // Causes of an op's own exception
  localparam obl_exc_cause_e EXC_CAUSES[6] = '{
      OBL_EXC_LOAD_MISALIGNED,
      OBL_EXC_LOAD_ACCESS,
      OBL_EXC_STORE_MISALIGNED,
      OBL_EXC_STORE_ACCESS,
      OBL_EXC_LOAD_PAGE,
      OBL_EXC_STORE_PAGE
  };

  // Op of the generated stream
  class tb_op;
    int unsigned          serial_no;
    obl_kind_e            kind;
    obl_size_e            size;
    logic                 is_unsigned;
    logic                 is_fp;
    logic                 deferred;
    obl_imm_t             imm;
    obl_preg_t            base_tag;
    obl_preg_t            data_tag;
    obl_preg_t            dest_tag;
    obl_preg_t            prev_tag;
    obl_preg_t            extract_tag;
    logic                 dest_valid;
    logic                 extract_valid;
    logic           [3:0] fence_pred;
    logic           [3:0] fence_succ;
    logic                 fence_tso;
    obl_vaddr_t           pc;
    obl_history_t         history;
    obl_vaddr_t           vaddr;
    logic                 exc_valid;
    obl_exc_cause_e       exc_cause;
    obl_ssn_t             ref_ssn;
    obl_evt_t             ref_evt;
    obl_outcome_e         outcome;
    obl_ssn_t             pred_ssn;
    logic           [2:0] bypass_shift;
    int                   fault_kind;
    int                   verdict_plan;
    obl_ssn_t             train_gap;
    bit                   train_logged;
    int                   forced_misses;
    bit                   irq_trigger;
    obl_amo_op_e          amo_op;
    int                   fault_high_kind;
    int                   half_plan;
    int                   atomic_misses;
    int                   miss_half;
    bit                   keep_address;
    int                   steal_limit;
    bit                   low_absent;

    // State of the current presentation
    int                   ready_cycle;
    bit                   entered;
    int                   group;
    int                   group_pos;
    int                   lane;
    int                   enter_cycle;
    bit                   written;
    bit                   tlb_oldest;
    bit                   tlb_any_hit;
    bit                   tlb_young_miss;
    bit                   tlb_oldest_missed;
    bit                   verdict_seen;
    bit                   verdict_mismatch;
    bit                   verdict_l1_miss;
    bit                   retried;
    bit                   left_c4;
    obl_ssn_t             ssn;
    bit                   c4_seen;
    int                   c1_lane;
    bit                   performed;
    bit                   sc_fail;
    obl_data_t            result;
    int                   answer_cycle;
    int                   commit_writes;
    bit                   room_tight;
    bit                   quiet_entry;
    int                   first_read_cycle;
    int                   answer_holds;
    bit                   sb_waited;
    obl_data_t            granule_read      [2];
    bit                   port_started;
    bit                   granule_hit       [2];
    int                   granule_misses    [2];
    bit                   line_present      [2];
    int                   steals_left;
    int                   expect_cycle;
    bit                   expect_high;
    int                   port_reads;
    int                   port_misses;
    int                   checked_cycle;
    int                   checked_holds;

    function void refresh();
      entered           = 0;
      written           = 0;
      tlb_oldest        = 0;
      tlb_any_hit       = 0;
      tlb_young_miss    = 0;
      tlb_oldest_missed = 0;
      verdict_seen      = 0;
      verdict_mismatch  = 0;
      verdict_l1_miss   = 0;
      retried           = 0;
      left_c4           = 0;
      ready_cycle       = -1;
      c4_seen           = 0;
      performed         = 0;
      sc_fail           = 0;
      answer_cycle      = -1;
      commit_writes     = 0;
      room_tight        = 0;
      quiet_entry       = 0;
      first_read_cycle  = -1;
      answer_holds      = 0;
      sb_waited         = 0;
      port_started      = 0;
      granule_hit       = '{0, 0};
      expect_cycle      = -1;
      port_reads        = 0;
      port_misses       = 0;
      checked_cycle     = -1;
      checked_holds     = 0;
    endfunction
  endclass

  // Verify model entry, C5 to C7
  typedef struct {
    bit   valid;
    tb_op op;
    bit   fault;
    bit   oldest;
    bit   presented;
    bit   high;
  } tb_verify_t;

  typedef struct {
    bit                     valid;
    obl_cmt_store_t access;
  } tb_store_stage_t;

  // Clock, reset, DUT
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #HALF_PERIOD clk_i = ~clk_i;

  obl_commit_group_t                            rob_lsu_commit_c1;
  logic                [    COMMIT_COUNT_W-1:0] lsu_rob_commit_count_c1;
  obl_retire_t                                  lsu_rob_retire_c8;
  obl_preg_t           [ COMMIT_READ_PORTS-1:0] lsu_prf_commit_read_tag_c1;
  obl_data_t           [ COMMIT_READ_PORTS-1:0] prf_lsu_commit_read_data_c2;
  obl_prf_write_t                               lsu_prf_commit_write;
  obl_tlb_req_t        [  COMMIT_TLB_PORTS-1:0] lsu_tlb_commit_req_c3;
  obl_tlb_resp_t       [  COMMIT_TLB_PORTS-1:0] tlb_lsu_commit_resp_c4;
  logic                                         core_lsu_irq;
  obl_flush_t                                   lsu_core_flush_c8;
  obl_flush_t                                   cmt_all_flush_c8;
  obl_free_t           [        FREE_WIDTH-1:0] cmt_ren_release_c8;
  obl_free_t           [ COMMIT_LOAD_LANES-1:0] cmt_ren_bypass_retire_c8;
  obl_train_req_t      [ COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8;
  logic                [                   1:0] cmt_all_store_retire_c8;
  obl_ssn_t                                     ssn_commit_ssn;
  obl_cmt_load_t       [ COMMIT_LOAD_LANES-1:0] cmt_ver_load_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c4;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c5;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c6;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_ver_store_c7;
  logic                                         ver_cmt_hold;
  obl_verdict_t        [ COMMIT_LOAD_LANES-1:0] ver_cmt_verdict_c7;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7;
  logic                                         cmt_sb_fence;
  logic                [          SB_INDEX_W:0] sb_cmt_free_count;
  logic                                         sb_empty;
  obl_cmt_store_t      [COMMIT_STORE_LANES-1:0] cmt_svw_write_c7;
  logic                                         svw_cmt_store_hold;
  obl_l1_commit_req_t                           ver_cmt_l1_req_c5;
  obl_l1_commit_req_t                           lsu_l1_commit_req_c5;
  obl_l1_commit_resp_t                          l1_lsu_commit_resp_c6;
  logic                [                   1:0] cmt_csr_loads_retired;
  logic                [                   1:0] cmt_csr_stores_retired;
  logic                                         cmt_csr_flush;
  logic                                         cmt_csr_misspec;
  logic                                         cmt_csr_reexec_miss;

  obl_commit_pipe u_dut (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .rob_lsu_commit_c1          (rob_lsu_commit_c1),
      .lsu_rob_commit_count_c1    (lsu_rob_commit_count_c1),
      .lsu_rob_retire_c8          (lsu_rob_retire_c8),
      .svw_cmt_store_hold         (svw_cmt_store_hold),
      .lsu_prf_commit_read_tag_c1 (lsu_prf_commit_read_tag_c1),
      .prf_lsu_commit_read_data_c2(prf_lsu_commit_read_data_c2),
      .lsu_prf_commit_write       (lsu_prf_commit_write),
      .lsu_tlb_commit_req_c3      (lsu_tlb_commit_req_c3),
      .tlb_lsu_commit_resp_c4     (tlb_lsu_commit_resp_c4),
      .core_lsu_irq               (core_lsu_irq),
      .lsu_core_flush_c8          (lsu_core_flush_c8),
      .cmt_all_flush_c8           (cmt_all_flush_c8),
      .cmt_ren_release_c8         (cmt_ren_release_c8),
      .cmt_ren_bypass_retire_c8   (cmt_ren_bypass_retire_c8),
      .cmt_pred_train_c8          (cmt_pred_train_c8),
      .cmt_all_store_retire_c8    (cmt_all_store_retire_c8),
      .ssn_commit_ssn             (ssn_commit_ssn),
      .cmt_ver_load_c4            (cmt_ver_load_c4),
      .cmt_ver_store_c4           (cmt_ver_store_c4),
      .cmt_ver_store_c5           (cmt_ver_store_c5),
      .cmt_ver_store_c6           (cmt_ver_store_c6),
      .cmt_ver_store_c7           (cmt_ver_store_c7),
      .ver_cmt_hold               (ver_cmt_hold),
      .ver_cmt_verdict_c7         (ver_cmt_verdict_c7),
      .ver_cmt_l1_req_c5          (ver_cmt_l1_req_c5),
      .lsu_l1_commit_req_c5       (lsu_l1_commit_req_c5),
      .l1_lsu_commit_resp_c6      (l1_lsu_commit_resp_c6),
      .cmt_sb_write_c7            (cmt_sb_write_c7),
      .cmt_svw_write_c7           (cmt_svw_write_c7),
      .cmt_sb_fence               (cmt_sb_fence),
      .sb_cmt_free_count          (sb_cmt_free_count),
      .sb_empty                   (sb_empty),
      .cmt_csr_loads_retired      (cmt_csr_loads_retired),
      .cmt_csr_stores_retired     (cmt_csr_stores_retired),
      .cmt_csr_flush              (cmt_csr_flush),
      .cmt_csr_misspec            (cmt_csr_misspec),
      .cmt_csr_reexec_miss        (cmt_csr_reexec_miss)
  );

  // Test knobs
  string test_name;
  int unsigned seed;
  int op_target;
  int max_cycles;
  int pct_load;
  int pct_store;
  int pct_fence;
  int pct_hold;
  int pct_tlb_miss;
  int pct_exc;
  int pct_fault;
  int pct_misaligned;
  int pct_mismatch;
  int pct_l1_miss;
  int pct_irq;
  int pct_not_ready;
  int pct_drain;
  int pct_merge;
  int pct_atomic;
  int pct_atomic_miss;
  int pct_deferred;
  int pct_fp;
  int pct_store_hold;
  int pct_page_cross;
  int pct_ver_read;
  int reset_every;
  string pattern;
  bit trace;

  // Model state
  tb_op stream[$];
  int entered_count;
  int rob_head;
  int created;
  int next_tag;
  int cycle;
  int cycles_since_reset;
  int group_next;
  obl_data_t preg_value[PREG_COUNT];
  tb_op op_by_vpn[obl_vpn_t];
  obl_ssn_t ssn_commit_model;
  int sb_occupancy;
  bit fence_wait;
  int tlb_window;
  bit irq_at_last_move;
  int irq_age;
  int retry_hold;
  int presented_count;
  int expected_admit;
  int expected_admit_low;
  bit cut_hold;
  bit irq_clear;
  bit stop_presenting;
  tb_verify_t verify_stage[3][COMMIT_LOAD_LANES];
  tb_store_stage_t store_stage[3][COMMIT_STORE_LANES];
  obl_tlb_req_t [COMMIT_TLB_PORTS-1:0] tlb_pending;
  tb_op tlb_pending_op[COMMIT_TLB_PORTS];
  obl_preg_t [COMMIT_READ_PORTS-1:0] read_tag_pending;
  tb_op l1_pending_op;
  bit l1_pending_hit;
  bit l1_pending_half;
  int split_reads;
  int port_alternate_ops;
  int port_alternate_misses;
  obl_l1_commit_req_t ver_read_driven;
  int store_hold_left;
  int irq_until;
  int irq_held_cycles;
  int cut_waits;
  bit irq_on_perform;
  int hold_count;

  // Results
  int errors;
  int retired_ops;
  int retired_loads;
  int retired_stores;
  int flushes[5];
  int writes;
  int fence_pulses;
  int tlb_retries;
  int verdict_holds;
  int full_groups;
  int first_entry_cycle;
  int last_entry_cycle;
  int entered_ops;
  int latency_checked;
  int resets_done;
  int fence_blocked_cycles;
  int trains_retire;
  int trains_misspec;
  int trains_dependence;
  int bypass_retires;
  int split_loads;
  int split_stores;
  int page_crossings;
  int group_cuts;
  int atomics_done[3];
  int atomic_retries;
  int commit_writes_seen;
  int sc_failures;
  int store_hold_cycles;
  int ver_reads_passed;
  int deferred_done[2];
  int deferred_page_crossings;
  int deferred_faults;
  int deferred_retries;
  int deferred_writes;
  int deferred_no_dest;
  int deferred_sb_waits;
  int deferred_tlb_waits;
  int deferred_timed;
  int deferred_fp;
  int deferred_negative;
  int refetches;
  int deferred_young_tlb;

  // Utilities
  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic obl_ppn_t ppn_of(obl_vpn_t vpn);
    logic [63:0] mixed;
    mixed = {12'h0, vpn} * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63-:PPN_W];
  endfunction

  function automatic bit is_load_kind(tb_op op);
    return op.kind inside {OBL_KIND_LOAD, OBL_KIND_LR};
  endfunction

  function automatic bit is_store_kind(tb_op op);
    return op.kind inside {OBL_KIND_STORE, OBL_KIND_SC, OBL_KIND_AMO};
  endfunction

  function automatic bit fence_writes(tb_op op);
    return op.kind == OBL_KIND_FENCE && (op.fence_pred[0] || op.fence_pred[2]);
  endfunction

  function automatic bit is_atomic(tb_op op);
    return op.kind inside {OBL_KIND_LR, OBL_KIND_SC, OBL_KIND_AMO};
  endfunction

  // A load presented with deferred has no out-of-order value and is
  // performed at commit
  function automatic bit is_deferred(tb_op op);
    return op.kind == OBL_KIND_LOAD && op.deferred;
  endfunction

  function automatic bit is_serial(tb_op op);
    return op.kind inside {OBL_KIND_LR, OBL_KIND_SC, OBL_KIND_AMO} || is_deferred(op) ||
        (fence_writes(op) && !op.fence_tso && (op.fence_succ[1] || op.fence_succ[3]));
  endfunction

  function automatic int bytes_of(tb_op op);
    return 1 << op.size;
  endfunction

  function automatic bit crosses(tb_op op);
    return int'(op.vaddr[2:0]) + bytes_of(op) > GRANULE_BYTES;
  endfunction

  // LR, SC and AMO must be naturally aligned, and trap otherwise
  function automatic bit misaligned(tb_op op);
    return is_atomic(op) && (int'(op.vaddr[2:0]) % bytes_of(op)) != 0;
  endfunction

  // Plain loads and stores that cross a granule take two lanes
  function automatic bit split(tb_op op);
    return (is_load_kind(op) || is_store_kind(op)) && !is_atomic(op) && !op.exc_valid &&
        crosses(op);
  endfunction

  function automatic bit crosses_page(tb_op op);
    return split(op) && op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] == '1;
  endfunction

  function automatic obl_vaddr_t high_vaddr(tb_op op);
    return {op.vaddr[VA_W-1:GRANULE_OFFSET_W] + 1'b1, 3'b000};
  endfunction

  function automatic logic [15:0] mask16_of(tb_op op);
    return ((16'd1 << bytes_of(op)) - 16'd1) << op.vaddr[2:0];
  endfunction

  function automatic obl_byte_mask_t mask_of(tb_op op, bit high = 0);
    logic [15:0] wide;
    wide = mask16_of(op);
    return high ? wide[15:8] : wide[7:0];
  endfunction

  function automatic obl_granule_t granule_at(obl_vaddr_t vaddr);
    obl_paddr_t paddr;
    paddr = {ppn_of(vaddr[VA_W-1:PAGE_OFFSET_W]), vaddr[PAGE_OFFSET_W-1:0]};
    return paddr[PA_W-1:GRANULE_OFFSET_W];
  endfunction

  function automatic obl_granule_t granule_of(tb_op op, bit high = 0);
    return granule_at(high ? high_vaddr(op) : op.vaddr);
  endfunction

  function automatic obl_data_t store_data_of(tb_op op, bit high = 0);
    logic [127:0] data;
    logic [ 15:0] mask;
    data = {64'h0, preg_value[op.data_tag]} << (8 * op.vaddr[2:0]);
    mask = mask16_of(op);
    for (int b = 0; b < 16; b++) if (!mask[b]) data[8*b+:8] = 8'h00;
    return high ? data[127:64] : data[63:0];
  endfunction

  // Translation fault of an access from the DTLB model: the high half of a
  // page-crossing access has a fault of its own
  function automatic int fault_of(tb_op op, bit high);
    return high && crosses_page(op) ? op.fault_high_kind : op.fault_kind;
  endfunction

  // Expected fault of the op, the high half first only for a page fault
  // against an access fault of the low half
  function automatic int op_fault(tb_op op, output obl_vaddr_t tval);
    int low;
    int high;
    low  = op.fault_kind;
    high = split(op) ? fault_of(op, 1) : 0;
    tval = op.vaddr;
    if (high != 0 && (low == 0 || high < low)) begin
      tval = high_vaddr(op);
      return high;
    end
    return low;
  endfunction

  function automatic obl_rob_id_t rob_of(int index);
    return obl_rob_id_t'((rob_head + index) % ROB_IDS);
  endfunction

  function automatic int index_of_rob(obl_rob_id_t rob_id);
    int index;
    index = (int'(rob_id) - rob_head + ROB_IDS) % ROB_IDS;
    if (index >= entered_count) return -1;
    return index;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic obl_preg_t alloc_tag();
    obl_preg_t tag;
    tag = obl_preg_t'(next_tag);
    next_tag = (next_tag + 1) % PREG_COUNT;
    return tag;
  endfunction

  // Stream generation. Every memory op gets its own page, so the DTLB model
  // knows which op a lookup belongs to.
  function automatic tb_op make_op(obl_kind_e kind);
    tb_op op;
    int   granule_offset;
    op = new();
    op.serial_no = created++;
    op.kind = kind;
    op.size = obl_size_e'($urandom % 4);
    op.is_unsigned = 1'($urandom);
    op.is_fp = 1'b0;
    op.deferred = 1'b0;
    op.imm = obl_imm_t'($urandom);
    op.base_tag = alloc_tag();
    op.data_tag = alloc_tag();
    op.dest_tag = alloc_tag();
    op.prev_tag = obl_preg_t'($urandom % PREG_COUNT);
    op.extract_tag = obl_preg_t'($urandom % PREG_COUNT);
    op.dest_valid = kind == OBL_KIND_STORE || kind == OBL_KIND_FENCE ? 1'b0 : 1'($urandom);
    op.extract_valid = kind == OBL_KIND_LOAD && chance(20);
    op.fence_pred = 4'b0011;
    op.fence_succ = 4'b0011;
    op.fence_tso = 1'b0;
    op.pc = {$urandom, $urandom} & ~64'h1;
    op.history = obl_history_t'($urandom);
    op.exc_valid = chance(pct_exc);
    op.exc_cause = EXC_CAUSES[$urandom%$size(EXC_CAUSES)];
    op.ref_ssn = obl_ssn_t'($urandom);
    op.ref_evt = obl_evt_t'($urandom);
    op.outcome = obl_outcome_e'($urandom % 4);
    op.pred_ssn = obl_ssn_t'($urandom);
    op.bypass_shift = 3'($urandom);
    op.fault_kind = chance(pct_fault) ? 1 + ($urandom % 2) : 0;
    op.verdict_plan = chance(pct_mismatch) ? 1 : (chance(pct_l1_miss) ? 2 : 0);
    // Distance to the SSBF store: mostly near, some around the 127 limit,
    // some unrelated values
    case ($urandom % 8)
      0, 1, 2: op.train_gap = obl_ssn_t'($urandom % 4);
      3, 4: op.train_gap = obl_ssn_t'($urandom % 128);
      5: op.train_gap = obl_ssn_t'(120 + $urandom % 16);
      default: op.train_gap = obl_ssn_t'($urandom);
    endcase
    op.train_logged = chance(70);
    op.forced_misses = 0;
    op.irq_trigger = 0;
    op.amo_op = obl_amo_op_e'($urandom % 9);
    op.fault_high_kind = chance(pct_fault) ? 1 + ($urandom % 2) : 0;
    op.half_plan = $urandom % 3;
    op.atomic_misses = chance(pct_atomic_miss) ? 1 + $urandom % 2 : 0;
    op.miss_half = 0;
    // FP loads are FLH, FLW and FLD, and never bypass as deferred loads
    if (kind == OBL_KIND_LOAD && op.size != OBL_SIZE_B && chance(pct_fp)) begin
      op.is_fp = 1'b1;
      op.is_unsigned = 1'b0;
    end
    if (kind == OBL_KIND_LOAD && chance(pct_deferred)) make_deferred(op);
    if (is_atomic(op)) begin
      op.size = chance(50) ? OBL_SIZE_W : OBL_SIZE_D;
      op.is_unsigned = 1'b0;
      op.outcome = OBL_OUTCOME_NORMAL;
      op.extract_valid = 1'b0;
      op.dest_valid = chance(90);
    end
    granule_offset = misaligned_pick(op.size);
    op.vaddr = {20'(op.serial_no), 32'($urandom), 9'($urandom), 3'(granule_offset)};
    if (chance(pct_page_cross)) op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
    set_address(op);
    preg_value[op.data_tag] = {$urandom, $urandom};
    preg_value[op.dest_tag] = load_value({64'h0, $urandom, $urandom}, 0, op);
    op.refresh();
    return op;
  endfunction

  // Load result from bytes at offset, extended by size and sign, or
  // NaN-boxed (every bit above the size set) for an FP load
  function automatic obl_data_t load_value(logic [127:0] data, int offset, tb_op op);
    logic [63:0] shifted;
    int          bits;
    bit          fill;
    shifted = 64'(data >> (8 * offset));
    bits = 8 * bytes_of(op);
    if (bits == 64) return shifted;
    fill = op.is_fp || (!op.is_unsigned && shifted[bits-1]);
    for (int b = bits; b < 64; b++) shifted[b] = fill;
    return shifted;
  endfunction

  // A deferred load completed without a value, so it has no extract source
  // and no bypass outcome
  function automatic void make_deferred(tb_op op);
    op.deferred = 1'b1;
    op.verdict_plan = 0;
    op.extract_valid = 1'b0;
    op.outcome = chance(50) ? OBL_OUTCOME_NORMAL : OBL_OUTCOME_DELAYED;
    op.miss_half = $urandom % 3;
  endfunction

  // Base register value for the op's address, and its pages for the DTLB model
  function automatic void set_address(tb_op op);
    logic [63:0] imm_ext;
    imm_ext = {{52{op.imm[IMM_W-1]}}, op.imm};
    preg_value[op.base_tag] = op.vaddr - imm_ext;
    if (is_load_kind(op) || is_store_kind(op)) begin
      op_by_vpn[op.vaddr[VA_W-1:PAGE_OFFSET_W]] = op;
      if (crosses_page(op)) op_by_vpn[high_vaddr(op)>>PAGE_OFFSET_W] = op;
    end
  endfunction

  function automatic int misaligned_pick(obl_size_e size);
    int bytes;
    bytes = 1 << size;
    if (bytes > 1 && chance(pct_misaligned))
      return GRANULE_BYTES - bytes + 1 + ($urandom % (bytes - 1));
    if (chance(30)) return ($urandom % (GRANULE_BYTES - bytes + 1));
    return (($urandom % (GRANULE_BYTES / bytes)) * bytes);
  endfunction

  function automatic obl_kind_e pick_kind(int position);
    int roll;
    if (pattern == "lsls") begin
      case (position % 6)
        0, 1: return OBL_KIND_LOAD;
        2, 3: return OBL_KIND_STORE;
        default: return OBL_KIND_OTHER;
      endcase
    end
    roll = $urandom % 100;
    if (roll < pct_load) return OBL_KIND_LOAD;
    if (roll < pct_load + pct_store) return OBL_KIND_STORE;
    if (roll < pct_load + pct_store + pct_fence) return OBL_KIND_FENCE;
    if (roll < pct_load + pct_store + pct_fence + pct_atomic) begin
      case ($urandom % 3)
        0: return OBL_KIND_LR;
        1: return OBL_KIND_SC;
        default: return OBL_KIND_AMO;
      endcase
    end
    return OBL_KIND_OTHER;
  endfunction

  function automatic tb_op new_stream_op();
    tb_op op;
    op = make_op(pick_kind(created));
    if (op.kind == OBL_KIND_FENCE) begin
      case ($urandom % 4)
        0: begin
          op.fence_pred = 4'b0011;
          op.fence_succ = 4'b0011;
        end
        1: begin
          op.fence_pred = 4'b0001;
          op.fence_succ = 4'b0001;
        end
        2: begin
          op.fence_pred = 4'b0011;
          op.fence_succ = 4'b0011;
          op.fence_tso  = 1'b1;
        end
        default: begin
          op.fence_pred = 4'b0010;
          op.fence_succ = 4'b0011;
        end
      endcase
    end
    return op;
  endfunction

  // Flush causes the specification allows for an op. While the pipeline is
  // held, the DTLB can answer an op more than once before C4 moves on, and
  // the specification leaves open which answer counts, so either is taken.
  function automatic bit flush_allowed(tb_op op, obl_flush_t flush, output string why);
    bit         compared;
    bit         store;
    bit         memory;
    int         fault;
    obl_vaddr_t tval;
    store = is_store_kind(op);
    memory = store || is_load_kind(op);
    why = "";
    if (op.exc_valid) begin
      if (flush.cause != OBL_FLUSH_EXCEPTION || flush.exc_cause != op.exc_cause ||
          flush.exc_tval != '0)
        why = "expected the op's own exception";
      return why == "";
    end
    if (!memory) begin
      why = "op has no flush reason";
      return 0;
    end
    if (misaligned(op)) begin
      if (flush.cause != OBL_FLUSH_EXCEPTION || flush.exc_tval != op.vaddr ||
          flush.exc_cause != (store ? OBL_EXC_STORE_MISALIGNED : OBL_EXC_LOAD_MISALIGNED))
        why = "expected an address-misaligned exception";
      return why == "";
    end
    compared = flush.cause inside {OBL_FLUSH_TLB_MISS, OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC};
    if (is_deferred(op) && compared) begin
      why = "deferred load flushed for a DTLB miss, a mismatch or a re-execution";
      return 0;
    end
    if (flush.cause == OBL_FLUSH_TLB_MISS) begin
      if (!op.tlb_young_miss) why = "TLB-miss flush without a DTLB miss while not oldest";
      return why == "";
    end
    if (!op.tlb_any_hit) begin
      why = "flush before any DTLB hit";
      return 0;
    end
    if (op.performed) begin
      why = "a performed LR, SC, AMO or deferred load was flushed";
      return 0;
    end
    fault = op_fault(op, tval);
    if (fault != 0) begin
      obl_exc_cause_e expected;
      if (fault == 1) expected = store ? OBL_EXC_STORE_PAGE : OBL_EXC_LOAD_PAGE;
      else expected = store ? OBL_EXC_STORE_ACCESS : OBL_EXC_LOAD_ACCESS;
      if (flush.cause != OBL_FLUSH_EXCEPTION || flush.exc_cause != expected ||
          flush.exc_tval != tval)
        why = $sformatf("expected a translation fault with tval %h", tval);
      return why == "";
    end
    if (is_load_kind(op) && op.verdict_mismatch) begin
      if (flush.cause != OBL_FLUSH_MISSPEC) why = "expected a misspeculation flush";
      return why == "";
    end
    if (is_load_kind(op) && op.verdict_l1_miss) begin
      if (flush.cause != OBL_FLUSH_REEXEC) why = "expected a re-execution flush";
      return why == "";
    end
    why = "op has no flush reason";
    return 0;
  endfunction

  function automatic bit retire_allowed(tb_op op, output string why);
    obl_vaddr_t tval;
    why = "";
    if (op.exc_valid) why = "op carries an exception";
    else if (!(is_load_kind(op) || is_store_kind(op))) why = "";
    else if (misaligned(op)) why = "misaligned LR, SC or AMO";
    else if (!op.tlb_any_hit) why = "no DTLB hit";
    else if (op_fault(op, tval) != 0) why = "translation fault";
    else if (is_atomic(op) && !op.performed) why = "LR, SC or AMO that did not perform";
    else if (is_atomic(op) && op.commit_writes != int'(op.dest_valid))
      why = "LR, SC or AMO without exactly one commit write";
    else if (is_atomic(op)) why = "";
    else if (is_deferred(op) && op.dest_valid && !op.performed)
      why = "deferred load that did not perform";
    else if (is_deferred(op) && !op.dest_valid && op.port_started)
      why = "deferred load without a destination that read L1";
    else if (is_deferred(op) && op.commit_writes != int'(op.dest_valid))
      why = "deferred load without exactly one commit write";
    else if (is_load_kind(op) && !op.verdict_seen) why = "load without a verdict";
    else if (is_load_kind(op) && (op.verdict_mismatch || op.verdict_l1_miss))
      why = "failed verdict";
    return why == "";
  endfunction

  // C4 fault flag of a load: 1 if it may flush for its own access, 0 if it
  // may retire
  function automatic bit c4_fault_allowed(tb_op op, bit fault);
    bit may_fault;
    bit may_pass;
    // A load without a destination, an LR, a split load and a deferred load
    // are also shown with fault, because verify has no value to check for
    // them.
    obl_vaddr_t tval;
    may_fault = op.exc_valid || misaligned(op) || op.tlb_young_miss ||
        (op.tlb_any_hit && op_fault(op, tval) != 0) || (is_load_kind(op) && !op.dest_valid) ||
        op.kind == OBL_KIND_LR || (is_load_kind(op) && split(op)) || is_deferred(op);
    may_pass = !op.exc_valid && !misaligned(op) && op.tlb_any_hit && op_fault(op, tval) == 0 &&
        !(is_load_kind(op) && !op.dest_valid) && op.kind != OBL_KIND_LR &&
        !(is_load_kind(op) && split(op)) && !is_deferred(op);
    return fault ? may_fault : may_pass;
  endfunction

  function automatic int stores_in_flight();
    int count;
    count = 0;
    for (int i = 0; i < entered_count; i++) begin
      if (is_store_kind(stream[i]) && !stream[i].written) count++;
    end
    return count;
  endfunction

  // Store-buffer entries still owed to stores that have not written,
  // two for a split store
  function automatic int store_lanes_in_flight();
    int count;
    count = 0;
    for (int i = 0; i < entered_count; i++) begin
      if (is_store_kind(stream[i]) && !stream[i].written) count += 1 + int'(split(stream[i]));
    end
    return count;
  endfunction

  function automatic bit serial_in_flight();
    for (int i = 0; i < entered_count; i++) if (is_serial(stream[i])) return 1;
    return 0;
  endfunction

  // Ops that take the commit port themselves: LR, SC, AMO, split loads and
  // deferred loads
  function automatic bit port_op_in_flight();
    for (int i = 0; i < entered_count; i++) begin
      tb_op op;
      op = stream[i];
      if (is_atomic(op) || is_deferred(op) || (is_load_kind(op) && split(op) && op.dest_valid))
        return 1;
    end
    return 0;
  endfunction

  // Verdict plan of one half: both halves, the low one or the high one fail
  // Split loads are compared in the commit pipeline, so verify gives them no
  // mismatch or miss
  function automatic int lane_plan(tb_verify_t entry);
    if (split(entry.op) || is_deferred(entry.op)) return 0;
    return entry.op.verdict_plan;
  endfunction

  // Whether C2 may be holding a cut group this cycle
  function automatic bit cut_possible();
    bit tight;
    tight = int'(sb_cmt_free_count) < store_lanes_in_flight() + 2;
    for (int i = 0; i < entered_count; i++) begin
      if (stream[i].c4_seen || stream[i].left_c4) continue;
      if (split(stream[i])) return 1;
      if (tight && is_store_kind(stream[i])) return 1;
    end
    return 0;
  endfunction

  // Admission count the rules allow this cycle
  function automatic int expected_count(bit lanes);
    int loads;
    int stores;
    int count;
    int in_flight;
    if (ver_cmt_hold || lsu_core_flush_c8.valid || cycles_since_reset == 0) return 0;
    if (serial_in_flight()) return 0;
    if (fence_wait && !sb_empty) return 0;
    loads = 0;
    stores = 0;
    count = 0;
    in_flight = lanes ? store_lanes_in_flight() : stores_in_flight();
    for (int i = 0; i < presented_count; i++) begin
      tb_op op;
      op = stream[entered_count+i];
      if (i > 0 && (is_serial(op) || is_serial(stream[entered_count]))) break;
      if (is_load_kind(op)) begin
        if (loads == COMMIT_LOAD_LANES) break;
        loads++;
      end
      if (is_store_kind(op)) begin
        if (svw_cmt_store_hold) break;
        if (stores == COMMIT_STORE_LANES) break;
        if (int'(sb_cmt_free_count) < in_flight + stores + 1) break;
        stores++;
      end
      count++;
    end
    return count;
  endfunction

  // Drive one cycle of inputs
  task automatic drive_inputs();
    bit need_retry;

    // ROB head
    rob_lsu_commit_c1 = '0;
    presented_count   = 0;
    while (!stop_presenting && stream.size() < entered_count + COMMIT_WIDTH && created < op_target) begin
      stream.push_back(new_stream_op());
    end
    for (int i = 0; i < COMMIT_WIDTH && entered_count + i < stream.size(); i++) begin
      tb_op op;
      int   stores_before;
      op = stream[entered_count+i];
      if (op.ready_cycle < 0) op.ready_cycle = cycle + (chance(pct_not_ready) ? $urandom % 4 : 0);
      if (op.ready_cycle > cycle) break;
      stores_before = 0;
      for (int j = 0; j < entered_count + i; j++) if (is_store_kind(stream[j])) stores_before++;
      op.ssn = ssn_commit_model + obl_ssn_t'(stores_before) + obl_ssn_t'(is_store_kind(op));
      rob_lsu_commit_c1[i].valid = 1'b1;
      rob_lsu_commit_c1[i].rob_id = rob_of(entered_count + i);
      rob_lsu_commit_c1[i].payload.attr.kind = op.kind;
      rob_lsu_commit_c1[i].payload.attr.size = op.size;
      rob_lsu_commit_c1[i].payload.attr.is_unsigned = op.is_unsigned;
      rob_lsu_commit_c1[i].payload.attr.is_fp = op.is_fp;
      rob_lsu_commit_c1[i].payload.attr.fence_pred = op.fence_pred;
      rob_lsu_commit_c1[i].payload.attr.fence_succ = op.fence_succ;
      rob_lsu_commit_c1[i].payload.attr.fence_tso = op.fence_tso;
      rob_lsu_commit_c1[i].payload.attr.amo_op = op.amo_op;
      rob_lsu_commit_c1[i].payload.pc = op.pc;
      rob_lsu_commit_c1[i].payload.history = op.history;
      rob_lsu_commit_c1[i].payload.imm = op.imm;
      rob_lsu_commit_c1[i].payload.base_tag = op.base_tag;
      rob_lsu_commit_c1[i].payload.data_tag = op.data_tag;
      rob_lsu_commit_c1[i].payload.dest_valid = op.dest_valid;
      rob_lsu_commit_c1[i].payload.dest_tag = op.dest_tag;
      rob_lsu_commit_c1[i].payload.prev_tag = op.prev_tag;
      rob_lsu_commit_c1[i].payload.ssn = op.ssn;
      rob_lsu_commit_c1[i].payload.outcome = op.outcome;
      rob_lsu_commit_c1[i].payload.pred_ssn = op.pred_ssn;
      rob_lsu_commit_c1[i].payload.bypass_shift = op.bypass_shift;
      rob_lsu_commit_c1[i].payload.extract_valid = op.extract_valid;
      rob_lsu_commit_c1[i].payload.extract_tag = op.extract_tag;
      rob_lsu_commit_c1[i].ref_ssn = op.ref_ssn;
      rob_lsu_commit_c1[i].ref_evt = op.ref_evt;
      rob_lsu_commit_c1[i].exc_valid = op.exc_valid;
      rob_lsu_commit_c1[i].exc_cause = op.exc_cause;
      rob_lsu_commit_c1[i].deferred = op.deferred;
      presented_count++;
    end

    // Register file, one cycle after the tags
    for (int p = 0; p < COMMIT_READ_PORTS; p++) begin
      prf_lsu_commit_read_data_c2[p] = preg_value[read_tag_pending[p]];
    end

    // DTLB, one cycle after the lookups
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      tlb_lsu_commit_resp_c4[p] = '0;
      if (tlb_pending[p].valid) begin
        tb_op op;
        bit   hit;
        op  = tlb_pending_op[p];
        hit = !chance(pct_tlb_miss);
        if (op != null && op.forced_misses > 0) begin
          hit = 0;
          op.forced_misses--;
        end
        tlb_lsu_commit_resp_c4[p].valid = 1'b1;
        tlb_lsu_commit_resp_c4[p].hit   = hit;
        tlb_lsu_commit_resp_c4[p].ppn   = ppn_of(tlb_pending[p].vpn);
        if (op != null && hit) begin
          bit high_page;
          high_page = tlb_pending[p].vpn != op.vaddr[VA_W-1:PAGE_OFFSET_W];
          tlb_lsu_commit_resp_c4[p].page_fault = fault_of(op, high_page) == 1;
          tlb_lsu_commit_resp_c4[p].access_fault = fault_of(op, high_page) == 2;
        end
        if (trace && op != null)
          $display(
              "[%0d]   tlb port %0d op %0d entered %0d hit %0d oldest %0d",
              cycle,
              p,
              op.serial_no,
              op.entered,
              hit,
              entered_count > 0 && stream[0] == op
          );
        // A repeated lookup can still be answered after its op moved on
        if (op != null && op.entered && !op.left_c4) begin
          op.tlb_oldest = entered_count > 0 && stream[0] == op;
          if (hit) op.tlb_any_hit = 1;
          if (!hit && !op.tlb_oldest) op.tlb_young_miss = 1;
          if (op.tlb_oldest && !hit) begin
            op.tlb_oldest_missed = 1;
            tlb_retries++;
          end
          if (!hit && is_deferred(op)) begin
            deferred_tlb_waits++;
            if (!op.tlb_oldest) deferred_young_tlb++;
          end
          if (op.tlb_oldest && (!hit || op.tlb_oldest_missed)) tlb_window = 2;
        end
      end
    end

    // Verify: hold and verdicts
    need_retry = 0;
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      tb_verify_t entry;
      entry = verify_stage[2][l];
      if (entry.valid && !entry.fault && lane_plan(
              entry
          ) == 2 && entry.oldest && !entry.op.retried) begin
        need_retry = 1;
        if (retry_hold == 0) retry_hold = 1 + $urandom % 3;
      end
    end
    if (retry_hold > 0) begin
      ver_cmt_hold = 1'b1;
      retry_hold--;
      verdict_holds++;
      if (retry_hold == 0) begin
        for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
          if (verify_stage[2][l].valid) verify_stage[2][l].op.retried = 1;
        end
      end
    end else begin
      ver_cmt_hold = chance(pct_hold);
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      tb_verify_t entry;
      bit         present;
      entry = verify_stage[2][l];
      ver_cmt_verdict_c7[l] = '0;
      // A load without a destination is shown to verify as needing no value
      // check, and verify still gives it a verdict with nothing set.
      present = entry.valid && (!entry.fault || !entry.op.dest_valid || is_atomic(entry.op) ||
                                split(entry.op) || is_deferred(entry.op)) && !need_retry;
      if (present && ver_cmt_hold) present = chance(50);
      if (present && !ver_cmt_hold && entry.presented) present = chance(50);
      if (present) begin
        tb_op op;
        int   plan;
        op = entry.op;
        if (!op.dest_valid || is_atomic(op) || is_deferred(op)) op.verdict_plan = 0;
        if (!op.dest_valid && split(op)) op.verdict_plan = 0;
        plan = lane_plan(entry);
        ver_cmt_verdict_c7[l].valid = 1'b1;
        ver_cmt_verdict_c7[l].reexecuted = plan != 0;
        ver_cmt_verdict_c7[l].mismatch = plan == 1;
        ver_cmt_verdict_c7[l].l1_miss = plan == 2 && !op.retried;
        ver_cmt_verdict_c7[l].train_ssn = op.ssn - op.train_gap;
        ver_cmt_verdict_c7[l].train_logged = op.train_logged;
        op.verdict_seen = 1;
        if (plan == 1) op.verdict_mismatch = 1;
        if (plan == 2 && !op.retried) op.verdict_l1_miss = 1;
        verify_stage[2][l].presented = 1;
      end
    end

    // Store buffer
    sb_cmt_free_count = (SB_INDEX_W + 1)'(SB_ENTRIES - sb_occupancy);
    sb_empty = sb_occupancy == 0;

    // L1 commit port, one cycle after an LR, SC or AMO request
    l1_lsu_commit_resp_c6 = '0;
    l1_lsu_commit_resp_c6.data = {$urandom, $urandom};
    if (l1_pending_op != null && is_deferred(l1_pending_op)) begin
      // Deferred load read: memory holds new bytes at each read, and the
      // load's value takes each granule from the read that hit
      tb_op op;
      op = l1_pending_op;
      l1_lsu_commit_resp_c6.valid = 1'b1;
      l1_lsu_commit_resp_c6.hit = l1_pending_hit;
      l1_lsu_commit_resp_c6.sc_fail = 1'($urandom);
      if (l1_pending_hit) op.granule_read[l1_pending_half] = l1_lsu_commit_resp_c6.data;
      else deferred_retries++;
      if (l1_pending_hit && op.expect_cycle < 0) begin
        op.performed = 1;
        op.answer_cycle = cycle;
        op.answer_holds = hold_count;
        op.result = load_value({op.granule_read[1], op.granule_read[0]}, int'(op.vaddr[2:0]), op);
        check_port_reads(op);
      end
      l1_pending_op = null;
    end else if (l1_pending_op != null && !is_atomic(l1_pending_op)) begin
      // Split load read: the granule holds the load's bytes, one of them
      // changed when the plan is a mismatch of this half
      tb_op         op;
      logic [127:0] both;
      logic [ 15:0] mask;
      int           flip;
      op   = l1_pending_op;
      both = {$urandom, $urandom, $urandom, $urandom};
      mask = mask16_of(op);
      for (int b = 0; b < 16; b++) begin
        if (mask[b]) both[8*b+:8] = preg_value[op.dest_tag][8*(b-int'(op.vaddr[2:0]))+:8];
      end
      if (op.verdict_plan == 1 && (op.half_plan == 0 || (op.half_plan == 2) == l1_pending_half)) begin
        flip = l1_pending_half ? 8 : int'(op.vaddr[2:0]);
        both[8*flip+:8] = ~both[8*flip+:8];
        if (l1_pending_hit) op.verdict_mismatch = 1;
      end
      l1_lsu_commit_resp_c6.valid = 1'b1;
      l1_lsu_commit_resp_c6.hit   = l1_pending_hit;
      l1_lsu_commit_resp_c6.data  = l1_pending_half ? both[127:64] : both[63:0];
      if (!l1_pending_hit) atomic_retries++;
      if (l1_pending_hit && op.expect_cycle < 0) begin
        op.checked_cycle = cycle;
        op.checked_holds = hold_count;
        check_port_reads(op);
      end
      l1_pending_op = null;
    end else if (l1_pending_op != null) begin
      tb_op op;
      op                            = l1_pending_op;
      l1_lsu_commit_resp_c6.valid   = 1'b1;
      l1_lsu_commit_resp_c6.hit     = l1_pending_hit;
      l1_lsu_commit_resp_c6.sc_fail = op.kind == OBL_KIND_SC && chance(30);
      if (l1_pending_hit) begin
        obl_data_t shifted;
        op.performed = 1;
        op.answer_cycle = cycle;
        op.sc_fail = l1_lsu_commit_resp_c6.sc_fail;
        shifted = l1_lsu_commit_resp_c6.data >> (8 * op.vaddr[2:0]);
        if (op.kind == OBL_KIND_SC) op.result = obl_data_t'(op.sc_fail);
        else if (op.size == OBL_SIZE_W) op.result = {{32{shifted[31]}}, shifted[31:0]};
        else op.result = shifted;
        if (op.sc_fail) sc_failures++;
      end else begin
        atomic_retries++;
      end
      l1_pending_op = null;
    end

    // Verify reads on the commit port, only while no atomic op is in flight
    ver_cmt_l1_req_c5 = '0;
    if (!port_op_in_flight() && chance(pct_ver_read)) begin
      ver_cmt_l1_req_c5.valid = 1'b1;
      ver_cmt_l1_req_c5.op = OBL_L1_OP_READ;
      ver_cmt_l1_req_c5.size = OBL_SIZE_D;
      ver_cmt_l1_req_c5.paddr = obl_paddr_t'({$urandom, $urandom}) & ~obl_paddr_t'(7);
    end
    ver_read_driven = ver_cmt_l1_req_c5;

    // SSN wrap hold, in bursts
    if (store_hold_left > 0) begin
      store_hold_left--;
    end else if (chance(pct_store_hold)) begin
      store_hold_left = 1 + $urandom % 24;
    end
    svw_cmt_store_hold = store_hold_left > 0;

    // Interrupt, dropped once taken
    if (irq_clear) begin
      core_lsu_irq = 1'b0;
      irq_clear = 0;
    end else if (test_name == "r5") begin
      core_lsu_irq = 1'b0;
      for (int i = 0; i < entered_count; i++) begin
        if (stream[i].irq_trigger && cycle == stream[i].enter_cycle + 6) begin
          core_lsu_irq = 1'b1;
          stream[i].irq_trigger = 0;
        end
      end
    end else if (irq_on_perform) begin
      for (int i = 0; i < entered_count; i++) begin
        if (stream[i].irq_trigger && stream[i].performed) begin
          irq_until = cycle + 20;
          stream[i].irq_trigger = 0;
        end
      end
      core_lsu_irq = cycle < irq_until;
      if (core_lsu_irq && entered_count > 0 && stream[0].performed) irq_held_cycles++;
    end else if (core_lsu_irq) begin
      irq_age++;
      if (irq_age > 300) core_lsu_irq = 1'b0;
    end else if (chance(pct_irq)) begin
      core_lsu_irq = 1'b1;
      irq_age = 0;
    end

    ssn_commit_ssn = ssn_commit_model;
  endtask

  // Check the C4 accesses against the model. Lane 0 is older than lane 1,
  // except that the two halves of a split access sit on lanes 0 and 1.
  task automatic check_verify_ports();
    int load_index [ COMMIT_LOAD_LANES];
    int store_index[COMMIT_STORE_LANES];
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      obl_cmt_load_t access;
      int            index;
      tb_op          op;
      bit            high;
      load_index[l] = -1;
      access = cmt_ver_load_c4[l];
      if (!access.valid) continue;
      index = index_of_rob(access.rob_id);
      if (index < 0) begin
        fail($sformatf("C4 load lane %0d with unknown rob_id %0d", l, access.rob_id));
        continue;
      end
      load_index[l] = index;
      op = stream[index];
      high = l == 1 && load_index[0] == index;
      if (!is_load_kind(op)) fail($sformatf("C4 load lane %0d carries a non-load", l));
      if (l == 1 && load_index[0] > index) fail("C4 load lanes out of order");
      if (access.split || access.split_high)
        fail($sformatf("C4 load lane %0d shows split to verify for op %0d", l, op.serial_no));
      if (l == 1 && load_index[0] == index && !split(op))
        fail($sformatf("op %0d on both load lanes without a split", op.serial_no));
      if (split(
              op
          ) && l == 0 && !(cmt_ver_load_c4[1].valid && cmt_ver_load_c4[1].rob_id == access.rob_id))
        fail("split load without its high half on lane 1");
      if (!high) begin
        op.lane = l;
        op.c4_seen = 1;
      end
      if (access.oldest != (index == 0))
        fail($sformatf("C4 load oldest %0d, expected %0d", access.oldest, index == 0));
      if (!c4_fault_allowed(op, access.fault))
        fail($sformatf("C4 load fault %0d not allowed for op %0d", access.fault, op.serial_no));
      if (!access.fault && access.granule != granule_of(op, high)) fail("C4 load granule");
      if (access.mask != mask_of(op, high)) fail("C4 load mask");
      if (access.offset != op.vaddr[2:0]) fail("C4 load offset");
      if (access.size != op.size || access.is_unsigned != op.is_unsigned ||
          access.is_fp != op.is_fp)
        fail("C4 load size, sign or FP");
      if (access.value != preg_value[op.dest_tag]) fail("C4 load value");
      if (access.ref_ssn != op.ref_ssn || access.ref_evt != op.ref_evt) fail("C4 load references");
      if (access.outcome != op.outcome || access.pred_ssn != op.pred_ssn ||
          access.bypass_shift != op.bypass_shift)
        fail("C4 load prediction fields");
      if (high) split_loads++;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      obl_cmt_store_t access;
      int             index;
      tb_op           op;
      bit             high;
      store_index[s] = -1;
      access = cmt_ver_store_c4[s];
      if (!access.valid) continue;
      index = index_of_rob(access.rob_id);
      if (index < 0) begin
        fail($sformatf("C4 store lane %0d with unknown rob_id %0d", s, access.rob_id));
        continue;
      end
      store_index[s] = index;
      op = stream[index];
      high = s == 1 && store_index[0] == index;
      if (!is_store_kind(op)) fail("C4 store lane carries a non-store");
      if (s == 1 && store_index[0] > index) fail("C4 store lanes out of order");
      if (!high) begin
        op.lane = s;
        op.c4_seen = 1;
      end
      if (!c4_fault_allowed(op, 1'b0)) fail("C4 shows a faulting store");
      if (op.kind == OBL_KIND_SC && op.sc_fail) fail("C4 shows a failed SC");
      if (access.granule != granule_of(
              op, high
          ) || access.mask != mask_of(
              op, high
          ) || access.data != store_data_of(
              op, high
          ) || access.ssn != op.ssn || access.split != split(
              op
          ))
        fail($sformatf("C4 store content of op %0d", op.serial_no));
      if (split(
              op
          ) && s == 0 &&
              !(cmt_ver_store_c4[1].valid && cmt_ver_store_c4[1].rob_id == access.rob_id))
        fail("split store without its high half on lane 1");
      if (high) begin
        split_stores++;
        if (crosses_page(op)) page_crossings++;
      end
    end
    for (int stage = 0; stage < 3; stage++) begin
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        obl_cmt_store_t access;
        access = stage == 0 ? cmt_ver_store_c5[s] : stage == 1 ? cmt_ver_store_c6[s] : cmt_ver_store_c7[s];
        if (access.valid != store_stage[stage][s].valid ||
            (access.valid && access != store_stage[stage][s].access))
          fail($sformatf("store lane %0d in C%0d differs from C4 history", s, stage + 5));
      end
    end
  endtask

  // Check the C7 store writes. Plain stores write the SB and the SVW alike,
  // SC and AMO write only the SVW, and a failed SC writes nothing.
  task automatic check_writes();
    int first_index;
    first_index = -1;
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      obl_cmt_store_t write;
      obl_cmt_store_t sb_write;
      int             index;
      int             oldest_unwritten;
      bit             fence_open;
      bit             high;
      tb_op           op;
      write = cmt_svw_write_c7[s];
      sb_write = cmt_sb_write_c7[s];
      if (!write.valid && !sb_write.valid) continue;
      if (!write.valid) begin
        fail("store-buffer write without an SVW write");
        continue;
      end
      index = index_of_rob(write.rob_id);
      if (index < 0) begin
        fail("store write with unknown rob_id");
        continue;
      end
      op   = stream[index];
      high = s == 1 && first_index == index;
      if (s == 0) first_index = index;
      if (is_atomic(op)) begin
        if (sb_write.valid) fail($sformatf("SC or AMO op %0d written to the SB", op.serial_no));
        if (!op.performed)
          fail($sformatf("SC or AMO op %0d written before it performed", op.serial_no));
        if (op.sc_fail) fail($sformatf("failed SC op %0d written to the SVW", op.serial_no));
      end else if (sb_write != write) begin
        fail($sformatf("SB and SVW writes of op %0d differ", op.serial_no));
      end
      if (!is_atomic(op) && sb_write.valid) writes++;
      oldest_unwritten = -1;
      for (int i = 0; i < entered_count; i++) begin
        if (is_store_kind(stream[i]) && !stream[i].written) begin
          oldest_unwritten = i;
          break;
        end
      end
      if (!high && index != oldest_unwritten)
        fail($sformatf("store write out of order (op %0d)", op.serial_no));
      if (!high && op.written) fail("store written twice");
      if (split(
              op
          ) && !high &&
              !(s == 0 && cmt_svw_write_c7[1].valid && cmt_svw_write_c7[1].rob_id == write.rob_id))
        fail("split store written without its high half");
      if (write.granule != granule_of(
              op, high
          ) || write.mask != mask_of(
              op, high
          ) || write.data != store_data_of(
              op, high
          ) || write.ssn != op.ssn || write.split != split(
              op
          ))
        fail($sformatf("store write content of op %0d", op.serial_no));
      fence_open = 0;
      for (int i = 0; i < index; i++) if (fence_writes(stream[i])) fence_open = 1;
      if (write.no_merge != fence_open)
        fail($sformatf("no_merge %0d, expected %0d", write.no_merge, fence_open));
      op.written = 1;
    end
  endtask

  // One read per granule and one more per miss
  function automatic void check_port_reads(tb_op op);
    if (op.port_reads != 1 + int'(split(op)) + op.port_misses)
      fail($sformatf(
           "op %0d made %0d commit-port reads with %0d misses",
           op.serial_no,
           op.port_reads,
           op.port_misses
           ));
    if (op.steal_limit > 0) begin
      port_alternate_ops++;
      port_alternate_misses += op.port_misses;
    end
  endfunction

  // Commit port and commit write. An LR, SC or AMO goes to L1 only as the
  // oldest op, with the SB empty and a translation without fault, and its
  // result is written in the cycle after the answer.
  task automatic check_commit_port();
    obl_l1_commit_req_t request;
    bit                 port_read_seen;
    request = lsu_l1_commit_req_c5;
    port_read_seen = 0;
    if (ver_read_driven.valid) begin
      if (request != ver_read_driven) fail("verify read not passed to the commit port");
      ver_reads_passed++;
    end else if (request.valid && request.op == OBL_L1_OP_READ) begin
      // Split load and deferred load reads. A round reads the granules that
      // have not hit, low first and the high one in the next cycle, and the
      // next round starts in the cycle after the round's last answer.
      tb_op       op;
      obl_paddr_t paddr;
      bit         reader;
      bit         both;
      bit         half;
      bit         hit;
      op = entered_count > 0 ? stream[0] : null;
      reader = op != null && is_load_kind(op) && op.entered && op.dest_valid;
      if (!reader || !(is_deferred(op) || split(op))) begin
        fail(
            "commit-port read from an op that is not an oldest split or deferred load with a destination");
        return;
      end
      both = split(op);
      half = both && request.paddr[PA_W-1:GRANULE_OFFSET_W] == granule_of(op, 1);
      paddr = {granule_of(op, half), 3'b000};
      port_read_seen = 1;
      if (request.paddr != paddr || request.size != OBL_SIZE_D || request.wdata != '0 ||
          request.amo_op != obl_amo_op_e'('0))
        fail($sformatf("load read of op %0d: paddr %h", op.serial_no, request.paddr));
      if (sb_occupancy != 0) fail("load read with a non-empty SB");
      if (is_deferred(op)) begin
        obl_vaddr_t tval;
        if (op.exc_valid || op_fault(op, tval) != 0)
          fail($sformatf("read of deferred op %0d that faults", op.serial_no));
        if (!op.tlb_any_hit) fail("read of a deferred load without a DTLB hit");
        if (op.performed)
          fail($sformatf("read of deferred op %0d after it performed", op.serial_no));
        if (!op.port_started) op.first_read_cycle = cycle;
      end
      if (!op.port_started) begin
        // A planned miss is taken by both halves, or by the low (1) or high
        // (2) half only. The remote writers of the alternating case hold the
        // low line at first, or the high line when low_absent is set.
        op.port_started = 1;
        op.granule_misses[0] = op.miss_half != 2 ? op.atomic_misses : 0;
        op.granule_misses[1] = both && op.miss_half != 1 ? op.atomic_misses : 0;
        op.line_present[0] = !op.low_absent;
        op.line_present[1] = op.low_absent;
        op.steals_left = op.steal_limit;
        if (half)
          fail($sformatf("first commit-port read of op %0d is its high granule", op.serial_no));
      end else if (cycle != op.expect_cycle || half != op.expect_high) begin
        fail($sformatf(
             "op %0d read granule %0d in cycle %0d, expected granule %0d in cycle %0d",
             op.serial_no,
             half,
             cycle,
             op.expect_high,
             op.expect_cycle
             ));
      end
      if (op.granule_hit[half])
        fail($sformatf("op %0d read granule %0d again after it hit", op.serial_no, half));

      // Two other cores write the two lines. A line that missed is filled
      // and kept until its next answer (the L1 rule), and a line that was
      // answered with a hit is taken back while steals remain.
      if (op.steal_limit > 0) begin
        hit = op.line_present[half];
        op.line_present[half] = 1;
        if (hit && op.steals_left > 0) begin
          op.line_present[half] = 0;
          op.steals_left--;
        end
      end else begin
        hit = op.granule_misses[half] == 0;
        if (!hit) op.granule_misses[half]--;
      end
      op.granule_hit[half] = hit;
      op.port_reads++;
      if (!hit) op.port_misses++;
      l1_pending_op   = op;
      l1_pending_half = half;
      l1_pending_hit  = hit;
      if (half) split_reads++;

      // Next read of the op, none once every granule has hit
      if (!half && both && !op.granule_hit[1]) begin
        op.expect_cycle = cycle + 1;
        op.expect_high  = 1;
      end else if (op.granule_hit[0] && (!both || op.granule_hit[1])) begin
        op.expect_cycle = -1;
      end else begin
        op.expect_cycle = cycle + 2;
        op.expect_high  = both && op.granule_hit[0];
      end
    end
    if (!port_read_seen && entered_count > 0 && stream[0].port_started &&
        stream[0].expect_cycle == cycle)
      fail($sformatf("op %0d did not read in cycle %0d", stream[0].serial_no, cycle));
    if (request.valid && request.op != OBL_L1_OP_READ) begin
      tb_op       op;
      obl_l1_op_e expected_op;
      obl_paddr_t paddr;
      if (ver_read_driven.valid) fail("atomic request over a verify read");
      if (entered_count == 0) begin
        fail("atomic request with nothing in the pipeline");
        return;
      end
      op = stream[0];
      expected_op = op.kind == OBL_KIND_LR ? OBL_L1_OP_LR :
                    (op.kind == OBL_KIND_SC ? OBL_L1_OP_SC : OBL_L1_OP_AMO);
      paddr = {ppn_of(op.vaddr[VA_W-1:PAGE_OFFSET_W]), op.vaddr[PAGE_OFFSET_W-1:0]};
      if (!is_atomic(op) || !op.entered) fail("atomic request from an op that is not the oldest");
      else begin
        obl_vaddr_t tval;
        if (request.op != expected_op || request.size != op.size || request.paddr != paddr ||
            (op.kind == OBL_KIND_AMO && request.amo_op != op.amo_op))
          fail($sformatf(
               "atomic request of op %0d: op %0d size %0d paddr %h",
               op.serial_no,
               request.op,
               request.size,
               request.paddr
               ));
        if (request.wdata != (op.kind == OBL_KIND_LR ? '0 : store_data_of(op)))
          fail("atomic request wdata");
        if (op.kind != OBL_KIND_AMO && request.amo_op != obl_amo_op_e'('0))
          fail("amo_op of an LR or SC");
        if (sb_occupancy != 0) fail("atomic request with a non-empty SB");
        if (op.performed) fail("atomic request after it performed");
        if (misaligned(op) || op.exc_valid || op_fault(op, tval) != 0)
          fail("atomic request of a faulting op");
        if (!op.tlb_any_hit) fail("atomic request without a DTLB hit");
        l1_pending_op  = op;
        l1_pending_hit = op.atomic_misses == 0;
        if (op.atomic_misses > 0) op.atomic_misses--;
      end
    end
    if (lsu_prf_commit_write.valid) begin
      tb_op op;
      op = entered_count > 0 ? stream[0] : null;
      commit_writes_seen++;
      if (op == null || !(is_atomic(op) || is_deferred(op)) || !op.performed || !op.dest_valid)
        fail("commit write without a performed LR, SC, AMO or deferred load");
      else begin
        if (is_deferred(op)) begin
          deferred_writes++;
          if (op.is_fp) deferred_fp++;
          if (op.result[63] && !op.is_fp) deferred_negative++;
        end
        if (cycle != op.answer_cycle + 1) fail("commit write not in the cycle after the answer");
        if (lsu_prf_commit_write.tag != op.dest_tag || lsu_prf_commit_write.data != op.result)
          fail($sformatf(
               "commit write of op %0d: tag %0d data %h, expected %0d %h",
               op.serial_no,
               lsu_prf_commit_write.tag,
               lsu_prf_commit_write.data,
               op.dest_tag,
               op.result
               ));
        op.commit_writes++;
      end
    end
  endtask

  // Training request a load must send in C8, from the values verify gave it
  function automatic obl_train_req_t expected_train(tb_op op, bit mismatch);
    obl_train_req_t request;
    obl_ssn_t       train_ssn;
    obl_ssn_t       distance;
    train_ssn = op.ssn - op.train_gap;
    distance = op.ssn - train_ssn;
    request = '0;
    request.valid = 1'b1;
    request.pc = op.pc;
    request.history = op.history;
    request.dependence = op.train_logged && int'(distance) <= 127;
    request.distance = obl_dist_t'(distance);
    request.bypassed = op.outcome inside {OBL_OUTCOME_DIRECT, OBL_OUTCOME_EXTRACT};
    request.bypass_correct = request.bypassed && !mismatch;
    return request;
  endfunction

  // Only plain loads with a destination are checked by verify and train
  function automatic bit trains(tb_op op);
    return op.kind == OBL_KIND_LOAD && op.dest_valid;
  endfunction

  // Training requests and direct-bypass retires of this C8 cycle
  task automatic check_train(int n);
    obl_train_req_t expected  [COMMIT_LOAD_LANES];
    obl_free_t      bypass    [COMMIT_LOAD_LANES];
    bit             from_flush[COMMIT_LOAD_LANES];
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      expected[l]   = '0;
      bypass[l]     = '0;
      from_flush[l] = 0;
    end
    for (int i = 0; i < n; i++) begin
      tb_op op;
      op = stream[i];
      if (trains(op)) expected[op.lane] = expected_train(op, 1'b0);
      if (is_load_kind(op) && op.outcome == OBL_OUTCOME_DIRECT) begin
        bypass[op.lane].valid = 1'b1;
        bypass[op.lane].tag   = op.dest_tag;
      end
    end
    if (lsu_core_flush_c8.valid && lsu_core_flush_c8.cause == OBL_FLUSH_MISSPEC &&
        n < entered_count && trains(
            stream[n]
        )) begin
      expected[stream[n].lane]   = expected_train(stream[n], 1'b1);
      from_flush[stream[n].lane] = 1;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      obl_train_req_t got;
      got = cmt_pred_train_c8[l];
      if (got.valid != expected[l].valid || (got.valid && got != expected[l]))
        fail($sformatf(
             "train lane %0d: got %0d pc %h hist %h dep %0d dist %0d byp %0d ok %0d, expected %0d pc %h hist %h dep %0d dist %0d byp %0d ok %0d",
             l,
             got.valid,
             got.pc,
             got.history,
             got.dependence,
             got.distance,
             got.bypassed,
             got.bypass_correct,
             expected[l].valid,
             expected[l].pc,
             expected[l].history,
             expected[l].dependence,
             expected[l].distance,
             expected[l].bypassed,
             expected[l].bypass_correct
             ));
      if (cmt_ren_bypass_retire_c8[l].valid != bypass[l].valid ||
          (bypass[l].valid && cmt_ren_bypass_retire_c8[l].tag != bypass[l].tag))
        fail($sformatf(
             "bypass retire lane %0d: got %0d/%0d, expected %0d/%0d",
             l,
             cmt_ren_bypass_retire_c8[l].valid,
             cmt_ren_bypass_retire_c8[l].tag,
             bypass[l].valid,
             bypass[l].tag
             ));
      if (expected[l].valid) begin
        if (from_flush[l]) trains_misspec++;
        else trains_retire++;
        if (expected[l].dependence) trains_dependence++;
      end
      if (bypass[l].valid) bypass_retires++;
    end
  endtask

  // A deferred load retires 4 cycles after the cycle that follows its last
  // answer (its commit write), unless verify held the pipeline since. One
  // that entered an empty pipeline with the SB empty sends its first read in
  // its second C4 cycle, or without a destination leaves C4 in its third C4
  // cycle and retires 9 cycles after entry.
  task automatic check_deferred_retire(tb_op op);
    deferred_done[split(op)]++;
    if (crosses_page(op)) deferred_page_crossings++;
    if (!op.dest_valid) deferred_no_dest++;
    if (op.sb_waited) deferred_sb_waits++;
    if (op.performed && hold_count == op.answer_holds && cycle != op.answer_cycle + 5)
      fail($sformatf(
           "deferred op %0d retired in cycle %0d, answer in %0d",
           op.serial_no,
           cycle,
           op.answer_cycle
           ));
    if (op.quiet_entry && !op.dest_valid) begin
      deferred_timed++;
      if (cycle != op.enter_cycle + 9)
        fail($sformatf(
             "deferred op %0d without a destination entered in cycle %0d and retired in %0d",
             op.serial_no,
             op.enter_cycle,
             cycle
             ));
    end else if (op.quiet_entry) begin
      deferred_timed++;
      if (op.first_read_cycle != op.enter_cycle + 4)
        fail($sformatf(
             "deferred op %0d entered in cycle %0d and read first in %0d",
             op.serial_no,
             op.enter_cycle,
             op.first_read_cycle
             ));
    end
  endtask

  // A split load leaves C4 in the cycle after the answer that completes it, and
  // retires or is flushed at C8 4 cycles later unless verify held since
  function automatic void check_split_timing(tb_op op);
    if (is_load_kind(
            op
        ) && !is_deferred(
            op
        ) && op.checked_cycle >= 0 && hold_count == op.checked_holds &&
            cycle != op.checked_cycle + 5)
      fail($sformatf(
           "split load op %0d left C8 in cycle %0d, last answer in %0d",
           op.serial_no,
           cycle,
           op.checked_cycle
           ));
  endfunction

  // Retire, releases and flush
  task automatic check_retire_and_flush();
    int n;
    int stores;
    int loads;
    bit fence_pulse;
    bit serial_fence;
    n = 0;
    for (int i = 0; i < COMMIT_WIDTH; i++) n += lsu_rob_retire_c8.valid[i];
    if (lsu_rob_retire_c8.valid != COMMIT_WIDTH'((1 << n) - 1)) fail("retire mask not contiguous");
    if (n > entered_count) begin
      fail("retire of ops that never entered");
      n = entered_count;
    end
    stores = 0;
    loads = 0;
    fence_pulse = 0;
    serial_fence = 0;
    if (n > 0) begin
      int group;
      int group_size;
      if (lsu_rob_retire_c8.rob_id != rob_of(0)) fail("retire rob_id is not the head");
      group = stream[0].group;
      group_size = 0;
      for (int i = 0; i < entered_count; i++) if (stream[i].group == group) group_size++;
      if (stream[0].group_pos != 0) fail("retire does not start a group");
      if (n != group_size && !lsu_core_flush_c8.valid) begin
        // C2 cut: the first op left behind did not fit beside the retired ones
        int   load_lanes;
        int   store_lanes;
        bit   fits;
        tb_op next;
        load_lanes  = 0;
        store_lanes = 0;
        for (int i = 0; i < n; i++) begin
          if (is_load_kind(stream[i])) load_lanes += 1 + int'(split(stream[i]));
          if (is_store_kind(stream[i])) store_lanes += 1 + int'(split(stream[i]));
        end
        next = stream[n];
        fits = !(is_load_kind(next) && split(next) && next.dest_valid) &&
            !(is_load_kind(next) && load_lanes + 1 + int'(split(next)) > COMMIT_LOAD_LANES) &&
            !(is_store_kind(next) &&
              (store_lanes + 1 + int'(split(next)) > COMMIT_STORE_LANES || next.room_tight));
        if (fits)
          fail($sformatf(
               "partial group retired without a flush or a cut before op %0d", next.serial_no));
        group_cuts++;
        for (int i = n; i < entered_count; i++) begin
          if (stream[i].group == group) begin
            stream[i].group = group_next;
            stream[i].group_pos -= n;
          end
        end
        group_next++;
      end
      if (stream[0].enter_cycle >= 0 && cycle - stream[0].enter_cycle == 7) latency_checked++;
      for (int i = 0; i < n; i++) begin
        tb_op  op;
        string why;
        op = stream[i];
        if (op.group != group) fail("retire crosses a group");
        if (!retire_allowed(op, why)) fail($sformatf("op %0d retired: %s", op.serial_no, why));
        if (cmt_ren_release_c8[i].valid != op.dest_valid ||
            (op.dest_valid && cmt_ren_release_c8[i].tag != op.prev_tag))
          fail("previous-tag release");
        if (is_store_kind(op)) begin
          stores++;
          if (!op.written && !(op.kind == OBL_KIND_SC && op.sc_fail))
            fail($sformatf("store op %0d retired without its C7 write", op.serial_no));
        end
        if (is_atomic(op)) atomics_done[op.kind==OBL_KIND_LR?0 : (op.kind==OBL_KIND_SC?1 : 2)]++;
        if (is_deferred(op)) check_deferred_retire(op);
        check_split_timing(op);
        if (is_load_kind(op)) begin
          bit extract;
          loads++;
          extract = cmt_ren_release_c8[COMMIT_WIDTH+op.lane].valid;
          if (is_atomic(op)) extract = 0;
          if (extract != op.extract_valid ||
              (extract && cmt_ren_release_c8[COMMIT_WIDTH+op.lane].tag != op.extract_tag))
            fail("extract release");
        end
        if (fence_writes(op)) fence_pulse = 1;
        if (is_serial(op) && op.kind == OBL_KIND_FENCE) serial_fence = 1;
      end
    end
    for (int i = n; i < COMMIT_WIDTH; i++)
      if (cmt_ren_release_c8[i].valid) fail("release without retire");
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      bit expected;
      expected = 0;
      for (int i = 0; i < n; i++)
      if (is_load_kind(stream[i]) && stream[i].lane == l && stream[i].extract_valid) expected = 1;
      if (cmt_ren_release_c8[COMMIT_WIDTH+l].valid != expected) fail("extract release valid");
    end
    if (cmt_all_store_retire_c8 != 2'(stores) || cmt_csr_stores_retired != 2'(stores))
      fail("store retire count");
    if (cmt_csr_loads_retired != 2'(loads)) fail("load retire count");
    if (cmt_sb_fence != fence_pulse) fail("cmt_sb_fence");
    if (cmt_all_flush_c8 != lsu_core_flush_c8) fail("flush copies differ");
    if (cmt_csr_flush != lsu_core_flush_c8.valid) fail("flush counter event");
    if (cmt_csr_misspec != (lsu_core_flush_c8.valid && lsu_core_flush_c8.cause == OBL_FLUSH_MISSPEC))
      fail("misspec event");
    if (cmt_csr_reexec_miss != (lsu_core_flush_c8.valid && lsu_core_flush_c8.cause == OBL_FLUSH_REEXEC))
      fail("reexec miss event");
    check_train(n);

    retired_ops += n;
    retired_stores += stores;
    retired_loads += loads;
    if (fence_pulse) fence_pulses++;
    for (int i = 0; i < n; i++) void'(stream.pop_front());
    entered_count -= n;
    rob_head = (rob_head + n) % ROB_IDS;
    ssn_commit_model += obl_ssn_t'(stores);
    if (serial_fence) fence_wait = 1;

    if (lsu_core_flush_c8.valid) begin
      obl_flush_t flush;
      tb_op       op;
      string      why;
      flush = lsu_core_flush_c8;
      flushes[flush.cause]++;
      if (entered_count > 0 && is_deferred(stream[0]) && flush.cause == OBL_FLUSH_EXCEPTION)
        deferred_faults++;
      if (entered_count == 0) begin
        fail("flush with nothing in flight");
        return;
      end
      op = stream[0];
      if (flush.cause == OBL_FLUSH_MISSPEC) check_split_timing(op);
      if (flush.rob_id != rob_of(0))
        fail($sformatf("flush rob_id %0d, expected %0d", flush.rob_id, rob_of(0)));
      if (flush.redirect_pc != op.pc) fail("flush redirect_pc");
      if (flush.cause == OBL_FLUSH_INTERRUPT) begin
        if (op.group_pos != 0) fail("interrupt not at the first op of a group");
        if (is_deferred(op)) fail($sformatf("interrupt flushed deferred op %0d", op.serial_no));
        if (!irq_at_last_move) fail("interrupt without a request");
        if (n != 0) fail("interrupt with a retire");
        if (op.performed) fail("interrupt flushed a performed LR, SC or AMO");
        if (flush.exc_tval != '0) fail("interrupt tval");
        irq_clear = 1;
      end else begin
        if (!flush_allowed(op, flush, why)) begin
          fail($sformatf(
               "flush %s/%0d/%h from op %0d: %s",
               flush.cause.name(),
               flush.exc_cause,
               flush.exc_tval,
               op.serial_no,
               why
               ));
        end
      end
      for (int i = 0; i < entered_count; i++) begin
        if (stream[i].written)
          fail($sformatf("flushed store op %0d was written", stream[i].serial_no));
        stream[i].refresh();
      end
      entered_count = 0;
      if (flush.cause == OBL_FLUSH_EXCEPTION) begin
        // The trap handler takes the place of the faulting op
        void'(stream.pop_front());
      end else begin
        op.verdict_plan = 0;
        // The refetched load completes deferred, unless it bypasses
        if (flush.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC} && op.kind == OBL_KIND_LOAD &&
            op.outcome inside {OBL_OUTCOME_NORMAL, OBL_OUTCOME_DELAYED}) begin
          op.deferred = 1'b1;
          refetches++;
        end
      end
      for (int stage = 0; stage < 3; stage++) begin
        for (int l = 0; l < COMMIT_LOAD_LANES; l++) verify_stage[stage][l].valid = 0;
        for (int s = 0; s < COMMIT_STORE_LANES; s++) store_stage[stage][s].valid = 0;
      end
      retry_hold = 0;
    end
  endtask

  // Admission
  task automatic check_admission();
    int count;
    int expected;
    int loads;
    int stores;
    int room_lanes;
    count = int'(lsu_rob_commit_count_c1);
    expected = expected_admit;
    // Split stores ahead take two entries each from C3 on, which the
    // testbench cannot place in a stage, so the count may lie between the two
    // ways of counting them.
    if (!(count <= expected && count >= expected_admit_low) &&
        !(count == 0 && (tlb_window > 0 || cut_hold))) begin
      fail($sformatf("admitted %0d ops, expected %0d to %0d", count, expected_admit_low, expected));
    end
    if (count == 0 && expected > 0 && cut_hold) cut_waits++;
    if (count > presented_count) begin
      fail("admitted more ops than presented");
      count = presented_count;
    end
    if (fence_wait && !sb_empty && presented_count > 0) fence_blocked_cycles++;
    loads = 0;
    stores = 0;
    room_lanes = store_lanes_in_flight();
    for (int i = 0; i < count; i++) begin
      tb_op op;
      op = stream[entered_count+i];
      if (is_store_kind(op)) room_lanes += 2;
    end
    for (int i = 0; i < count; i++) begin
      tb_op op;
      op = stream[entered_count+i];
      op.entered = 1;
      op.group = group_next;
      op.group_pos = i;
      op.enter_cycle = cycle;
      op.room_tight = int'(sb_cmt_free_count) < room_lanes;
      op.quiet_entry = is_deferred(op) && entered_count == 0 && sb_occupancy == 0 &&
          op.forced_misses == 0 && op.atomic_misses == 0 && pct_tlb_miss == 0 && pct_hold == 0 &&
          !op.exc_valid && op.fault_kind == 0 && !(split(op) && op.fault_high_kind != 0);
      op.c1_lane = is_load_kind(op) ? loads : (is_store_kind(op) ? stores : -1);
      op.lane = op.c1_lane;
      if (is_load_kind(op)) loads++;
      if (is_store_kind(op)) stores++;
      if (is_store_kind(op) && svw_cmt_store_hold) fail("store admitted during the SSN hold");
      // Register read tags by lane
      if (is_load_kind(op)) begin
        if (lsu_prf_commit_read_tag_c1[4+2*op.c1_lane] != op.base_tag ||
            lsu_prf_commit_read_tag_c1[5+2*op.c1_lane] != op.dest_tag)
          fail("load lane read tags");
      end
      if (is_store_kind(op)) begin
        if (lsu_prf_commit_read_tag_c1[2*op.c1_lane] != op.base_tag ||
            lsu_prf_commit_read_tag_c1[2*op.c1_lane+1] != op.data_tag)
          fail("store lane read tags");
      end
    end
    if (svw_cmt_store_hold) store_hold_cycles++;
    if (count > 0) begin
      group_next++;
      if (first_entry_cycle < 0) first_entry_cycle = cycle;
      last_entry_cycle = cycle;
      entered_ops += count;
      if (count == COMMIT_WIDTH) full_groups++;
    end
    entered_count += count;
  endtask

  // Sample the outputs of this cycle and advance the model past the edge
  task automatic sample_and_update();
    bit move;
    expected_admit = expected_count(0);
    expected_admit_low = expected_count(1);
    cut_hold = cut_possible();
    if (trace) begin
      $display(
          "[%0d] hold %0d count %0d/%0d presented %0d retire %b flush %0d/%s writes %0d%0d sb %0d free %0d empty %0d fence_wait %0d irq %0d",
          cycle, ver_cmt_hold, lsu_rob_commit_count_c1, expected_admit, presented_count,
          lsu_rob_retire_c8.valid, lsu_core_flush_c8.valid, lsu_core_flush_c8.cause.name(),
          cmt_sb_write_c7[0].valid, cmt_sb_write_c7[1].valid, sb_occupancy, sb_cmt_free_count,
          sb_empty, fence_wait, core_lsu_irq);
    end
    check_verify_ports();
    check_writes();
    check_commit_port();

    // Lookups answered next cycle
    for (int p = 0; p < COMMIT_TLB_PORTS; p++) begin
      tlb_pending[p] = lsu_tlb_commit_req_c3[p];
      tlb_pending_op[p] = null;
      if (lsu_tlb_commit_req_c3[p].valid) begin
        if (lsu_tlb_commit_req_c3[p].is_store != (p >= COMMIT_LOAD_LANES)) fail("DTLB is_store");
        if (op_by_vpn.exists(lsu_tlb_commit_req_c3[p].vpn)) begin
          tlb_pending_op[p] = op_by_vpn[lsu_tlb_commit_req_c3[p].vpn];
          if (!tlb_pending_op[p].entered) fail("DTLB lookup for an op not in the pipeline");
          else if ((p < COMMIT_LOAD_LANES) != is_load_kind(tlb_pending_op[p]))
            fail("DTLB lookup on the wrong port");
        end else begin
          fail("DTLB lookup of an unknown page");
        end
      end
    end
    read_tag_pending = lsu_prf_commit_read_tag_c1;

    move = !ver_cmt_hold && !lsu_core_flush_c8.valid;

    // Ops that leave C4 take no further lookup
    if (move) begin
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        int index;
        index = cmt_ver_load_c4[l].valid ? index_of_rob(cmt_ver_load_c4[l].rob_id) : -1;
        if (index >= 0) stream[index].left_c4 = 1;
      end
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        int index;
        index = cmt_ver_store_c4[s].valid ? index_of_rob(cmt_ver_store_c4[s].rob_id) : -1;
        if (index >= 0) stream[index].left_c4 = 1;
      end
    end

    // Verify model stages
    if (move) begin
      for (int stage = 2; stage > 0; stage--) begin
        verify_stage[stage] = verify_stage[stage-1];
        store_stage[stage]  = store_stage[stage-1];
      end
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        verify_stage[0][l].valid = cmt_ver_load_c4[l].valid;
        verify_stage[0][l].fault = cmt_ver_load_c4[l].fault;
        verify_stage[0][l].oldest = cmt_ver_load_c4[l].oldest;
        verify_stage[0][l].presented = 0;
        verify_stage[0][l].high = cmt_ver_load_c4[l].split_high;
        verify_stage[0][l].op = null;
        if (cmt_ver_load_c4[l].valid) begin
          int index;
          index = index_of_rob(cmt_ver_load_c4[l].rob_id);
          if (index >= 0) verify_stage[0][l].op = stream[index];
          else verify_stage[0][l].valid = 0;
        end
      end
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        store_stage[0][s].valid  = cmt_ver_store_c4[s].valid;
        store_stage[0][s].access = cmt_ver_store_c4[s];
      end
    end

    check_retire_and_flush();
    check_admission();

    // Store buffer
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      if (cmt_sb_write_c7[s].valid && !(sb_occupancy > 0 && !cmt_sb_write_c7[s].no_merge && chance(
              pct_merge
          )))
        sb_occupancy++;
    end
    if (sb_occupancy > SB_ENTRIES) fail("store buffer overflow");
    for (int d = 0; d < 2; d++) if (sb_occupancy > 0 && chance(pct_drain)) sb_occupancy--;
    if (fence_wait && sb_empty) fence_wait = 0;
    if (tlb_window > 0) tlb_window--;
    if (!ver_cmt_hold) irq_at_last_move = core_lsu_irq;
    if (ver_cmt_hold) hold_count++;
    // Only the oldest op is sure to have reached C4 three cycles after entry
    if (entered_count > 0 && is_deferred(stream[0])) begin
      tb_op oldest;
      oldest = stream[0];
      if (oldest.entered && !oldest.performed && cycle >= oldest.enter_cycle + 3)
        oldest.sb_waited = oldest.sb_waited || sb_occupancy > 0;
    end
  endtask

  // Reset in the middle of traffic: the core restarts with a new stream
  task automatic do_reset(int cycles);
    rst_ni = 1'b0;
    if (resets_done > 0) begin
      stream.delete();
      op_by_vpn.delete();
    end
    entered_count = 0;
    rob_head = 0;
    ssn_commit_model = '0;
    sb_occupancy = 0;
    fence_wait = 0;
    tlb_window = 0;
    retry_hold = 0;
    core_lsu_irq = 1'b0;
    irq_at_last_move = 0;
    tlb_pending = '0;
    l1_pending_op = null;
    store_hold_left = 0;
    for (int stage = 0; stage < 3; stage++) begin
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) verify_stage[stage][l].valid = 0;
      for (int s = 0; s < COMMIT_STORE_LANES; s++) store_stage[stage][s].valid = 0;
    end
    for (int c = 0; c < cycles; c++) begin
      @(posedge clk_i);
      #1;
      drive_inputs();
      @(negedge clk_i);
      if (lsu_rob_commit_count_c1 != '0 || lsu_rob_retire_c8.valid != '0 ||
          lsu_core_flush_c8.valid || cmt_sb_write_c7[0].valid || cmt_sb_write_c7[1].valid ||
          cmt_ver_load_c4[0].valid || cmt_ver_load_c4[1].valid || cmt_sb_fence ||
          lsu_tlb_commit_req_c3[0].valid || cmt_ren_release_c8[0].valid ||
          cmt_pred_train_c8[0].valid || cmt_pred_train_c8[1].valid ||
          cmt_ren_bypass_retire_c8[0].valid || cmt_ren_bypass_retire_c8[1].valid)
        fail("output active during reset");
      cycle++;
    end
    for (int i = 0; i < stream.size(); i++) stream[i].ready_cycle = -1;
    @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    cycles_since_reset = 0;
    resets_done++;
    drive_inputs();
    @(negedge clk_i);
    sample_and_update();
    cycle++;
    cycles_since_reset++;
  endtask

  // Directed streams
  function automatic void push(tb_op op);
    stream.push_back(op);
  endfunction

  function automatic tb_op directed_op(obl_kind_e kind, obl_size_e size, int offset);
    tb_op op;
    op = make_op(kind);
    op.size = size;
    op.exc_valid = 0;
    op.fault_kind = 0;
    op.fault_high_kind = 0;
    op.verdict_plan = 0;
    op.atomic_misses = 0;
    op.keep_address = 1;
    op.vaddr[2:0] = 3'(offset);
    if (is_atomic(op)) op.dest_valid = 1'b1;
    preg_value[op.dest_tag] = load_value({64'h0, $urandom, $urandom}, 0, op);
    return op;
  endfunction

  // Split loads and stores: alone, two in a group (cut), across a page, a
  // fault on the high page only, and a mismatch of the high half only
  task automatic build_split();
    tb_op op;
    for (int round = 0; round < 8; round++) begin
      case (round)
        0: begin
          push(directed_op(OBL_KIND_LOAD, OBL_SIZE_D, 5));
          push(directed_op(OBL_KIND_STORE, OBL_SIZE_W, 6));
        end
        1: begin
          push(directed_op(OBL_KIND_LOAD, OBL_SIZE_W, 6));
          push(directed_op(OBL_KIND_LOAD, OBL_SIZE_D, 0));
        end
        2: begin
          push(directed_op(OBL_KIND_STORE, OBL_SIZE_D, 3));
          push(directed_op(OBL_KIND_STORE, OBL_SIZE_B, 2));
        end
        3: begin
          op = directed_op(OBL_KIND_STORE, OBL_SIZE_H, 7);
          op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
          push(op);
          op = directed_op(OBL_KIND_LOAD, OBL_SIZE_D, 1);
          op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
          push(op);
        end
        4: begin
          op = directed_op(OBL_KIND_LOAD, OBL_SIZE_D, 4);
          op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
          op.fault_high_kind = 1;
          push(op);
        end
        5: begin
          op = directed_op(OBL_KIND_STORE, OBL_SIZE_W, 5);
          op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
          op.fault_kind = 2;
          op.fault_high_kind = 1;
          push(op);
        end
        6: begin
          op = directed_op(OBL_KIND_LOAD, OBL_SIZE_H, 7);
          op.dest_valid = 1'b1;
          op.verdict_plan = 1;
          op.half_plan = 2;
          push(op);
        end
        default: begin
          push(directed_op(OBL_KIND_LOAD, OBL_SIZE_D, 2));
          push(directed_op(OBL_KIND_STORE, OBL_SIZE_D, 7));
          push(directed_op(OBL_KIND_LOAD, OBL_SIZE_W, 0));
          push(directed_op(OBL_KIND_STORE, OBL_SIZE_H, 7));
        end
      endcase
      for (int i = 0; i < 2; i++) begin
        op = make_op(OBL_KIND_OTHER);
        op.exc_valid = 0;
        push(op);
      end
    end
  endtask

  // LR behind a store (it waits for the SB to drain), SC, every AMO op in
  // both sizes, a misaligned AMO, an LR that misses L1 twice, and an
  // interrupt raised while a performed AMO is on its way to retire
  task automatic build_atomic();
    tb_op op;
    push(directed_op(OBL_KIND_STORE, OBL_SIZE_D, 0));
    push(directed_op(OBL_KIND_LR, OBL_SIZE_D, 0));
    push(directed_op(OBL_KIND_SC, OBL_SIZE_D, 0));
    for (int a = 0; a < 9; a++) begin
      for (int size = 0; size < 2; size++) begin
        op = directed_op(OBL_KIND_AMO, size == 0 ? OBL_SIZE_W : OBL_SIZE_D, size == 0 ? 4 : 0);
        op.amo_op = obl_amo_op_e'(a);
        push(op);
        push(directed_op(OBL_KIND_STORE, OBL_SIZE_W, 0));
      end
    end
    for (int i = 0; i < 4; i++) begin
      push(directed_op(OBL_KIND_LR, OBL_SIZE_W, 4));
      push(directed_op(OBL_KIND_SC, OBL_SIZE_W, 4));
    end
    push(directed_op(OBL_KIND_AMO, OBL_SIZE_W, 2));
    op = directed_op(OBL_KIND_LR, OBL_SIZE_D, 0);
    op.atomic_misses = 2;
    push(op);
    op = directed_op(OBL_KIND_AMO, OBL_SIZE_D, 0);
    op.irq_trigger = 1;
    push(op);
    for (int i = 0; i < 12; i++) begin
      op = make_op(OBL_KIND_OTHER);
      op.exc_valid = 0;
      push(op);
    end
  endtask

  function automatic tb_op deferred_op(obl_size_e size, int offset, bit is_unsigned = 0,
                                       bit is_fp = 0);
    tb_op op;
    op = directed_op(OBL_KIND_LOAD, size, offset);
    make_deferred(op);
    op.miss_half = 0;
    op.dest_valid = 1'b1;
    op.is_fp = is_fp;
    op.is_unsigned = is_unsigned && !is_fp;
    preg_value[op.dest_tag] = load_value({64'h0, $urandom, $urandom}, 0, op);
    return op;
  endfunction

  // Deferred load that crosses a line or a page
  function automatic tb_op deferred_crossing(obl_size_e size, int offset, bit page);
    tb_op op;
    op = deferred_op(size, offset, 1'($urandom), 1'b0);
    if (page) op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
    else op.vaddr[LINE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
    return op;
  endfunction

  // Split load with a destination, compared at C4
  function automatic tb_op split_check(int offset, bit page);
    tb_op op;
    op = directed_op(OBL_KIND_LOAD, OBL_SIZE_D, offset);
    op.dest_valid = 1'b1;
    if (page) op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
    return op;
  endfunction

  // Commit-port misses of split loads and deferred loads across a granule:
  // the low half only, the high half only, both halves, and two other cores
  // that each write one of the two lines and take it back after every hit.
  // A split load whose low half mismatches while its high half misses is
  // flushed and comes back deferred.
  task automatic build_split_miss();
    tb_op op;
    for (int half = 1; half <= 3; half++) begin
      op = split_check(3 + half, half == 3);
      op.atomic_misses = 1;
      op.miss_half = half % 3;
      push(op);
      push_plain_group();
    end
    for (int low_absent = 0; low_absent < 2; low_absent++) begin
      op = split_check(5, low_absent == 1);
      op.steal_limit = 8;
      op.low_absent = 1'(low_absent);
      push(op);
      push_plain_group();
      op = deferred_crossing(OBL_SIZE_W, 6, low_absent == 0);
      op.steal_limit = 8;
      op.low_absent = 1'(low_absent);
      push(op);
      push_plain_group();
    end
    op = split_check(2, 1'b0);
    op.verdict_plan = 1;
    op.half_plan = 1;
    op.atomic_misses = 1;
    op.miss_half = 2;
    push(op);
    push_plain_group();
  endtask

  // An older group of a load, a store and another op, still in the pipeline
  // when the next op enters
  function automatic void push_plain_group();
    tb_op op;
    push(directed_op(OBL_KIND_LOAD, OBL_SIZE_W, 0));
    push(directed_op(OBL_KIND_STORE, OBL_SIZE_W, 4));
    op = make_op(OBL_KIND_OTHER);
    op.exc_valid = 0;
    push(op);
  endfunction

  // Deferred loads: one test per case. Each load is checked on the commit
  // port and its commit write, and each test checks that its case happened.
  task automatic build_deferred();
    tb_op op;
    case (test_name)
      "deferred_single": begin
        // Every size, signed and unsigned, within one granule. Every other
        // load waits behind an older group, and one meets an interrupt.
        for (int size = 0; size < 4; size++) begin
          for (int is_unsigned = 0; is_unsigned < 2; is_unsigned++) begin
            op = deferred_op(
                obl_size_e'(size),
                GRANULE_BYTES - (1 << size) - is_unsigned * (size < 3),
                1'(is_unsigned)
            );
            op.irq_trigger = size == 3 && is_unsigned == 1;
            if (is_unsigned == 1) push_plain_group();
            push(op);
          end
        end
        for (int i = 0; i < 4; i++) push_plain_group();
      end
      "deferred_split": begin
        // Across a granule, a line and a page, FP across a page
        push(deferred_op(OBL_SIZE_D, 5, 1'b0));
        push(deferred_op(OBL_SIZE_W, 6, 1'b1));
        push_plain_group();
        push(deferred_op(OBL_SIZE_H, 7, 1'b0));
        push(deferred_crossing(OBL_SIZE_D, 1, 1'b0));
        push_plain_group();
        push(deferred_crossing(OBL_SIZE_D, 4, 1'b1));
        op = deferred_crossing(OBL_SIZE_W, 5, 1'b1);
        op.is_fp = 1'b1;
        op.is_unsigned = 1'b0;
        push(op);
        push_plain_group();
      end
      "deferred_fault": begin
        // Own exception, page fault, access fault, a page fault of the high
        // page only and an access fault of a load across a granule. Each is
        // taken at C8, and a clean deferred load follows.
        op = deferred_op(OBL_SIZE_D, 0);
        op.exc_valid = 1'b1;
        op.exc_cause = OBL_EXC_LOAD_ACCESS;
        push_plain_group();
        push(op);
        op = deferred_op(OBL_SIZE_W, 4);
        op.fault_kind = 1;
        push(op);
        push_plain_group();
        op = deferred_op(OBL_SIZE_H, 2);
        op.fault_kind = 2;
        push(op);
        op = deferred_crossing(OBL_SIZE_D, 3, 1'b1);
        op.fault_high_kind = 1;
        push(op);
        op = deferred_op(OBL_SIZE_D, 6);
        op.fault_kind = 2;
        push(op);
        push(deferred_op(OBL_SIZE_W, 0));
        push_plain_group();
      end
      "deferred_miss": begin
        // Misses of one granule, of both granules, of the low one and of the
        // high one only
        op = deferred_op(OBL_SIZE_D, 0);
        op.atomic_misses = 2;
        push(op);
        for (int half = 0; half < 3; half++) begin
          op = deferred_op(OBL_SIZE_W, 6);
          op.atomic_misses = 1;
          op.miss_half = half;
          push_plain_group();
          push(op);
        end
        op = deferred_op(OBL_SIZE_B, 3, 1'b1);
        op.atomic_misses = 1;
        push(op);
        push_plain_group();
      end
      "deferred_nodest": begin
        // Without a destination the loads read nothing and write nothing, in
        // one granule, across a granule and across a line. A miss planned
        // for one of them is never taken.
        op = deferred_op(OBL_SIZE_B, 1);
        op.dest_valid = 1'b0;
        push(op);
        op = deferred_op(OBL_SIZE_D, 4);
        op.dest_valid = 1'b0;
        push_plain_group();
        push(op);
        op = deferred_op(OBL_SIZE_D, 0);
        op.dest_valid = 1'b0;
        op.atomic_misses = 1;
        push(op);
        op = deferred_crossing(OBL_SIZE_D, 3, 1'b0);
        op.dest_valid = 1'b0;
        push(op);
        push(deferred_op(OBL_SIZE_H, 2));
        push_plain_group();
      end
      "deferred_sb": begin
        // Older stores are still in the SB when the load reaches C4
        for (int round = 0; round < 4; round++) begin
          for (int i = 0; i < 4; i++) push(directed_op(OBL_KIND_STORE, OBL_SIZE_D, 0));
          push(deferred_op(obl_size_e'(round), 0, 1'($urandom)));
        end
        push_plain_group();
      end
      "deferred_tlb": begin
        // DTLB misses before the load is the oldest op, then as the oldest
        // op, for one granule, across a granule and across a page
        op = deferred_op(OBL_SIZE_D, 0);
        op.forced_misses = 2;
        push_plain_group();
        push(op);
        op = deferred_op(OBL_SIZE_W, 6);
        op.forced_misses = 1;
        push_plain_group();
        push(op);
        op = deferred_crossing(OBL_SIZE_H, 7, 1'b1);
        op.forced_misses = 3;
        push(op);
        push_plain_group();
      end
      default: begin
        // Random sizes, offsets, signs and FP loads. The first four cross a
        // page, and more may.
        for (int i = 0; i < 40; i++) begin
          obl_size_e size;
          size = i < 4 ? obl_size_e'(1 + i % 3) : obl_size_e'($urandom % 4);
          op = deferred_op(
              size,
              i < 4 ? 7 : $urandom % GRANULE_BYTES,
              1'($urandom),
              size != OBL_SIZE_B && chance(
                  35)
          );
          if (i < 4 || chance(20)) op.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] = '1;
          if (chance(50)) push_plain_group();
          push(op);
        end
        push_plain_group();
      end
    endcase
  endtask

  task automatic build_directed();
    tb_op op;
    stop_presenting = 1;
    if (test_name == "r5") begin
      // Misspeculation, page fault and interrupt, each with a store one group
      // behind. The store must not be written, and must be written once after
      // the refetch.
      for (int round = 0; round < 3; round++) begin
        op = make_op(OBL_KIND_LOAD);
        op.size = OBL_SIZE_D;
        op.vaddr[2:0] = 3'd0;
        preg_value[op.base_tag] = op.vaddr - {{52{op.imm[IMM_W-1]}}, op.imm};
        op.exc_valid = 0;
        op.dest_valid = 1'b1;
        op.fault_kind = round == 1 ? 1 : 0;
        op.verdict_plan = round == 0 ? 1 : 0;
        push(op);
        for (int i = 0; i < 5; i++) begin
          op = make_op(OBL_KIND_OTHER);
          op.exc_valid = 0;
          push(op);
        end
        for (int i = 0; i < 2; i++) begin
          op = make_op(OBL_KIND_STORE);
          op.size = OBL_SIZE_W;
          op.vaddr[2:0] = 3'd4;
          op.irq_trigger = round == 2 && i == 0;
          push(op);
        end
        for (int i = 0; i < 10; i++) begin
          op = make_op(OBL_KIND_OTHER);
          op.exc_valid = 0;
          push(op);
        end
      end
    end else if (test_name == "fence") begin
      // A store, a fence, a store and a load in one group. Round 0 has a full
      // fence, which is alone and makes the load wait for an empty SB. Rounds
      // 1 and 2 have a store fence and FENCE.TSO, which only keep the younger
      // store from merging. Round 3 has a fence without writes before it.
      // Round 4 has fence o,i, where O counts as a write and I as a read.
      for (int round = 0; round < 5; round++) begin
        op = make_op(OBL_KIND_STORE);
        push(op);
        op = make_op(OBL_KIND_FENCE);
        op.fence_pred = round == 1 ? 4'b0001 : (round == 3 ? 4'b0010 :
                                                (round == 4 ? 4'b0100 : 4'b0011));
        op.fence_succ = round == 1 ? 4'b0001 : (round == 4 ? 4'b1000 : 4'b0011);
        op.fence_tso = round == 2;
        push(op);
        op = make_op(OBL_KIND_STORE);
        push(op);
        op = make_op(OBL_KIND_LOAD);
        push(op);
        for (int i = 0; i < 2; i++) push(make_op(OBL_KIND_OTHER));
      end
    end else if (test_name == "tlb") begin
      // The oldest op misses three times and must not be flushed. A later
      // miss of an op that is not oldest is flushed with OBL_FLUSH_TLB_MISS.
      for (int round = 0; round < 4; round++) begin
        op = make_op(OBL_KIND_LOAD);
        op.exc_valid = 0;
        op.fault_kind = 0;
        op.verdict_plan = 0;
        op.forced_misses = round == 0 ? 3 : 0;
        push(op);
        op = make_op(OBL_KIND_STORE);
        op.exc_valid = 0;
        op.fault_kind = 0;
        op.forced_misses = round == 3 ? 1 : 0;
        push(op);
        for (int i = 0; i < 4; i++) begin
          op = make_op(OBL_KIND_OTHER);
          op.exc_valid = 0;
          push(op);
        end
      end
    end else if (test_name == "split") begin
      build_split();
    end else if (test_name == "atomic") begin
      build_atomic();
    end else if (test_name == "split_miss") begin
      build_split_miss();
    end else begin
      build_deferred();
    end
    for (int i = 0; i < stream.size(); i++) begin
      if (!stream[i].keep_address && crosses(stream[i])) stream[i].vaddr[2:0] = 3'd0;
      set_address(stream[i]);
    end
  endtask

  // What each deferred test must have seen, beside the checks of every cycle
  task automatic check_deferred_scenario();
    int flush_total;
    flush_total = 0;
    for (int c = 0; c < 5; c++) flush_total += flushes[c];
    case (test_name)
      "deferred_single": begin
        if (deferred_done[0] != 8 || deferred_done[1] != 0 || deferred_writes != 8)
          fail("deferred_single: expected 8 loads in one granule, each with a commit write");
        if (deferred_timed < 2) fail("deferred_single: too few loads entered an empty pipeline");
        if (irq_held_cycles == 0) fail("deferred_single: the interrupt never met a performed load");
        if (flushes[OBL_FLUSH_INTERRUPT] == 0)
          fail("deferred_single: the interrupt was never taken");
        if (flush_total != flushes[OBL_FLUSH_INTERRUPT])
          fail("deferred_single: flush other than the interrupt");
      end
      "deferred_split": begin
        if (deferred_done[1] != 6 || deferred_page_crossings != 2 || deferred_writes != 6)
          fail("deferred_split: expected 6 split loads, 2 across a page, each with a write");
        if (deferred_fp != 1) fail("deferred_split: expected one FP load across a page");
        if (flush_total != 0) fail("deferred_split: unexpected flush");
      end
      "deferred_fault": begin
        if (deferred_faults != 5 || flushes[OBL_FLUSH_EXCEPTION] != 5 || flush_total != 5)
          fail("deferred_fault: expected five exception flushes of deferred loads");
        if (deferred_done[0] + deferred_done[1] != 1 || deferred_writes != 1)
          fail("deferred_fault: expected one deferred load to retire with its write");
      end
      "deferred_miss": begin
        if (deferred_retries != 7)
          fail($sformatf("deferred_miss: %0d missed answers, 7 expected", deferred_retries));
        if (deferred_done[0] != 2 || deferred_done[1] != 3 || deferred_writes != 5)
          fail("deferred_miss: expected 2 loads in one granule and 3 split loads");
        if (flush_total != 0) fail("deferred_miss: unexpected flush");
      end
      "deferred_nodest": begin
        if (deferred_no_dest != 4 || deferred_writes != 1 || commit_writes_seen != 1)
          fail("deferred_nodest: expected 4 loads without a write and one with a write");
        if (deferred_done[0] != 3 || deferred_done[1] != 2 || deferred_retries != 0)
          fail("deferred_nodest: expected 5 deferred loads, two split, and no L1 answer");
        if (split_reads != 0) fail("deferred_nodest: a split read was made");
        if (deferred_timed == 0) fail("deferred_nodest: no load entered an empty pipeline");
        if (flushes[OBL_FLUSH_EXCEPTION] + flushes[OBL_FLUSH_MISSPEC] != 0)
          fail("deferred_nodest: unexpected flush");
      end
      "deferred_sb": begin
        if (deferred_sb_waits != 4 || deferred_done[0] != 4)
          fail($sformatf("deferred_sb: %0d of 4 loads waited for the SB", deferred_sb_waits));
        if (flush_total != 0) fail("deferred_sb: unexpected flush");
      end
      "deferred_tlb": begin
        if (deferred_tlb_waits != 6 || deferred_young_tlb == 0)
          fail($sformatf(
               "deferred_tlb: %0d DTLB misses (%0d not oldest), 6 expected",
               deferred_tlb_waits,
               deferred_young_tlb
               ));
        if (deferred_done[0] != 1 || deferred_done[1] != 2 || flush_total != 0)
          fail("deferred_tlb: expected three deferred loads without a flush");
      end
      default: begin
        if (deferred_writes != 40 || deferred_fp == 0 || deferred_negative == 0 ||
            deferred_page_crossings == 0 || deferred_done[1] == 0)
          fail("deferred_value: expected 40 writes with FP, negative, split and page cases");
        if (flush_total != 0) fail("deferred_value: unexpected flush");
      end
    endcase
  endtask

  // Main
  initial begin
    int flush_total;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    op_target = 4000;
    max_cycles = 200000;
    pct_load = 30;
    pct_store = 25;
    pct_fence = 2;
    pct_hold = 8;
    pct_tlb_miss = 3;
    pct_exc = 1;
    pct_fault = 2;
    pct_misaligned = 3;
    pct_mismatch = 3;
    pct_l1_miss = 3;
    pct_irq = 0;
    pct_not_ready = 15;
    pct_drain = 60;
    pct_merge = 30;
    pct_atomic = 2;
    pct_atomic_miss = 20;
    pct_deferred = 2;
    pct_fp = 5;
    pct_store_hold = 1;
    pct_page_cross = 10;
    pct_ver_read = 5;
    reset_every = 0;
    pattern = "";
    case (test_name)
      "throughput": begin
        pattern = "lsls";
        op_target = 1800;
        pct_hold = 0;
        pct_tlb_miss = 0;
        pct_exc = 0;
        pct_fault = 0;
        pct_misaligned = 0;
        pct_mismatch = 0;
        pct_l1_miss = 0;
        pct_not_ready = 0;
        pct_drain = 100;
        pct_merge = 0;
        pct_atomic = 0;
        pct_deferred = 0;
        pct_fp = 0;
        pct_store_hold = 0;
        pct_ver_read = 0;
      end
      "r5", "fence", "tlb", "split", "split_miss", "atomic", "deferred_single", "deferred_split",
          "deferred_fault", "deferred_miss", "deferred_nodest", "deferred_sb", "deferred_tlb",
          "deferred_value": begin
        pct_hold = 0;
        pct_tlb_miss = 0;
        pct_exc = 0;
        pct_fault = 0;
        pct_misaligned = 0;
        pct_mismatch = 0;
        pct_l1_miss = 0;
        pct_not_ready = 0;
        pct_drain = 10;
        pct_merge = 0;
        pct_irq = 0;
        pct_atomic = 0;
        pct_atomic_miss = 0;
        pct_deferred = 0;
        pct_fp = 0;
        pct_store_hold = 0;
        pct_page_cross = 0;
        pct_ver_read = 0;
        if (test_name == "fence") pct_drain = 3;
        if (test_name == "deferred_sb") pct_drain = 4;
      end
      "hold": begin
        pct_store_hold = 15;
        pct_atomic = 4;
      end
      "random": begin
        pct_irq = 1;
      end
      "stress": begin
        pct_hold = 20;
        pct_tlb_miss = 10;
        pct_exc = 3;
        pct_fault = 4;
        pct_misaligned = 5;
        pct_mismatch = 6;
        pct_l1_miss = 6;
        pct_irq = 2;
        pct_drain = 30;
        pct_fence = 5;
        pct_atomic = 4;
        pct_atomic_miss = 30;
        pct_deferred = 5;
      end
      "reset": begin
        pct_irq = 1;
        reset_every = 700;
      end
      default: begin
        $display("unknown test %s", test_name);
        $finish;
      end
    endcase
    void'($value$plusargs("ops=%d", op_target));
    trace = $test$plusargs("trace");

    errors = 0;
    first_entry_cycle = -1;
    created = 0;
    next_tag = 0;
    group_next = 0;
    cycle = 0;
    core_lsu_irq = 1'b0;
    ver_cmt_hold = 1'b0;
    ver_cmt_verdict_c7 = '0;
    rob_lsu_commit_c1 = '0;
    prf_lsu_commit_read_data_c2 = '0;
    tlb_lsu_commit_resp_c4 = '0;
    sb_cmt_free_count = (SB_INDEX_W + 1)'(SB_ENTRIES);
    sb_empty = 1'b1;
    ssn_commit_ssn = '0;
    read_tag_pending = '0;
    for (int t = 0; t < PREG_COUNT; t++) preg_value[t] = {$urandom, $urandom};
    stop_presenting = 0;

    irq_on_perform  = test_name == "atomic" || test_name == "deferred_single";
    if (test_name inside {"r5", "fence", "tlb", "split", "split_miss", "atomic"} ||
        test_name.substr(
            0, 8
        ) == "deferred_")
      build_directed();
    do_reset(4);

    while (cycle < max_cycles) begin
      @(posedge clk_i);
      #1;
      drive_inputs();
      @(negedge clk_i);
      sample_and_update();
      cycle++;
      cycles_since_reset++;
      if (reset_every > 0 && cycles_since_reset == reset_every) begin
        do_reset(2 + $urandom % 3);
        stop_presenting = 0;
      end
      if ((stop_presenting || created >= op_target) && stream.size() == 0) break;
    end
    if (stream.size() != 0)
      fail($sformatf("watchdog: %0d ops left after %0d cycles", stream.size(), cycle));

    flush_total = 0;
    for (int c = 0; c < 5; c++) flush_total += flushes[c];
    $display("test %s seed %0d: %0d cycles, %0d ops retired (%0d loads, %0d stores), %0d writes",
             test_name, seed, cycle, retired_ops, retired_loads, retired_stores, writes);
    $display("  flushes %0d: misspec %0d reexec %0d exception %0d interrupt %0d tlb_miss %0d",
             flush_total, flushes[OBL_FLUSH_MISSPEC], flushes[OBL_FLUSH_REEXEC],
             flushes[OBL_FLUSH_EXCEPTION], flushes[OBL_FLUSH_INTERRUPT],
             flushes[OBL_FLUSH_TLB_MISS]);
    $display(
        "  fence pulses %0d, fence-blocked cycles %0d, oldest DTLB misses %0d, verify retry holds %0d, resets %0d",
        fence_pulses, fence_blocked_cycles, tlb_retries, verdict_holds, resets_done);
    if (last_entry_cycle > first_entry_cycle) begin
      $display(
          "  entry: %0d ops in %0d cycles (%0.2f ops/cycle), %0d full groups, %0d groups retired 7 cycles after entry",
          entered_ops, last_entry_cycle - first_entry_cycle + 1,
          real'(entered_ops) / real'(last_entry_cycle - first_entry_cycle + 1), full_groups,
          latency_checked);
    end

    // Scenario checks of the directed tests
    if (test_name == "throughput") begin
      real rate;
      rate = real'(entered_ops) / real'(last_entry_cycle - first_entry_cycle + 1);
      if (rate < 5.9) fail($sformatf("throughput %0.2f ops/cycle, 6 expected", rate));
      if (flush_total != 0) fail("flush in the throughput test");
      if (latency_checked < retired_ops / 6 - 2) fail("groups did not retire 7 cycles after entry");
    end
    if (test_name == "r5") begin
      if (flushes[OBL_FLUSH_MISSPEC] != 1) fail("r5: expected one misspeculation flush");
      if (refetches != 1 || deferred_done[0] != 1 || deferred_writes != 1)
        fail("r5: the refetched load must retire deferred with its commit write");
      if (flushes[OBL_FLUSH_EXCEPTION] != 1) fail("r5: expected one page-fault flush");
      if (flushes[OBL_FLUSH_INTERRUPT] < 1) fail("r5: expected an interrupt flush");
      if (retired_stores != 6 || writes != 6)
        fail("r5: each store must be written and retire once");
    end
    if (test_name == "fence") begin
      if (fence_pulses != 4) fail($sformatf("fence: %0d fence pulses, 4 expected", fence_pulses));
      if (fence_blocked_cycles == 0) fail("fence: the full fence never waited for the SB");
    end
    if (test_name == "tlb") begin
      if (tlb_retries != 3) fail($sformatf("tlb: %0d oldest misses, 3 expected", tlb_retries));
      if (flushes[OBL_FLUSH_TLB_MISS] != 1) fail("tlb: expected one TLB-miss flush");
    end
    if (test_name == "reset" && resets_done < 3) fail("reset: too few resets");
    if (test_name == "split") begin
      if (split_loads < 6 || split_stores < 5 || page_crossings < 1 || group_cuts < 3)
        fail("split: too few split accesses, page crossings or cuts");
      if (flushes[OBL_FLUSH_EXCEPTION] != 2) fail("split: expected two page-fault flushes");
      if (flushes[OBL_FLUSH_MISSPEC] != 1) fail("split: expected one misspeculation flush");
    end
    if (test_name == "split_miss") begin
      // Split loads: 1 + 1 + 2 planned misses, 1 + 1 with the other cores,
      // and 1 before the mismatch flush. Deferred loads: 1 + 1 with the other
      // cores, and 1 of the refetched load.
      if (atomic_retries != 7 || deferred_retries != 3)
        fail($sformatf(
             "split_miss: %0d split and %0d deferred misses, 7 and 3 expected",
             atomic_retries,
             deferred_retries
             ));
      if (port_alternate_ops != 4 || port_alternate_misses != 4)
        fail($sformatf(
             "split_miss: %0d misses in %0d loads against two writers, one each expected",
             port_alternate_misses,
             port_alternate_ops
             ));
      if (flushes[OBL_FLUSH_MISSPEC] != 1 || refetches != 1 || deferred_done[1] != 3)
        fail("split_miss: expected one mismatch flush and three split deferred loads retired");
      if (flushes[OBL_FLUSH_EXCEPTION] + flushes[OBL_FLUSH_TLB_MISS] != 0)
        fail("split_miss: unexpected flush");
    end
    if (test_name == "atomic") begin
      if (atomics_done[0] != 6 || atomics_done[1] != 5 || atomics_done[2] != 19)
        fail($sformatf(
             "atomic: retired LR %0d SC %0d AMO %0d, expected 6, 5 and 19",
             atomics_done[0],
             atomics_done[1],
             atomics_done[2]
             ));
      if (flushes[OBL_FLUSH_EXCEPTION] != 1) fail("atomic: expected one misaligned AMO");
      if (atomic_retries != 2) fail("atomic: expected two L1 misses of the LR");
      if (irq_held_cycles == 0) fail("atomic: the interrupt never met a performed AMO");
      if (flushes[OBL_FLUSH_INTERRUPT] == 0) fail("atomic: the interrupt was never taken");
      if (fence_blocked_cycles != 0) fail("atomic: fence wait without a fence");
    end
    if (test_name.substr(0, 8) == "deferred_") check_deferred_scenario();
    $display(
        "  training requests %0d at retire, %0d at a misspeculation flush, %0d dependences, %0d direct-bypass retires",
        trains_retire, trains_misspec, trains_dependence, bypass_retires);
    $display(
        "  split loads %0d, split stores %0d (%0d across pages), group cuts %0d, cycles C1 waited on C2 %0d",
        split_loads, split_stores, page_crossings, group_cuts, cut_waits);
    $display(
        "  LR %0d, SC %0d (%0d failed), AMO %0d, atomic L1 misses %0d, commit writes %0d, verify reads passed %0d, store-hold cycles %0d",
        atomics_done[0], atomics_done[1], sc_failures, atomics_done[2], atomic_retries,
        commit_writes_seen, ver_reads_passed, store_hold_cycles);
    $display(
        "  deferred loads %0d in one granule, %0d split (%0d across pages), %0d without destination, %0d writes (%0d FP, %0d negative), %0d faults, %0d L1 misses, %0d DTLB misses (%0d not oldest), %0d SB waits, %0d timed, %0d refetches",
        deferred_done[0], deferred_done[1], deferred_page_crossings, deferred_no_dest,
        deferred_writes, deferred_fp, deferred_negative, deferred_faults, deferred_retries,
        deferred_tlb_waits, deferred_young_tlb, deferred_sb_waits, deferred_timed, refetches);
    if (test_name inside {"random", "stress", "hold"} &&
        (deferred_done[0] == 0 || deferred_writes == 0 || refetches == 0))
      fail("no deferred load, deferred commit write or refetch was checked");
    if (test_name inside {"random", "stress", "reset", "hold"} &&
        (split_loads == 0 || split_stores == 0 || group_cuts == 0))
      fail("no split load, split store or group cut was checked");
    if (test_name inside {"random", "stress", "hold"} &&
        (atomics_done[0] == 0 || atomics_done[1] == 0 || atomics_done[2] == 0 ||
         commit_writes_seen == 0))
      fail("no LR, SC, AMO or commit write was checked");
    if (test_name == "hold" && store_hold_cycles < 100) fail("hold: too few store-hold cycles");
    if (test_name inside {"random", "stress", "reset"} &&
        (trains_retire == 0 || trains_dependence == 0 || bypass_retires == 0))
      fail("no training request, dependence or direct-bypass retire was checked");
    if (test_name == "stress" && trains_misspec == 0)
      fail("stress: no training request at a misspeculation flush");
    if (test_name == "r5" && trains_misspec != 1)
      fail($sformatf(
           "r5: %0d training requests at the misspeculation flush, 1 expected", trains_misspec));

    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
