// Verify unit testbench
//
// A fixed program of loads and stores runs through our own model of C4 to
// C8, an L1 with misses and fills, a store buffer that drains at random and
// the SVW tables. Each load's correct value comes from one in-order pass over
// the program, so a verdict is right only if verify rebuilt memory from L1,
// the SB and the older stores still in flight. The same pass gives the SVW
// view of each load, from which the testbench decides on its own whether the
// load must re-execute, and the training view the verdict must carry. Flushes
// refetch from the load, as the commit pipeline does.

`timescale 1ns / 1ps

module obl_verify_tb;
  import obl_pkg::*;

  localparam int unsigned LOADS = COMMIT_LOAD_LANES;
  localparam int unsigned STORES = COMMIT_STORE_LANES;
  localparam int unsigned POOL = 8;
  localparam int unsigned FIRST_STAGE = 4;
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned HOLD_LIMIT = 3;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned FILLER = 12;
  localparam int PRED_NEAR = -1;
  localparam int PRED_FIXED = -2;
  // Our stand-in stamp table: one stamp per row of lines, which is a legal
  // table because a row never shows a stamp older than any of its lines
  localparam int unsigned STAMP_MODEL_ROWS = 128;
  localparam int unsigned STAMP_MODEL_W = $clog2(STAMP_MODEL_ROWS);

  // Why the filter model wants a load re-executed, first reason found
  typedef enum {
    WHY_KEPT,
    WHY_FAULT,
    WHY_ALL,
    WHY_SSBF_REF,
    WHY_AGED,
    WHY_STAMP_REF,
    WHY_SSBF_PRED,
    WHY_LOG_INVALID,
    WHY_LOG_SPLIT,
    WHY_LOG_GRANULE,
    WHY_LOG_MASK,
    WHY_SHIFT,
    WHY_WIDTH,
    WHY_STAMP_EVT,
    WHY_COUNT
  } why_e;

  typedef enum {
    OP_OTHER,
    OP_LOAD,
    OP_STORE
  } op_kind_e;

  typedef struct {
    op_kind_e       kind;
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       ssn;
    logic [2:0]     offset;
    obl_size_e      size;
    logic           is_unsigned;
    logic           fault;
    logic           split;
    obl_granule_t   high_granule;
    obl_byte_mask_t high_mask;
    obl_data_t      high_data;
    obl_outcome_e   outcome;
    int             pred_op;
    int             shift_error;
    obl_ssn_t       pred_ssn;
    logic [2:0]     bypass_shift;
    obl_data_t      bypass_value;
    int             ref_delta;
    int unsigned    evt_lag;
    obl_ssn_t       ref_ssn;
    int             want_reexec;
    bit             has_event;
    obl_line_t      event_line;
    obl_data_t      expected;
    bit             has_stale;
    obl_data_t      stale;
    obl_ssn_t       expected_ssbf;
    obl_sal_entry_t expected_sal;
    bit             sal_owned;
    obl_ssn_t       sal_owner;
    bit             expected_logged;
    int             logged_half;
  } op_t;

  typedef struct {
    bit               valid;
    int               first_op;
    int               op_count;
    bit               load_valid[LOADS];
    int               load_op[LOADS];
    bit               oldest[LOADS];
    obl_data_t        value[LOADS];
    bit               saw_miss[LOADS];
    bit               expect_reexec[LOADS];
    why_e             why[LOADS];
    bit               forward_event[LOADS];
    obl_evt_t         stamp[LOADS];
    obl_evt_t         ref_evt[LOADS];
    bit               store_valid[STORES];
    int               store_op[STORES];
    bit               store_high[STORES];
    bit               irq;
    bit               flush;
    int               flush_op;
    int               resume_op;
    obl_flush_cause_e flush_cause;
  } group_t;

  // Test knobs
  typedef struct {
    int unsigned ops;
    int unsigned store_percent;
    int unsigned load_percent;
    int unsigned wrong_percent;
    int unsigned fault_percent;
    int unsigned miss_percent;
    int unsigned evict_percent;
    int unsigned drain_percent;
    int unsigned irq_percent;
    int unsigned bubble_percent;
    int unsigned max_group;
    int unsigned hot_granules;
    obl_ssn_t    first_ssn;
    bit          reexec_all;
    int unsigned bypass_percent;
    int unsigned delayed_percent;
    int unsigned wrong_shift_percent;
    int unsigned direct_narrow_percent;
    int unsigned split_percent;
    int unsigned event_percent;
    int unsigned pool_event_percent;
    int unsigned mark_percent;
    int unsigned reexec_switch_percent;
  } knobs_t;

  logic                                               clk_i;
  logic                                               rst_ni;

  obl_csr_ctrl_t                                      csr_all_ctrl;
  obl_cmt_load_t       [ LOADS-1:0]                   cmt_ver_load_c4;
  obl_cmt_store_t      [STORES-1:0]                   cmt_ver_store_c4;
  obl_cmt_store_t      [STORES-1:0]                   cmt_ver_store_c5;
  obl_cmt_store_t      [STORES-1:0]                   cmt_ver_store_c6;
  obl_cmt_store_t      [STORES-1:0]                   cmt_ver_store_c7;
  obl_flush_t                                         cmt_all_flush_c8;
  logic                                               ver_cmt_hold;
  obl_verdict_t        [ LOADS-1:0]                   ver_cmt_verdict_c7;
  logic                [ LOADS-1:0][SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4;
  obl_ssn_t            [ LOADS-1:0]                   svw_ver_ssbf_ssn_c4;
  obl_line_t           [ LOADS-1:0]                   ver_svw_stamp_line_c4;
  obl_evt_t            [ LOADS-1:0]                   svw_ver_stamp_c4;
  logic                [ LOADS-1:0][ SAL_INDEX_W-1:0] ver_svw_sal_index_c4;
  obl_sal_entry_t      [ LOADS-1:0]                   svw_ver_sal_c4;
  logic                [ LOADS-1:0][ SAL_INDEX_W-1:0] ver_svw_train_index_c5;
  obl_sal_entry_t      [ LOADS-1:0]                   svw_ver_train_sal_c5;
  obl_sb_search_req_t                                 ver_sb_search_c5;
  obl_sb_search_resp_t                                sb_ver_search_c6;
  obl_l1_commit_req_t                                 lsu_l1_commit_req_c5;
  obl_l1_commit_resp_t                                l1_lsu_commit_resp_c6;
  logic                [       1:0]                   ver_csr_loads_reexec;
  logic                                               ver_csr_reexec_ssbf;
  logic                                               ver_csr_reexec_stamp;
  logic                                               ver_csr_reexec_bypass;
  logic                                               ver_csr_reexec_aged;
  obl_rob_mark_t                                      mark_ver_aged;

  obl_verify u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .csr_all_ctrl          (csr_all_ctrl),
      .cmt_ver_load_c4       (cmt_ver_load_c4),
      .mark_ver_aged         (mark_ver_aged),
      .cmt_ver_store_c4      (cmt_ver_store_c4),
      .cmt_ver_store_c5      (cmt_ver_store_c5),
      .cmt_ver_store_c6      (cmt_ver_store_c6),
      .cmt_ver_store_c7      (cmt_ver_store_c7),
      .cmt_all_flush_c8      (cmt_all_flush_c8),
      .ver_cmt_hold          (ver_cmt_hold),
      .ver_cmt_verdict_c7    (ver_cmt_verdict_c7),
      .ver_svw_ssbf_index_c4 (ver_svw_ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_line_c4 (ver_svw_stamp_line_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (ver_svw_sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_svw_train_index_c5(ver_svw_train_index_c5),
      .svw_ver_train_sal_c5  (svw_ver_train_sal_c5),
      .ver_sb_search_c5      (ver_sb_search_c5),
      .sb_ver_search_c6      (sb_ver_search_c6),
      .lsu_l1_commit_req_c5  (lsu_l1_commit_req_c5),
      .l1_lsu_commit_resp_c6 (l1_lsu_commit_resp_c6),
      .ver_csr_loads_reexec  (ver_csr_loads_reexec),
      .ver_csr_reexec_ssbf   (ver_csr_reexec_ssbf),
      .ver_csr_reexec_stamp  (ver_csr_reexec_stamp),
      .ver_csr_reexec_bypass (ver_csr_reexec_bypass),
      .ver_csr_reexec_aged   (ver_csr_reexec_aged)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // SVW tables, read combinationally like the real unit
  obl_ssn_t       svw_ssbf           [    SSBF_ENTRIES];
  obl_evt_t       svw_stamp          [STAMP_MODEL_ROWS];
  obl_sal_entry_t svw_sal            [     SAL_ENTRIES];
  obl_evt_t       svw_count;
  obl_evt_t       written_evt        [int];
  bit             event_pending;
  obl_line_t      event_pending_line;

  always_comb begin
    for (int lane = 0; lane < LOADS; lane++) begin
      svw_ver_ssbf_ssn_c4[lane]  = svw_ssbf[ver_svw_ssbf_index_c4[lane]];
      svw_ver_stamp_c4[lane]     = svw_stamp[STAMP_MODEL_W'(ver_svw_stamp_line_c4[lane])];
      svw_ver_sal_c4[lane]       = svw_sal[ver_svw_sal_index_c4[lane]];
      svw_ver_train_sal_c5[lane] = svw_sal[ver_svw_train_index_c5[lane]];
    end
  end

  // Program and pipeline model
  knobs_t                          knobs;
  op_t                             program_ops          [];
  int                              fetch_op;
  int                              retired_ops;
  group_t                          stage                [FIRST_STAGE:LAST_STAGE];
  obl_granule_t                    pool                 [POOL                  ];

  // Memory side
  obl_data_t                       l1_mem               [obl_granule_t         ];
  bit                              l1_present           [obl_granule_t         ];
  int                              l1_fill_timer        [obl_granule_t         ];
  obl_granule_t                    sb_granule           [$                     ];
  obl_byte_mask_t                  sb_mask              [$                     ];
  obl_data_t                       sb_data              [$                     ];

  // One-cycle responses
  bit                              resp_pending;
  obl_granule_t                    resp_granule;
  obl_l1_commit_resp_t             resp_next;
  obl_sb_search_resp_t             sb_next;

  // Results
  int unsigned                     errors;
  int unsigned                     test_start;
  int unsigned                     cycle_count;
  int unsigned                     tests_passed;
  int unsigned                     tests_failed;
  string                           test_name;
  int unsigned                     hold_run;
  int unsigned                     verdicts;
  int unsigned                     reexec_events;
  int unsigned                     reexec_verdicts;
  int unsigned                     mismatches;
  int unsigned                     expected_mismatches;
  int unsigned                     l1_misses;
  int unsigned                     c5_left_need;
  int unsigned                     flushed_in_c5;
  int unsigned                     cause_events         [obl_reexec_cause_e    ];
  int unsigned                     cause_expected       [obl_reexec_cause_e    ];

  logic                [LOADS-1:0] issued_before_edge;

  // Coverage of the cases verify must handle
  int unsigned                     cov_pair;
  int unsigned                     cov_retry;
  int unsigned                     cov_miss_verdict;
  int unsigned                     cov_mismatch;
  int unsigned                     cov_same_group_store;
  int unsigned                     cov_pipe_store;
  int unsigned                     cov_sb_bytes;
  int unsigned                     cov_hold_flush;
  int unsigned                     cov_switch_held;
  int unsigned                     cov_why              [WHY_COUNT             ];
  int unsigned                     cov_bypass_kept;
  int unsigned                     cov_bypass_reexec;
  int unsigned                     cov_bypass_mismatch;
  int unsigned                     cov_cache_kept;
  int unsigned                     cov_logged           [2                     ];
  int unsigned                     cov_split_logged     [2                     ];
  int unsigned                     directed_checked;
  int unsigned                     cov_forward_event;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, what);
  endfunction

  function automatic op_t blank_op();
    op_t op;
    op.kind = OP_OTHER;
    op.granule = '0;
    op.mask = '0;
    op.data = '0;
    op.ssn = '0;
    op.offset = '0;
    op.size = OBL_SIZE_B;
    op.is_unsigned = 1'b0;
    op.fault = 1'b0;
    op.split = 1'b0;
    op.high_granule = '0;
    op.high_mask = '0;
    op.high_data = '0;
    op.outcome = OBL_OUTCOME_NORMAL;
    op.pred_op = PRED_NEAR;
    op.shift_error = 0;
    op.pred_ssn = '0;
    op.bypass_shift = '0;
    op.bypass_value = '0;
    op.ref_delta = 0;
    op.evt_lag = 0;
    op.ref_ssn = '0;
    op.want_reexec = -1;
    op.has_event = 1'b0;
    op.event_line = '0;
    op.expected = '0;
    op.has_stale = 1'b0;
    op.stale = '0;
    op.expected_ssbf = '0;
    op.expected_sal = '0;
    op.sal_owned = 1'b0;
    op.sal_owner = '0;
    op.expected_logged = 1'b0;
    op.logged_half = -1;
    return op;
  endfunction

  function automatic group_t blank_group();
    group_t group;
    group.valid = 1'b0;
    group.first_op = 0;
    group.op_count = 0;
    for (int lane = 0; lane < LOADS; lane++) begin
      group.load_valid[lane] = 1'b0;
      group.load_op[lane] = 0;
      group.oldest[lane] = 1'b0;
      group.value[lane] = '0;
      group.saw_miss[lane] = 1'b0;
      group.expect_reexec[lane] = 1'b0;
      group.why[lane] = WHY_KEPT;
      group.forward_event[lane] = 1'b0;
      group.stamp[lane] = '0;
      group.ref_evt[lane] = '0;
    end
    for (int lane = 0; lane < STORES; lane++) begin
      group.store_valid[lane] = 1'b0;
      group.store_op[lane] = 0;
      group.store_high[lane] = 1'b0;
    end
    group.irq = 1'b0;
    group.flush = 1'b0;
    group.flush_op = 0;
    group.resume_op = 0;
    group.flush_cause = OBL_FLUSH_MISSPEC;
    return group;
  endfunction

  // Load bytes of a granule, written from the load's definition
  function automatic obl_data_t load_bytes(obl_data_t granule_data, logic [2:0] offset,
                                           obl_size_e size, logic is_unsigned);
    obl_data_t   result;
    int unsigned bytes;
    bytes  = 1 << size;
    result = '0;
    for (int b = 0; b < 8; b++) begin
      if (b < bytes) result[8*b+:8] = granule_data[8*(int'(offset)+b)+:8];
      else result[8*b+:8] = (!is_unsigned && result[8*bytes-1]) ? 8'hff : 8'h00;
    end
    return result;
  endfunction

  function automatic obl_data_t apply_bytes(obl_data_t old_data, obl_data_t new_data,
                                            obl_byte_mask_t mask);
    obl_data_t result = old_data;
    for (int b = 0; b < 8; b++) if (mask[b]) result[8*b+:8] = new_data[8*b+:8];
    return result;
  endfunction

  function automatic obl_byte_mask_t load_mask(obl_size_e size, logic [2:0] offset);
    return obl_byte_mask_t'(((1 << (1 << size)) - 1) << offset);
  endfunction

  function automatic logic [2:0] lowest_byte(obl_byte_mask_t mask);
    for (int b = 0; b < 8; b++) if (mask[b]) return 3'(b);
    return '0;
  endfunction

  // What the load's register holds after a bypass: the store's data register
  // (its bytes start at the store's offset), shifted and extended by the
  // extract op, or all of it for a direct mapping
  function automatic obl_data_t bypass_value(op_t store, op_t load, logic [2:0] shift);
    obl_data_t data_register;
    data_register = 64'({store.high_data, store.data} >> (8 * store.offset));
    if (load.outcome == OBL_OUTCOME_DIRECT) return data_register;
    return load_bytes(data_register >> (8 * shift), 3'd0, load.size, load.is_unsigned);
  endfunction

  // Log entry of a store as the specification gives it: the low half, and
  // for a split store the high half's page and bytes
  function automatic obl_sal_entry_t log_entry(op_t store, obl_evt_t evt);
    obl_sal_entry_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.granule = store.granule;
    entry.mask = store.mask;
    entry.split = store.split;
    if (store.split) begin
      entry.high_ppn = obl_ppn_t'(store.high_granule >> (PAGE_OFFSET_W - GRANULE_OFFSET_W));
      entry.high_mask = store.high_mask;
    end
    entry.evt = evt;
    return entry;
  endfunction

  // The store wrote a byte of mask in granule, from its halves
  function automatic bit store_wrote(op_t store, obl_granule_t granule, obl_byte_mask_t mask);
    if (store.granule == granule && (store.mask & mask) != '0) return 1'b1;
    return store.split && store.high_granule == granule && (store.high_mask & mask) != '0;
  endfunction

  function automatic void touch_granule(obl_granule_t granule);
    if (!l1_mem.exists(granule)) begin
      l1_mem[granule] = {$urandom(), $urandom()};
      l1_present[granule] = 1'b1;
      l1_fill_timer[granule] = 0;
    end
  endfunction

  // A store of size at offset that runs into the high granule, whose page
  // offset is one past the low one's
  function automatic void make_split(ref op_t op, input obl_size_e size, input logic [2:0] offset,
                                     input obl_granule_t high_granule);
    int unsigned bytes;
    bytes = 1 << size;
    op.split = 1'b1;
    op.size = size;
    op.offset = offset;
    op.mask = obl_byte_mask_t'(8'hff << offset);
    op.high_granule = high_granule;
    op.high_mask = obl_byte_mask_t'((1 << (int'(offset) + bytes - 8)) - 1);
    op.high_data = {$urandom(), $urandom()};
  endfunction

  // Random program
  function automatic void make_program();
    int recent_stores[$];
    program_ops = new[knobs.ops];
    for (int i = 0; i < knobs.ops; i++) begin
      op_t op;
      int unsigned pick;
      op = blank_op();
      op.granule = pool[$urandom_range(knobs.hot_granules-1)];
      pick = $urandom_range(99);
      if (pick < knobs.store_percent) begin
        op.kind   = OP_STORE;
        op.size   = obl_size_e'($urandom_range(3));
        op.offset = 3'($urandom_range(7)) & ~3'((1 << op.size) - 1);
        op.mask   = load_mask(op.size, op.offset);
        op.data   = {$urandom(), $urandom()};
        if ($urandom_range(99) < knobs.split_percent) begin
          obl_size_e split_size;
          split_size = obl_size_e'($urandom_range(3, 1));
          if ($urandom_range(1) == 0) op.granule = pool[0];
          make_split(op, split_size, 3'($urandom_range(7, 9 - (1 << split_size))),
                     op.granule + 1'b1);
        end
        recent_stores.push_back(i);
      end else if (pick < knobs.store_percent + knobs.load_percent) begin
        op.kind = OP_LOAD;
        op.size = obl_size_e'($urandom_range(3));
        op.offset = 3'($urandom_range(8 - (1 << op.size)));
        op.is_unsigned = 1'($urandom());
        op.fault = $urandom_range(99) < knobs.fault_percent;
        op.ref_delta = $urandom_range(3) - 2;
        op.evt_lag = $urandom_range(2);
        if ($urandom_range(99) < knobs.delayed_percent) op.outcome = OBL_OUTCOME_DELAYED;
        if (recent_stores.size() > 0 && $urandom_range(99) < knobs.bypass_percent) begin
          int  depth;
          op_t store;
          depth = $urandom_range(recent_stores.size() > 4 ? 3 : recent_stores.size() - 1);
          op.pred_op = recent_stores[recent_stores.size()-1-depth];
          store = program_ops[op.pred_op];
          // Mostly the bytes of the predicted store, as rename would pick them
          if ($urandom_range(3) != 0 && store.split) begin
            op.size = OBL_SIZE_B;
            if ($urandom_range(1) == 0) begin
              op.granule = store.high_granule;
              op.offset  = 3'($urandom_range(store.offset + (1 << store.size) - 9));
            end else begin
              op.granule = store.granule;
              op.offset  = 3'($urandom_range(7, store.offset));
            end
          end else if ($urandom_range(3) != 0 && !store.split) begin
            op.granule = store.granule;
            op.size = obl_size_e'($urandom_range(store.size));
            op.offset = store.offset +
                3'($urandom_range((1 << store.size) / (1 << op.size) - 1) << op.size);
          end
          op.outcome = op.size == OBL_SIZE_D && store.size == OBL_SIZE_D ? OBL_OUTCOME_DIRECT :
              OBL_OUTCOME_EXTRACT;
          if ($urandom_range(99) < knobs.direct_narrow_percent) op.outcome = OBL_OUTCOME_DIRECT;
          if ($urandom_range(99) < knobs.wrong_shift_percent) op.shift_error = $urandom_range(7, 1);
        end
      end else begin
        op.kind = OP_OTHER;
      end
      program_ops[i] = op;
    end
    finish_program();
  endfunction

  // In-order pass: SSNs, memory, and the SVW view and training view of each load
  function automatic void finish_program();
    obl_data_t      arch_mem      [obl_granule_t];
    obl_ssn_t       arch_ssbf     [int];
    obl_sal_entry_t arch_sal      [int];
    obl_ssn_t       arch_sal_owner[int];
    op_t            arch_sal_store[int];
    obl_ssn_t       ssn;
    ssn = knobs.first_ssn;
    foreach (program_ops[i]) begin
      obl_granule_t granule;
      granule = program_ops[i].granule;
      if (program_ops[i].kind == OP_OTHER) continue;
      touch_granule(granule);
      if (!arch_mem.exists(granule)) arch_mem[granule] = l1_mem[granule];
      if (program_ops[i].kind == OP_STORE) begin
        ssn++;
        program_ops[i].ssn = ssn;
        arch_mem[granule] =
            apply_bytes(arch_mem[granule], program_ops[i].data, program_ops[i].mask);
        arch_ssbf[int'(SSBF_INDEX_W'(granule))] = ssn;
        arch_sal[int'(SAL_INDEX_W'(ssn))] = log_entry(program_ops[i], '0);
        arch_sal_owner[int'(SAL_INDEX_W'(ssn))] = ssn;
        arch_sal_store[int'(SAL_INDEX_W'(ssn))] = program_ops[i];
        if (program_ops[i].split) begin
          obl_granule_t high;
          high = program_ops[i].high_granule;
          touch_granule(high);
          if (!arch_mem.exists(high)) arch_mem[high] = l1_mem[high];
          arch_mem[high] =
              apply_bytes(arch_mem[high], program_ops[i].high_data, program_ops[i].high_mask);
          arch_ssbf[int'(SSBF_INDEX_W'(high))] = ssn;
        end
      end else begin
        op_t            op;
        int             index;
        op = program_ops[i];
        op.mask = load_mask(op.size, op.offset);
        op.expected = load_bytes(arch_mem[granule], op.offset, op.size, op.is_unsigned);
        index = int'(SSBF_INDEX_W'(granule));
        op.expected_ssbf = arch_ssbf.exists(index) ? arch_ssbf[index] : '0;
        op.ref_ssn = op.expected_ssbf + obl_ssn_t'(op.ref_delta);
        if (op.pred_op >= 0) op.pred_ssn = program_ops[op.pred_op].ssn;
        else if (op.pred_op == PRED_NEAR) op.pred_ssn = ssn - obl_ssn_t'($urandom_range(4));
        index = int'(SAL_INDEX_W'(op.pred_ssn));
        op.expected_sal = arch_sal.exists(index) ? arch_sal[index] : '0;
        op.sal_owned = arch_sal.exists(index);
        op.sal_owner = op.sal_owned ? arch_sal_owner[index] : '0;
        index = int'(SAL_INDEX_W'(op.expected_ssbf));
        op.expected_logged = arch_sal_store.exists(index) &&
            store_wrote(arch_sal_store[index], granule, op.mask);
        if (op.expected_logged && arch_sal_store[index].split) begin
          op.logged_half = int'(arch_sal_store[index].high_granule == granule);
        end
        if (op.pred_op >= 0 &&
            (op.outcome == OBL_OUTCOME_DIRECT || op.outcome == OBL_OUTCOME_EXTRACT)) begin
          op_t store;
          store = program_ops[op.pred_op];
          op.bypass_shift = op.offset - store.offset + 3'(op.shift_error);
          op.bypass_value = bypass_value(store, op, op.bypass_shift);
        end else begin
          op.bypass_value = op.expected;
        end
        program_ops[i] = op;
      end
    end
  endfunction

  function automatic obl_data_t load_value(int op_index);
    obl_data_t value;
    obl_data_t flip;
    value = program_ops[op_index].expected;
    if (program_ops[op_index].outcome == OBL_OUTCOME_DIRECT ||
        program_ops[op_index].outcome == OBL_OUTCOME_EXTRACT) begin
      return program_ops[op_index].bypass_value;
    end
    if ($urandom_range(99) < knobs.wrong_percent && program_ops[op_index].has_stale) begin
      // What the load read before its older store reached memory
      value = program_ops[op_index].stale;
    end else if ($urandom_range(99) < knobs.wrong_percent) begin
      flip = {$urandom(), $urandom()};
      // Sometimes only the extension bits differ
      if ($urandom_range(2) == 0 && program_ops[op_index].size != OBL_SIZE_D) begin
        flip = flip & ~((64'd1 << (8 << program_ops[op_index].size)) - 1);
      end
      if (flip == '0) flip = 64'h8000_0000_0000_0000;
      value ^= flip;
    end
    return value;
  endfunction

  function automatic group_t next_group();
    group_t group;
    int loads;
    int stores;
    int limit;
    group = blank_group();
    if (fetch_op >= program_ops.size() || $urandom_range(99) < knobs.bubble_percent) return group;
    limit = $urandom_range(knobs.max_group, 1);
    loads = 0;
    stores = 0;
    group.valid = 1'b1;
    group.first_op = fetch_op;
    while (fetch_op < program_ops.size() && group.op_count < limit) begin
      op_kind_e kind = program_ops[fetch_op].kind;
      if (kind == OP_LOAD && loads == LOADS) break;
      if (kind == OP_STORE && stores == STORES) break;
      // A split store takes both store lanes, the high half in lane 1
      if (kind == OP_STORE && program_ops[fetch_op].split && stores != 0) break;
      if (kind == OP_STORE && program_ops[fetch_op].split) begin
        for (int lane = 0; lane < STORES; lane++) begin
          group.store_valid[lane] = 1'b1;
          group.store_op[lane] = fetch_op;
          group.store_high[lane] = lane == 1;
        end
        stores = STORES;
      end else if (kind == OP_LOAD) begin
        group.load_valid[loads] = 1'b1;
        group.load_op[loads] = fetch_op;
        group.value[loads] = load_value(fetch_op);
        loads++;
      end else if (kind == OP_STORE) begin
        group.store_valid[stores] = 1'b1;
        group.store_op[stores] = fetch_op;
        stores++;
      end
      group.op_count++;
      fetch_op++;
    end
    return group;
  endfunction

  function automatic obl_rob_id_t rob_of(int op_index);
    return obl_rob_id_t'(op_index);
  endfunction

  function automatic obl_cmt_store_t store_port(group_t group, int lane);
    obl_cmt_store_t port;
    port = '0;
    if (group.valid && group.store_valid[lane]) begin
      port.valid = 1'b1;
      port.rob_id = rob_of(group.store_op[lane]);
      port.granule = program_ops[group.store_op[lane]].granule;
      port.mask = program_ops[group.store_op[lane]].mask;
      port.data = program_ops[group.store_op[lane]].data;
      port.ssn = program_ops[group.store_op[lane]].ssn;
      port.split = program_ops[group.store_op[lane]].split;
      if (group.store_high[lane]) begin
        port.granule = program_ops[group.store_op[lane]].high_granule;
        port.mask = program_ops[group.store_op[lane]].high_mask;
        port.data = program_ops[group.store_op[lane]].high_data;
      end
    end
    return port;
  endfunction

  // Filter model: the re-execution rules applied to the view that the
  // in-order pass predicts. An entry still in flight gets the load's stamp.
  function automatic why_e filter_model(op_t op, obl_evt_t stamp, obl_evt_t ref_evt, bit aged);
    obl_evt_t log_evt;
    if (op.fault) return WHY_FAULT;
    if (csr_all_ctrl.reexec_all) return WHY_ALL;
    if (op.outcome == OBL_OUTCOME_NORMAL || op.outcome == OBL_OUTCOME_DELAYED) begin
      if (obl_ssn_newer(op.expected_ssbf, op.ref_ssn)) return WHY_SSBF_REF;
      if (aged) return WHY_AGED;
      if (obl_ssn_newer(stamp, ref_evt)) return WHY_STAMP_REF;
      return WHY_KEPT;
    end
    log_evt = op.sal_owned && written_evt.exists(int'(op.sal_owner)) ?
        written_evt[int'(op.sal_owner)] : stamp;
    if (op.expected_ssbf != op.pred_ssn) return WHY_SSBF_PRED;
    if (!op.expected_sal.valid) return WHY_LOG_INVALID;
    if (op.expected_sal.split) return WHY_LOG_SPLIT;
    if (op.expected_sal.granule != op.granule) return WHY_LOG_GRANULE;
    if ((op.mask & ~op.expected_sal.mask) != '0) return WHY_LOG_MASK;
    if (op.bypass_shift != op.offset - lowest_byte(op.expected_sal.mask)) return WHY_SHIFT;
    if (op.outcome == OBL_OUTCOME_DIRECT && op.size != OBL_SIZE_D) return WHY_WIDTH;
    if (obl_ssn_newer(stamp, log_evt)) return WHY_STAMP_EVT;
    return WHY_KEPT;
  endfunction

  // Inputs for the cycle that has just begun
  function automatic void drive();
    bit pipe_empty;
    pipe_empty = 1'b1;
    for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) if (stage[s].valid) pipe_empty = 1'b0;
    cmt_ver_load_c4 = '0;
    // REEXEC_ALL can flip between edges. A load takes the value of its last C4
    // cycle, which is what the filter model below sees.
    if (rst_ni && knobs.reexec_switch_percent != 0 &&
        $urandom_range(99) < knobs.reexec_switch_percent) begin
      csr_all_ctrl.reexec_all = !csr_all_ctrl.reexec_all;
      if (ver_cmt_hold && stage[5].valid) cov_switch_held++;
    end
    // The older event mark lands near the loads in C4, so that loads on both
    // sides of it and on it are seen
    mark_ver_aged   = '0;
    if (stage[4].valid && $urandom_range(99) < knobs.mark_percent) begin
      mark_ver_aged.valid  = 1'b1;
      mark_ver_aged.rob_id = rob_of(stage[4].first_op + $urandom_range(6) - 3);
    end
    for (int lane = 0; lane < LOADS; lane++) begin
      if (stage[4].valid && stage[4].load_valid[lane]) begin
        op_t op;
        bit  aged;
        op = program_ops[stage[4].load_op[lane]];
        aged = mark_ver_aged.valid &&
            !obl_rob_older(mark_ver_aged.rob_id, rob_of(stage[4].load_op[lane]));
        stage[4].oldest[lane] = pipe_empty && stage[4].load_op[lane] == stage[4].first_op;
        cmt_ver_load_c4[lane].valid = 1'b1;
        cmt_ver_load_c4[lane].rob_id = rob_of(stage[4].load_op[lane]);
        cmt_ver_load_c4[lane].oldest = stage[4].oldest[lane];
        cmt_ver_load_c4[lane].fault = op.fault;
        cmt_ver_load_c4[lane].granule = op.granule;
        cmt_ver_load_c4[lane].mask = obl_byte_mask_t'(((1 << (1 << op.size)) - 1) << op.offset);
        cmt_ver_load_c4[lane].offset = op.offset;
        cmt_ver_load_c4[lane].size = op.size;
        cmt_ver_load_c4[lane].is_unsigned = op.is_unsigned;
        cmt_ver_load_c4[lane].value = stage[4].value[lane];
        cmt_ver_load_c4[lane].pred_ssn = op.pred_ssn;
        cmt_ver_load_c4[lane].outcome = op.outcome;
        cmt_ver_load_c4[lane].bypass_shift = op.bypass_shift;
        cmt_ver_load_c4[lane].ref_ssn = op.ref_ssn;
        cmt_ver_load_c4[lane].ref_evt = svw_count - obl_evt_t'(op.evt_lag);
        stage[4].stamp[lane] =
            svw_stamp[STAMP_MODEL_W'(op.granule>>(LINE_OFFSET_W-GRANULE_OFFSET_W))];
        stage[4].ref_evt[lane] = cmt_ver_load_c4[lane].ref_evt;
        stage[4].why[lane] = filter_model(
            op,
            svw_stamp[STAMP_MODEL_W'(op.granule>>(LINE_OFFSET_W-GRANULE_OFFSET_W))],
            cmt_ver_load_c4[lane].ref_evt,
            aged
        );
        stage[4].expect_reexec[lane] = stage[4].why[lane] != WHY_KEPT &&
            stage[4].why[lane] != WHY_FAULT;
        stage[4].forward_event[lane] = op.sal_owned && !written_evt.exists(int'(op.sal_owner)) &&
            svw_stamp[STAMP_MODEL_W'(op.granule>>(LINE_OFFSET_W-GRANULE_OFFSET_W))] != '0;
      end
    end
    for (int lane = 0; lane < STORES; lane++) begin
      cmt_ver_store_c4[lane] = store_port(stage[4], lane);
      cmt_ver_store_c5[lane] = store_port(stage[5], lane);
      cmt_ver_store_c6[lane] = store_port(stage[6], lane);
      cmt_ver_store_c7[lane] = store_port(stage[7], lane);
    end
    cmt_all_flush_c8 = '0;
    if (stage[8].valid && stage[8].flush) begin
      cmt_all_flush_c8.valid  = 1'b1;
      cmt_all_flush_c8.cause  = stage[8].flush_cause;
      cmt_all_flush_c8.rob_id = rob_of(stage[8].flush_op);
    end
    // Commit port and SB answers of last cycle's requests; junk otherwise
    l1_lsu_commit_resp_c6 = resp_pending ? resp_next : '{
        valid: 1'b0,
        hit: 1'($urandom()),
        data: {$urandom(), $urandom()},
        sc_fail: 1'b0
    };
    sb_ver_search_c6 = resp_pending ? sb_next : '{
        mask: 8'($urandom()),
        data: {$urandom(), $urandom()}
    };
  endfunction

  // Sampled before the edge: verdicts, requests, hold
  function automatic void sample ();
    // A miss answer marks loads of that granule still in flight
    if (resp_pending && !resp_next.hit) begin
      for (int s = 5; s <= 7; s++) begin
        for (int lane = 0; lane < LOADS; lane++) begin
          if (stage[s].valid && stage[s].load_valid[lane] &&
              program_ops[stage[s].load_op[lane]].granule == resp_granule) begin
            stage[s].saw_miss[lane] = 1'b1;
          end
        end
      end
    end

    // Past the last missing answer a hold ends within a retry read, its
    // answer and one shared-port cycle
    if (resp_pending && !resp_next.hit) hold_run = 0;
    if (ver_cmt_hold) begin
      hold_run++;
      if (hold_run > HOLD_LIMIT) fail("hold lasted too long");
      if (cmt_all_flush_c8.valid) cov_hold_flush++;
    end else begin
      hold_run = 0;
    end
    reexec_events += int'(ver_csr_loads_reexec);
    if (int'(ver_csr_reexec_ssbf) + int'(ver_csr_reexec_stamp) + int'(ver_csr_reexec_bypass) +
        int'(ver_csr_reexec_aged) > int'(ver_csr_loads_reexec)) begin
      fail("a cause counted without a re-execution read");
    end
    if (ver_csr_reexec_ssbf) cause_events[OBL_REEXEC_SSBF]++;
    if (ver_csr_reexec_stamp) cause_events[OBL_REEXEC_STAMP]++;
    if (ver_csr_reexec_bypass) cause_events[OBL_REEXEC_BYPASS]++;
    if (ver_csr_reexec_aged) cause_events[OBL_REEXEC_AGED]++;
    issued_before_edge = u_dut.u_port.issued_q;

    // Verdicts
    for (int lane = 0; lane < LOADS; lane++) begin
      bit expect_valid;
      expect_valid = stage[7].valid && stage[7].load_valid[lane] && !ver_cmt_hold;
      if (ver_cmt_verdict_c7[lane].valid !== expect_valid) begin
        fail($sformatf(
             "verdict lane %0d valid %b expected %b",
             lane,
             ver_cmt_verdict_c7[lane].valid,
             expect_valid
             ));
      end
      if (expect_valid) check_verdict(lane);
    end

    // Requests answered next cycle
    resp_pending = 1'b0;
    if (ver_sb_search_c5.valid !== lsu_l1_commit_req_c5.valid) fail("SB search and L1 read differ");
    if (lsu_l1_commit_req_c5.valid) begin
      obl_granule_t granule;
      granule = lsu_l1_commit_req_c5.paddr[PA_W-1:GRANULE_OFFSET_W];
      if (lsu_l1_commit_req_c5.op != OBL_L1_OP_READ || lsu_l1_commit_req_c5.size != OBL_SIZE_D ||
          lsu_l1_commit_req_c5.paddr[GRANULE_OFFSET_W-1:0] != '0) begin
        fail("re-execution read is not a granule read");
      end
      if (ver_sb_search_c5.granule !== granule) fail("SB search granule differs from the read");
      note_merge_sources(granule);
      resp_pending = 1'b1;
      resp_granule = granule;
      resp_next.valid = 1'b1;
      resp_next.sc_fail = 1'b0;
      if (!l1_present.exists(granule)) l1_present[granule] = 1'b1;
      resp_next.hit  = l1_present[granule] && $urandom_range(99) >= knobs.miss_percent;
      resp_next.data = resp_next.hit ? l1_mem[granule] : {$urandom(), $urandom()};
      if (!resp_next.hit && l1_fill_timer[granule] == 0) begin
        l1_present[granule] = 1'b0;
        l1_fill_timer[granule] = $urandom_range(8, 2);
      end
      sb_next = '0;
      foreach (sb_granule[i]) begin
        if (sb_granule[i] == granule) begin
          sb_next.mask |= sb_mask[i];
          sb_next.data = apply_bytes(sb_next.data, sb_data[i], sb_mask[i]);
        end
      end
      if (sb_next.mask != '0) cov_sb_bytes++;
    end
  endfunction

  // Which older stores a read must merge, for coverage only
  function automatic void note_merge_sources(obl_granule_t granule);
    for (int s = 5; s <= 7; s++) begin
      for (int lane = 0; lane < STORES; lane++) begin
        if (stage[s].valid && stage[s].store_valid[lane] &&
            store_port(stage[s], lane).granule == granule) begin
          if (s == 5) cov_same_group_store++;
          else cov_pipe_store++;
        end
      end
    end
  endfunction

  // Cause the verdict and the counters must name for a filter reason
  function automatic obl_reexec_cause_e cause_of(why_e why);
    case (why)
      WHY_KEPT, WHY_FAULT: return OBL_REEXEC_NONE;
      WHY_ALL: return OBL_REEXEC_FORCED;
      WHY_SSBF_REF: return OBL_REEXEC_SSBF;
      WHY_STAMP_REF: return OBL_REEXEC_STAMP;
      WHY_AGED: return OBL_REEXEC_AGED;
      default: return OBL_REEXEC_BYPASS;
    endcase
  endfunction

  function automatic void check_verdict(int lane);
    op_t          op;
    obl_verdict_t verdict;
    bit           wrong;
    bit           bypass;
    int           op_index;
    op_index = stage[7].load_op[lane];
    op = program_ops[op_index];
    verdict = ver_cmt_verdict_c7[lane];
    verdicts++;
    wrong  = stage[7].value[lane] != op.expected;
    bypass = op.outcome == OBL_OUTCOME_DIRECT || op.outcome == OBL_OUTCOME_EXTRACT;

    // Training view, for every load
    if (verdict.train_ssn !== op.expected_ssbf || verdict.train_logged !== op.expected_logged) begin
      fail($sformatf(
           "load op %0d training view %h/%b expected %h/%b",
           op_index,
           verdict.train_ssn,
           verdict.train_logged,
           op.expected_ssbf,
           op.expected_logged
           ));
    end
    cov_logged[verdict.train_logged]++;
    if (op.logged_half >= 0) cov_split_logged[op.logged_half]++;

    if (verdict.cause !== cause_of(stage[7].why[lane])) begin
      fail($sformatf(
           "load op %0d cause %s, model says %s (%s)",
           op_index,
           verdict.cause.name(),
           cause_of(
               stage[7].why[lane]
           ).name(),
           stage[7].why[lane].name()
           ));
    end

    if (op.fault) begin
      if (verdict.reexecuted || verdict.mismatch || verdict.l1_miss) begin
        fail($sformatf("faulting load op %0d was verified", op_index));
      end
      return;
    end

    // Filter decision against the model, and the directed expectation once
    cov_why[stage[7].why[lane]]++;
    if (verdict.reexecuted !== stage[7].expect_reexec[lane]) begin
      fail($sformatf(
           "load op %0d outcome %s re-executed %b, model says %b (%s)",
           op_index,
           op.outcome.name(),
           verdict.reexecuted,
           stage[7].expect_reexec[lane],
           stage[7].why[lane].name()
           ));
    end
    if (op.want_reexec >= 0) begin
      directed_checked++;
      if (verdict.reexecuted !== 1'(op.want_reexec)) begin
        fail($sformatf(
             "directed load op %0d re-executed %b, wanted %0d (model %s)",
             op_index,
             verdict.reexecuted,
             op.want_reexec,
             stage[7].why[lane].name()
             ));
      end
      program_ops[op_index].want_reexec = -1;
    end

    if (!verdict.reexecuted) begin
      if (verdict.mismatch || verdict.l1_miss) fail("a kept load reports a mismatch or miss");
      if (wrong) begin
        fail($sformatf(
             "load op %0d kept a wrong value %h, correct %h",
             op_index,
             stage[7].value[lane],
             op.expected
             ));
      end
      if (bypass) cov_bypass_kept++;
      else cov_cache_kept++;
      if (bypass && stage[7].forward_event[lane]) cov_forward_event++;
      return;
    end

    reexec_verdicts++;
    if (bypass) cov_bypass_reexec++;
    if (verdict.l1_miss) begin
      l1_misses++;
      cov_miss_verdict++;
      if (stage[7].oldest[lane]) fail("oldest load reported an L1 miss");
      if (!stage[7].saw_miss[lane]) fail("L1 miss reported without a missing read");
      if (verdict.mismatch) fail("mismatch together with an L1 miss");
      return;
    end
    if (verdict.mismatch) mismatches++;
    if (verdict.mismatch && bypass) cov_bypass_mismatch++;
    if (wrong) begin
      expected_mismatches++;
      cov_mismatch++;
    end
    if (verdict.mismatch != wrong) begin
      fail($sformatf(
           "load op %0d lane %0d: mismatch %b, value %h, correct %h",
           op_index,
           lane,
           verdict.mismatch,
           stage[7].value[lane],
           op.expected
           ));
    end
  endfunction

  // C5 view taken at the end of C4, checked once the group is in C5
  function automatic void check_view();
    for (int lane = 0; lane < LOADS; lane++) begin
      if (stage[5].valid && stage[5].load_valid[lane]) begin
        op_t op;
        op = program_ops[stage[5].load_op[lane]];
        if (u_dut.view_c5_q[lane].ssbf_ssn !== op.expected_ssbf) begin
          fail($sformatf(
               "load op %0d SSBF view %h expected %h",
               stage[5].load_op[lane],
               u_dut.view_c5_q[lane].ssbf_ssn,
               op.expected_ssbf
               ));
        end
        // A split store still in flight shows whichever half the forward
        // picked. Only the split flag matters to the bypass check then.
        if (u_dut.view_c5_q[lane].sal.valid !== op.expected_sal.valid ||
            u_dut.view_c5_q[lane].sal.split !== op.expected_sal.split ||
            (!op.expected_sal.split &&
             (u_dut.view_c5_q[lane].sal.granule !== op.expected_sal.granule ||
              u_dut.view_c5_q[lane].sal.mask !== op.expected_sal.mask))) begin
          fail($sformatf(
               "load op %0d log view %p expected %p",
               stage[5].load_op[lane],
               u_dut.view_c5_q[lane].sal,
               op.expected_sal
               ));
        end
        if (u_dut.view_c5_q[lane].ref_ssn !== op.ref_ssn ||
            u_dut.view_c5_q[lane].pred_ssn !== op.pred_ssn ||
            u_dut.view_c5_q[lane].outcome !== op.outcome ||
            u_dut.view_c5_q[lane].bypass_shift !== op.bypass_shift ||
            u_dut.view_c5_q[lane].stamp !== stage[5].stamp[lane] ||
            u_dut.view_c5_q[lane].ref_evt !== stage[5].ref_evt[lane]) begin
          fail("load reference fields not kept");
        end
      end
    end
  endfunction

  // C7 stores write unless an older load, the interrupt or a C8 flush stops them
  function automatic void write_c7();
    group_t group;
    bit stop;
    int lane_load;
    group = stage[7];
    stop  = group.irq;
    for (int lane = 0; lane < STORES; lane++) begin
      if (!group.store_valid[lane]) continue;
      for (lane_load = 0; lane_load < LOADS; lane_load++) begin
        if (group.load_valid[lane_load] && group.load_op[lane_load] < group.store_op[lane] &&
            (verdict_at_edge[lane_load].mismatch || verdict_at_edge[lane_load].l1_miss ||
             program_ops[group.load_op[lane_load]].fault)) begin
          stop = 1'b1;
        end
      end
      if (!stop) begin
        op_t            op;
        obl_cmt_store_t port;
        op = program_ops[group.store_op[lane]];
        port = store_port(group, lane);
        sb_granule.push_back(port.granule);
        sb_mask.push_back(port.mask);
        sb_data.push_back(port.data);
        svw_ssbf[SSBF_INDEX_W'(port.granule)] = op.ssn;
        svw_sal[SAL_INDEX_W'(op.ssn)] = log_entry(op, svw_count);
        written_evt[int'(op.ssn)] = svw_count;
        if (op.has_event) begin
          event_pending = 1'b1;
          event_pending_line = op.event_line;
        end
      end
    end
  endfunction

  // Flush decision of a group leaving C7, taken at C8 in the next cycle
  function automatic void decide_flush();
    stage[7].flush = 1'b0;
    if (stage[7].irq) begin
      stage[7].flush = 1'b1;
      stage[7].flush_op = stage[7].first_op;
      stage[7].resume_op = stage[7].first_op;
      stage[7].flush_cause = OBL_FLUSH_INTERRUPT;
      return;
    end
    for (int lane = 0; lane < LOADS; lane++) begin
      if (stage[7].load_valid[lane]) begin
        int op_index;
        op_index = stage[7].load_op[lane];
        if (program_ops[op_index].fault) begin
          stage[7].flush = 1'b1;
          stage[7].flush_op = op_index;
          stage[7].resume_op = op_index + 1;
          stage[7].flush_cause = OBL_FLUSH_EXCEPTION;
          return;
        end
        if (verdict_at_edge[lane].mismatch || verdict_at_edge[lane].l1_miss) begin
          stage[7].flush = 1'b1;
          stage[7].flush_op = op_index;
          stage[7].resume_op = op_index;
          stage[7].flush_cause = verdict_at_edge[lane].mismatch ? OBL_FLUSH_MISSPEC :
              OBL_FLUSH_REEXEC;
          // After a misspeculation the load is fetched again and reads the cache
          if (verdict_at_edge[lane].mismatch) begin
            program_ops[op_index].outcome = OBL_OUTCOME_NORMAL;
          end
          return;
        end
      end
    end
  endfunction

  // The edge: drains, fills, events, then the pipeline moves
  function automatic void clock_model();
    int drains;
    bit flush;
    flush  = cmt_all_flush_c8.valid;

    drains = 0;
    while (drains < 2 && sb_granule.size() > 0 && $urandom_range(
        99
    ) < knobs.drain_percent) begin
      l1_mem[sb_granule[0]] = apply_bytes(l1_mem[sb_granule[0]], sb_data[0], sb_mask[0]);
      void'(sb_granule.pop_front());
      void'(sb_mask.pop_front());
      void'(sb_data.pop_front());
      drains++;
    end
    foreach (l1_fill_timer[granule]) begin
      if (l1_fill_timer[granule] > 0) begin
        l1_fill_timer[granule]--;
        if (l1_fill_timer[granule] == 0) l1_present[granule] = 1'b1;
      end
    end
    if ($urandom_range(999) < knobs.evict_percent * 10) begin
      obl_granule_t victim;
      victim = pool[$urandom_range(POOL-1)];
      if (l1_fill_timer[victim] == 0) l1_present[victim] = 1'b0;
    end
    if (event_pending) begin
      svw_count++;
      svw_stamp[STAMP_MODEL_W'(event_pending_line)] = svw_count;
      event_pending = 1'b0;
    end
    if ($urandom_range(99) < knobs.event_percent) begin
      int unsigned row;
      row = $urandom_range(STAMP_MODEL_ROWS - 1);
      if ($urandom_range(99) < knobs.pool_event_percent) begin
        row = STAMP_MODEL_W
            '(pool[$urandom_range(knobs.hot_granules-1)] >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
      end
      svw_count++;
      svw_stamp[row] = svw_count;
    end

    // Loads leaving C5 with a read, for the event count
    if (!hold_at_edge && !flush) begin
      for (int lane = 0; lane < LOADS; lane++) begin
        if (stage[5].valid && stage[5].load_valid[lane] && stage[5].expect_reexec[lane]) begin
          c5_left_need++;
          cause_expected[cause_of(stage[5].why[lane])]++;
        end
      end
    end
    if (flush && stage[5].valid) begin
      for (int lane = 0; lane < LOADS; lane++) begin
        if (stage[5].load_valid[lane] && issued_before_edge[lane]) begin
          flushed_in_c5++;
          cause_expected[cause_of(stage[5].why[lane])]++;
        end
      end
    end

    if (flush) begin
      fetch_op = stage[8].resume_op;
      // A faulting load is done once its exception is taken
      retired_ops = stage[8].resume_op;
      for (int s = FIRST_STAGE; s <= LAST_STAGE; s++) stage[s] = blank_group();
    end else if (!hold_at_edge) begin
      if (stage[7].valid) begin
        write_c7();
        decide_flush();
      end
      if (stage[8].valid) retired_ops = stage[8].first_op + stage[8].op_count;
      for (int s = LAST_STAGE; s > FIRST_STAGE; s--) stage[s] = stage[s-1];
      if (stage[6].valid && $urandom_range(99) < knobs.irq_percent) stage[6].irq = 1'b1;
      stage[4] = next_group();
      if (stage[5].valid && stage[5].load_valid[0] && stage[5].load_valid[1]) cov_pair++;
    end
  endfunction

  // The model moves a little after the edge, so that the design's flops
  // sample the tables as they were in the cycle. What the model needs from
  // the design is taken at the falling edge.
  task automatic cycle();
    @(negedge clk_i);
    if (rst_ni) sample ();
    hold_at_edge = ver_cmt_hold;
    verdict_at_edge = ver_cmt_verdict_c7;
    @(posedge clk_i);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "obl_verify_tb watchdog");
    #0.05;
    if (rst_ni) begin
      clock_model();
      if (u_dut.u_port.retry_q.valid) cov_retry++;
    end
    #0.05;
    drive();
    // The view register moves with C5, so it always belongs to the group there
    check_view_pending = rst_ni;
  endtask

  bit check_view_pending;
  logic hold_at_edge;
  obl_verdict_t [LOADS-1:0] verdict_at_edge;
  obl_granule_t directed_base;

  always @(negedge clk_i) begin
    if (check_view_pending && rst_ni) check_view();
    check_view_pending = 1'b0;
  end

  function automatic void reset_model();
    foreach (svw_ssbf[i]) svw_ssbf[i] = '0;
    foreach (svw_stamp[i]) svw_stamp[i] = '0;
    foreach (svw_sal[i]) svw_sal[i] = '0;
    svw_count = '0;
    written_evt.delete();
    event_pending = 1'b0;
    event_pending_line = '0;
    for (int s = FIRST_STAGE; s <= LAST_STAGE; s++) stage[s] = blank_group();
    sb_granule.delete();
    sb_mask.delete();
    sb_data.delete();
    resp_pending = 1'b0;
    hold_run = 0;
  endfunction

  function automatic void check_reset_outputs();
    if (ver_cmt_hold !== 1'b0 || lsu_l1_commit_req_c5.valid !== 1'b0 ||
        ver_sb_search_c5.valid !== 1'b0 || ver_cmt_verdict_c7[0].valid !== 1'b0 ||
        ver_cmt_verdict_c7[1].valid !== 1'b0 || ver_csr_loads_reexec !== 2'd0) begin
      fail("an output is active in reset");
    end
  endfunction

  task automatic apply_reset(int unsigned cycles);
    #0.3;
    rst_ni = 1'b0;
    reset_model();
    #0.1;
    drive();
    repeat (cycles) begin
      @(negedge clk_i);
      check_reset_outputs();
      @(posedge clk_i);
      cycle_count++;
      #0.1;
    end
    rst_ni = 1'b1;
  endtask

  function automatic void default_knobs();
    knobs = '{
        ops: 3000,
        store_percent: 35,
        load_percent: 45,
        wrong_percent: 25,
        fault_percent: 2,
        miss_percent: 5,
        evict_percent: 2,
        drain_percent: 40,
        irq_percent: 1,
        bubble_percent: 10,
        max_group: 6,
        hot_granules: 4,
        first_ssn: '0,
        reexec_all: 1'b1,
        bypass_percent: 0,
        delayed_percent: 0,
        wrong_shift_percent: 0,
        direct_narrow_percent: 0,
        split_percent: 4,
        event_percent: 10,
        pool_event_percent: 0,
        mark_percent: 0,
        reexec_switch_percent: 0
    };
  endfunction

  function automatic void start_program();
    csr_all_ctrl.reexec_all = knobs.reexec_all;
    foreach (pool[i]) begin
      if (!l1_mem.exists(pool[i])) l1_mem[pool[i]] = {$urandom(), $urandom()};
      l1_present[pool[i]] = 1'b1;
      l1_fill_timer[pool[i]] = 0;
    end
    make_program();
    fetch_op = 0;
    retired_ops = 0;
    verdicts = 0;
    reexec_events = 0;
    reexec_verdicts = 0;
    mismatches = 0;
    expected_mismatches = 0;
    l1_misses = 0;
    c5_left_need = 0;
    flushed_in_c5 = 0;
    cause_events.delete();
    cause_expected.delete();
  endfunction

  localparam obl_reexec_cause_e COUNTED_CAUSES[4] = '{
      OBL_REEXEC_SSBF,
      OBL_REEXEC_STAMP,
      OBL_REEXEC_BYPASS,
      OBL_REEXEC_AGED
  };

  task automatic run_program(int unsigned limit);
    int unsigned start;
    start = cycle_count;
    while (retired_ops < program_ops.size() && cycle_count - start < limit) cycle();
    if (retired_ops < program_ops.size()) fail($sformatf("program stalled at op %0d", retired_ops));
    if (reexec_events != c5_left_need + flushed_in_c5) begin
      fail($sformatf(
           "re-execution events %0d, expected %0d", reexec_events, c5_left_need + flushed_in_c5));
    end
    // REEXEC_ALL loads are counted by no cause counter
    foreach (COUNTED_CAUSES[index]) begin
      obl_reexec_cause_e cause;
      int unsigned       seen;
      int unsigned       wanted;
      cause  = COUNTED_CAUSES[index];
      seen   = cause_events.exists(cause) ? cause_events[cause] : 0;
      wanted = cause_expected.exists(cause) ? cause_expected[cause] : 0;
      if (seen != wanted)
        fail($sformatf("%s events %0d, expected %0d", cause.name(), seen, wanted));
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
    test_start = cycle_count;
  endtask

  task automatic end_test();
    $display("  %s: %0d cycles, %0d verdicts, %0d mismatches, %0d L1 misses", test_name,
             cycle_count - test_start, verdicts, mismatches, l1_misses);
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // Tests
  task automatic test_random(string name);
    begin_test(name);
    apply_reset(3);
    start_program();
    run_program(200000);
    end_test();
  endtask

  // Spill and fill in one group, stale and correct fill values
  task automatic test_spill_fill();
    begin_test("spill_fill_one_group");
    default_knobs();
    apply_reset(3);
    start_program();
    program_ops = new[40];
    for (int i = 0; i < 40; i += 2) begin
      program_ops[i] = blank_op();
      program_ops[i].kind = OP_STORE;
      program_ops[i].granule = pool[0];
      program_ops[i].size = OBL_SIZE_D;
      program_ops[i].mask = 8'hff;
      program_ops[i].data = {$urandom(), $urandom()};
      program_ops[i+1] = blank_op();
      program_ops[i+1].kind = OP_LOAD;
      program_ops[i+1].granule = pool[0];
      program_ops[i+1].size = OBL_SIZE_D;
      program_ops[i+1].pred_op = i;
    end
    finish_program();
    for (int i = 0; i < 40; i += 2) begin
      program_ops[i+1].has_stale = 1'b1;
      program_ops[i+1].stale = i == 0 ? l1_mem[pool[0]] : program_ops[i-2].data;
    end
    knobs.miss_percent = 0;
    knobs.bubble_percent = 0;
    knobs.irq_percent = 0;
    knobs.max_group = 2;
    knobs.wrong_percent = 50;
    run_program(5000);
    if (expected_mismatches == 0) fail("no stale fill was presented");
    end_test();
  endtask

  // Two loads a group on a hit-only stream cost one extra cycle a group
  task automatic test_port_sharing();
    int unsigned start;
    int unsigned pair_cycles;
    int unsigned single_cycles;
    default_knobs();
    knobs.miss_percent = 0;
    knobs.evict_percent = 0;
    knobs.wrong_percent = 0;
    knobs.fault_percent = 0;
    knobs.irq_percent = 0;
    knobs.bubble_percent = 0;
    knobs.store_percent = 0;
    knobs.load_percent = 100;
    knobs.ops = 400;

    begin_test("port_sharing_two_loads");
    knobs.max_group = 2;
    apply_reset(3);
    start_program();
    start = cycle_count;
    run_program(5000);
    pair_cycles = cycle_count - start;
    // The first group enters C4 one edge after the start and retires four later
    if (pair_cycles != 2 * (knobs.ops / 2) + 5) begin
      fail($sformatf(
           "200 groups of two loads took %0d cycles, expected %0d",
           pair_cycles,
           2 * (knobs.ops / 2) + 5
           ));
    end
    end_test();

    begin_test("one_load_per_group_no_hold");
    knobs.max_group = 1;
    apply_reset(3);
    start_program();
    start = cycle_count;
    run_program(5000);
    single_cycles = cycle_count - start;
    if (single_cycles != knobs.ops + 5) begin
      fail($sformatf("400 single loads took %0d cycles, expected %0d", single_cycles, knobs.ops + 5
           ));
    end
    end_test();
  endtask

  // Directed programs of bypassing loads
  op_t directed[$];
  int directed_wanted;

  function automatic obl_granule_t case_granule(int index);
    return directed_base + obl_granule_t'(8 * index);
  endfunction

  function automatic obl_granule_t alias_granule(obl_granule_t granule);
    return granule ^ (obl_granule_t'(1) << SSBF_INDEX_W);
  endfunction

  function automatic obl_line_t line_of(obl_granule_t granule);
    return obl_line_t'(granule >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
  endfunction

  function automatic int add_store(obl_granule_t granule, obl_size_e size, logic [2:0] offset);
    op_t op;
    op = blank_op();
    op.kind = OP_STORE;
    op.granule = granule;
    op.size = size;
    op.offset = offset;
    op.mask = load_mask(size, offset);
    op.data = {$urandom(), $urandom()};
    directed.push_back(op);
    return directed.size() - 1;
  endfunction

  // An 8-byte store at offset that runs into high
  function automatic int add_split_store(obl_granule_t low, logic [2:0] offset,
                                         obl_granule_t high);
    int index;
    index = add_store(low, OBL_SIZE_D, offset);
    make_split(directed[index], OBL_SIZE_D, offset, high);
    return index;
  endfunction

  function automatic int add_load(obl_granule_t granule, obl_size_e size, logic [2:0] offset,
                                  obl_outcome_e outcome, int pred_op, int want_reexec);
    op_t op;
    op = blank_op();
    op.kind = OP_LOAD;
    op.granule = granule;
    op.size = size;
    op.offset = offset;
    op.is_unsigned = 1'($urandom());
    op.outcome = outcome;
    op.pred_op = pred_op;
    op.want_reexec = want_reexec;
    if (want_reexec >= 0) directed_wanted++;
    directed.push_back(op);
    return directed.size() - 1;
  endfunction

  function automatic void add_fillers(int count);
    repeat (count) directed.push_back(blank_op());
  endfunction

  task automatic run_directed(int unsigned limit);
    program_ops = new[directed.size()];
    foreach (directed[i]) program_ops[i] = directed[i];
    finish_program();
    directed_checked = 0;
    run_program(limit);
    if (directed_checked != directed_wanted) begin
      fail($sformatf("%0d of %0d directed loads checked", directed_checked, directed_wanted));
    end
  endtask

  function automatic void directed_knobs(bit reexec_all);
    default_knobs();
    knobs.reexec_all = reexec_all;
    knobs.miss_percent = 0;
    knobs.evict_percent = 0;
    knobs.wrong_percent = 0;
    knobs.irq_percent = 0;
    knobs.bubble_percent = 0;
    knobs.event_percent = 0;
    knobs.max_group = 1;
    directed.delete();
    directed_wanted = 0;
  endfunction

  // One condition of the bypass check at a time, each on its own line, so
  // that a report on one case never reaches another
  task automatic test_bypass_cases();
    int store;
    int other;
    int index;
    begin_test("bypass_check_cases");
    directed_knobs(1'b0);
    apply_reset(3);
    start_program();

    // No store since reset: the SSBF shows 0 and the log entry 0 is empty
    index = add_load(case_granule(0), OBL_SIZE_W, 3'd0, OBL_OUTCOME_EXTRACT, PRED_FIXED, 1);
    directed[index].pred_ssn = '0;
    add_fillers(2);

    // Every condition holds
    store = add_store(case_granule(1), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(1), OBL_SIZE_W, 3'd4, OBL_OUTCOME_EXTRACT, store, 0));
    store = add_store(case_granule(2), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(2), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 0));
    store = add_store(case_granule(3), OBL_SIZE_W, 3'd4);
    add_fillers(FILLER);
    void'(add_load(case_granule(3), OBL_SIZE_B, 3'd6, OBL_OUTCOME_EXTRACT, store, 0));
    store = add_store(case_granule(4), OBL_SIZE_H, 3'd2);
    add_fillers(FILLER);
    void'(add_load(case_granule(4), OBL_SIZE_H, 3'd2, OBL_OUTCOME_EXTRACT, store, 0));

    // A later store to the entry, of the same granule or an alias
    store = add_store(case_granule(5), OBL_SIZE_D, 3'd0);
    void'(add_store(case_granule(5), OBL_SIZE_B, 3'd7));
    add_fillers(FILLER);
    void'(add_load(case_granule(5), OBL_SIZE_W, 3'd0, OBL_OUTCOME_EXTRACT, store, 1));
    store = add_store(case_granule(6), OBL_SIZE_D, 3'd0);
    void'(add_store(alias_granule(case_granule(6)), OBL_SIZE_D, 3'd0));
    add_fillers(FILLER);
    void'(add_load(case_granule(6), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));

    // The log shows another granule on the same SSBF entry
    store = add_store(alias_granule(case_granule(7)), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(7), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));

    // The store's mask misses bytes of the load
    store = add_store(case_granule(8), OBL_SIZE_W, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(8), OBL_SIZE_W, 3'd4, OBL_OUTCOME_EXTRACT, store, 1));
    store = add_store(case_granule(9), OBL_SIZE_H, 3'd2);
    add_fillers(FILLER);
    void'(add_load(case_granule(9), OBL_SIZE_W, 3'd0, OBL_OUTCOME_EXTRACT, store, 1));

    // Split store
    store = add_split_store(case_granule(10), 3'd5, case_granule(10) + 1'b1);
    add_fillers(FILLER);
    void'(add_load(case_granule(10), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));

    // Shift off by one, and off by the store's offset
    store = add_store(case_granule(11), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    index = add_load(case_granule(11), OBL_SIZE_W, 3'd4, OBL_OUTCOME_EXTRACT, store, 1);
    directed[index].shift_error = 1;
    store = add_store(case_granule(12), OBL_SIZE_W, 3'd4);
    add_fillers(FILLER);
    index = add_load(case_granule(12), OBL_SIZE_B, 3'd5, OBL_OUTCOME_EXTRACT, store, 1);
    directed[index].shift_error = 4;

    // Direct mapping of a narrow pair
    store = add_store(case_granule(13), OBL_SIZE_W, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(13), OBL_SIZE_W, 3'd0, OBL_OUTCOME_DIRECT, store, 1));

    // Review S1: a report on the load's line after the store committed
    store = add_store(case_granule(14), OBL_SIZE_D, 3'd0);
    directed[store].has_event = 1'b1;
    directed[store].event_line = line_of(case_granule(14));
    add_fillers(FILLER);
    void'(add_load(case_granule(14), OBL_SIZE_W, 3'd0, OBL_OUTCOME_EXTRACT, store, 1));
    store = add_store(case_granule(15), OBL_SIZE_D, 3'd0);
    directed[store].has_event = 1'b1;
    directed[store].event_line = line_of(case_granule(15));
    add_fillers(FILLER);
    void'(add_load(case_granule(15), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));

    // A report on another line, and one before the store committed
    store = add_store(case_granule(16), OBL_SIZE_D, 3'd0);
    directed[store].has_event = 1'b1;
    directed[store].event_line = line_of(case_granule(100));
    add_fillers(FILLER);
    void'(add_load(case_granule(16), OBL_SIZE_W, 3'd0, OBL_OUTCOME_EXTRACT, store, 0));
    other = add_store(case_granule(101), OBL_SIZE_D, 3'd0);
    directed[other].has_event = 1'b1;
    directed[other].event_line = line_of(case_granule(17));
    add_fillers(FILLER);
    store = add_store(case_granule(17), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(17), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 0));

    // Delayed loads read the cache and take the cache-reading check
    store = add_store(case_granule(18), OBL_SIZE_D, 3'd0);
    add_fillers(FILLER);
    void'(add_load(case_granule(18), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DELAYED, store, 0));
    index = add_load(case_granule(18), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DELAYED, store, 1);
    directed[index].ref_delta = -1;

    run_directed(20000);
    end_test();
  endtask

  // An 8-byte store at offset 5 within a line, across a line and across a
  // page, with loads of each granule that bypass from it and that read the
  // cache, close behind it and after it has written the tables. Every load
  // is checked for its training view too, which must show the split store
  // for a load of either granule. The fourth store takes SSN 0.
  task automatic test_split_store_loads();
    obl_granule_t low;
    obl_granule_t high;
    int           store;
    int           other;
    begin_test("split_store_loads");
    directed_knobs(1'b0);
    knobs.first_ssn = 16'hfffc;
    apply_reset(3);
    start_program();
    for (int crossing = 0; crossing < 3; crossing++) begin
      for (int gap = 0; gap < 2; gap++) begin
        low = case_granule(20 + 4 * crossing + 2 * gap);
        case (crossing)
          0: low[2:0] = 3'd2;
          1: low[2:0] = 3'd7;
          default: low[PAGE_OFFSET_W-GRANULE_OFFSET_W-1:0] = '1;
        endcase
        high = low + 1'b1;
        // The other page shares the SSBF index of the granule after low
        if (crossing == 2) begin
          high[GRANULE_ADDR_W-1:PAGE_OFFSET_W-GRANULE_OFFSET_W+1] = (PPN_W - 1)'(~low >> 10);
        end
        store = add_split_store(low, 3'd5, high);
        add_fillers(gap == 0 ? 0 : FILLER);
        // lbu 6 of low takes shift 1 and lbu 1 of high shift 4. A split
        // store never passes the bypass check.
        void'(add_load(low, OBL_SIZE_B, 3'd6, OBL_OUTCOME_EXTRACT, store, 1));
        void'(add_load(high, OBL_SIZE_B, 3'd1, OBL_OUTCOME_EXTRACT, store, 1));
        void'(add_load(high, OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));
        // Cache-reading loads of either granule, one the store did not write
        void'(add_load(low, OBL_SIZE_W, 3'd4, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        void'(add_load(high, OBL_SIZE_H, 3'd2, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        void'(add_load(low, OBL_SIZE_B, 3'd1, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        if (crossing == 2) begin
          void'(add_load(low + 1'b1, OBL_SIZE_D, 3'd0, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        end
        add_fillers(FILLER);

        // A whole store to the high granule takes its SSBF entry
        other = add_store(high, OBL_SIZE_D, 3'd0);
        add_fillers(gap == 0 ? 1 : FILLER);
        void'(add_load(high, OBL_SIZE_B, 3'd1, OBL_OUTCOME_EXTRACT, store, 1));
        void'(add_load(high, OBL_SIZE_H, 3'd2, OBL_OUTCOME_EXTRACT, other, 0));
        void'(add_load(high, OBL_SIZE_W, 3'd4, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        void'(add_load(low, OBL_SIZE_B, 3'd7, OBL_OUTCOME_NORMAL, PRED_NEAR, 0));
        add_fillers(FILLER);
      end
    end
    run_directed(20000);
    end_test();
  endtask

  // Stores still in C4 to C7 when the load checks, with reports in between.
  // A forwarded entry carries the load's own stamp and passes, while a store
  // that committed before the report makes the load re-execute, so the
  // filter model decides each case.
  task automatic test_bypass_in_flight();
    int store;
    int other;
    begin_test("bypass_from_stores_in_flight");
    directed_knobs(1'b0);
    knobs.max_group = 3;
    apply_reset(3);
    start_program();
    for (int pair = 0; pair < 60; pair++) begin
      other = add_store(case_granule(100 + pair % 8), OBL_SIZE_B, 3'd1);
      directed[other].has_event = 1'b1;
      directed[other].event_line = line_of(case_granule(pair));
      add_fillers(pair % 6);
      store = add_store(case_granule(pair), OBL_SIZE_D, 3'd0);
      add_fillers(pair % 3);
      void'(add_load(case_granule(pair), OBL_SIZE_W, 3'd4, OBL_OUTCOME_EXTRACT, store, -1));
      add_fillers(FILLER);
    end
    run_directed(20000);
    end_test();
  endtask

  // REEXEC_ALL overrides a bypass that would pass
  task automatic test_bypass_reexec_all();
    int store;
    begin_test("bypass_reexec_all");
    directed_knobs(1'b1);
    apply_reset(3);
    start_program();
    for (int pair = 0; pair < 4; pair++) begin
      store = add_store(case_granule(pair), OBL_SIZE_D, 3'd0);
      add_fillers(FILLER);
      void'(add_load(case_granule(pair), OBL_SIZE_D, 3'd0, OBL_OUTCOME_DIRECT, store, 1));
      void'(add_load(case_granule(pair), OBL_SIZE_H, 3'd6, OBL_OUTCOME_EXTRACT, store, 1));
    end
    run_directed(5000);
    end_test();
  endtask

  function automatic void bypass_knobs();
    default_knobs();
    knobs.reexec_all = 1'b0;
    knobs.wrong_percent = 0;
    knobs.bypass_percent = 50;
    knobs.delayed_percent = 10;
    knobs.wrong_shift_percent = 8;
    knobs.direct_narrow_percent = 4;
    knobs.split_percent = 5;
    knobs.pool_event_percent = 60;
  endfunction

  // REEXEC_ALL switching under traffic, also while a group waits in C5
  task automatic test_reexec_all_switching();
    int unsigned held_before;
    begin_test("random_reexec_all_switching");
    bypass_knobs();
    knobs.reexec_switch_percent = 10;
    knobs.miss_percent = 20;
    apply_reset(3);
    start_program();
    held_before = cov_switch_held;
    run_program(200000);
    if (cov_switch_held == held_before) fail("REEXEC_ALL never switched while a group waited in C5");
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    default_knobs();
    apply_reset(3);
    start_program();
    repeat (1500) cycle();
    // Program restarts from what L1 holds; the SB is discarded by reset.
    // A group is already in C4 in the first cycle after the release.
    apply_reset(2);
    start_program();
    stage[4] = next_group();
    drive();
    run_program(200000);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("obl_verify_tb seed %0d", seed);
    tests_passed = 0;
    tests_failed = 0;
    cycle_count = 0;
    csr_all_ctrl = '{reexec_all: 1'b1, predictor_enable: 1'b1, counters_enable: 1'b1};
    directed_base = GRANULE_ADDR_W'({$urandom(), $urandom()});
    // Pool: two granules share an SSBF index, two share a stamp row
    pool[0] = GRANULE_ADDR_W'({$urandom(), $urandom()});
    pool[1] = pool[0] ^ (obl_granule_t'(1) << SSBF_INDEX_W);
    pool[2] = pool[0] + 1'b1;
    for (int i = 3; i < POOL; i++) pool[i] = GRANULE_ADDR_W'({$urandom(), $urandom()});
    rst_ni = 1'b1;
    reset_model();
    drive();

    test_spill_fill();
    test_port_sharing();
    default_knobs();
    test_random("random_mixed");
    default_knobs();
    knobs.miss_percent  = 30;
    knobs.evict_percent = 10;
    test_random("random_misses");
    default_knobs();
    knobs.hot_granules = 2;
    knobs.drain_percent = 10;
    knobs.max_group = 4;
    test_random("random_one_granule_slow_drain");
    default_knobs();
    knobs.first_ssn = 16'hff00;
    knobs.ops = 2000;
    test_random("random_ssn_wrap");
    test_reset_mid_traffic();
    test_bypass_cases();
    test_split_store_loads();
    test_bypass_in_flight();
    test_bypass_reexec_all();
    bypass_knobs();
    test_random("random_bypass");
    bypass_knobs();
    knobs.miss_percent = 20;
    knobs.evict_percent = 10;
    knobs.max_group = 4;
    test_random("random_bypass_misses");
    bypass_knobs();
    knobs.first_ssn = 16'hff00;
    knobs.hot_granules = 2;
    knobs.ops = 2000;
    test_random("random_bypass_ssn_wrap");
    bypass_knobs();
    knobs.mark_percent = 40;
    knobs.delayed_percent = 30;
    knobs.pool_event_percent = 20;
    test_random("random_event_marks");
    test_reexec_all_switching();

    $display("coverage: pairs %0d retries %0d miss_verdicts %0d mismatches %0d", cov_pair,
             cov_retry, cov_miss_verdict, cov_mismatch);
    $display("coverage: same_group_store %0d pipe_store %0d sb_bytes %0d hold_with_flush %0d",
             cov_same_group_store, cov_pipe_store, cov_sb_bytes, cov_hold_flush);
    $display("coverage: REEXEC_ALL switched while held %0d", cov_switch_held);
    $display("coverage: bypass kept %0d re-executed %0d mismatched %0d, cache kept %0d",
             cov_bypass_kept, cov_bypass_reexec, cov_bypass_mismatch, cov_cache_kept);
    $display("coverage: training view logged %0d not logged %0d", cov_logged[1], cov_logged[0]);
    $display("coverage: logged to a split store, low granule %0d high granule %0d",
             cov_split_logged[0], cov_split_logged[1]);
    for (int why = 0; why < WHY_COUNT; why++) begin
      why_e reason;
      reason = why_e'(why);
      $display("coverage: filter %s %0d", reason.name(), cov_why[why]);
      if (reason != WHY_FAULT && cov_why[why] == 0) begin
        $display("FAIL coverage: filter case %s never reached", reason.name());
        tests_failed++;
      end
    end
    $display("coverage: bypass kept on a forwarded entry after a report %0d", cov_forward_event);
    if (cov_pair == 0 || cov_retry == 0 || cov_miss_verdict == 0 || cov_mismatch == 0 ||
        cov_same_group_store == 0 || cov_pipe_store == 0 || cov_sb_bytes == 0 ||
        cov_bypass_kept == 0 || cov_bypass_reexec == 0 || cov_bypass_mismatch == 0 ||
        cov_cache_kept == 0 || cov_logged[0] == 0 || cov_logged[1] == 0 ||
        cov_split_logged[0] == 0 || cov_split_logged[1] == 0 ||
        cov_forward_event == 0) begin
      $display("FAIL coverage: a case was never reached");
      tests_failed++;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "obl_verify_tb failed");
    $finish;
  end

endmodule
