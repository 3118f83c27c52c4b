// Verify unit testbench
//
// A fixed program of loads and stores runs through our own model of C4 to
// C8, an L1 with misses and fills, a store buffer that drains at random and
// the SVW tables. Each load's correct value comes from one in-order pass over
// the program, so a verdict is right only if verify rebuilt memory from L1,
// the SB and the older stores still in flight. Flushes refetch from the load,
// as the commit pipeline does.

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
    obl_ssn_t       pred_ssn;
    obl_data_t      expected;
    bit             has_stale;
    obl_data_t      stale;
    obl_ssn_t       expected_ssbf;
    obl_sal_entry_t expected_sal;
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
    bit               store_valid[STORES];
    int               store_op[STORES];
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
  } knobs_t;

  logic                                                clk_i;
  logic                                                rst_ni;

  obl_csr_ctrl_t                                       csr_all_ctrl;
  obl_cmt_load_t       [ LOADS-1:0]                    cmt_ver_load_c4;
  obl_cmt_store_t      [STORES-1:0]                    cmt_ver_store_c4;
  obl_cmt_store_t      [STORES-1:0]                    cmt_ver_store_c5;
  obl_cmt_store_t      [STORES-1:0]                    cmt_ver_store_c6;
  obl_cmt_store_t      [STORES-1:0]                    cmt_ver_store_c7;
  obl_flush_t                                          cmt_all_flush_c8;
  logic                                                ver_cmt_hold;
  obl_verdict_t        [ LOADS-1:0]                    ver_cmt_verdict_c7;
  logic                [ LOADS-1:0][ SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4;
  obl_ssn_t            [ LOADS-1:0]                    svw_ver_ssbf_ssn_c4;
  logic                [ LOADS-1:0][STAMP_INDEX_W-1:0] ver_svw_stamp_index_c4;
  obl_evt_t            [ LOADS-1:0]                    svw_ver_stamp_c4;
  logic                [ LOADS-1:0][  SAL_INDEX_W-1:0] ver_svw_sal_index_c4;
  obl_sal_entry_t      [ LOADS-1:0]                    svw_ver_sal_c4;
  obl_sb_search_req_t                                  ver_sb_search_c5;
  obl_sb_search_resp_t                                 sb_ver_search_c6;
  obl_l1_commit_req_t                                  lsu_l1_commit_req_c5;
  obl_l1_commit_resp_t                                 l1_lsu_commit_resp_c6;
  logic                [       1:0]                    ver_csr_loads_reexec;

  obl_verify u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .csr_all_ctrl          (csr_all_ctrl),
      .cmt_ver_load_c4       (cmt_ver_load_c4),
      .cmt_ver_store_c4      (cmt_ver_store_c4),
      .cmt_ver_store_c5      (cmt_ver_store_c5),
      .cmt_ver_store_c6      (cmt_ver_store_c6),
      .cmt_ver_store_c7      (cmt_ver_store_c7),
      .cmt_all_flush_c8      (cmt_all_flush_c8),
      .ver_cmt_hold          (ver_cmt_hold),
      .ver_cmt_verdict_c7    (ver_cmt_verdict_c7),
      .ver_svw_ssbf_index_c4 (ver_svw_ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_index_c4(ver_svw_stamp_index_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (ver_svw_sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_sb_search_c5      (ver_sb_search_c5),
      .sb_ver_search_c6      (sb_ver_search_c6),
      .lsu_l1_commit_req_c5  (lsu_l1_commit_req_c5),
      .l1_lsu_commit_resp_c6 (l1_lsu_commit_resp_c6),
      .ver_csr_loads_reexec  (ver_csr_loads_reexec)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // SVW tables, read combinationally like the real unit
  obl_ssn_t       svw_ssbf  [SSBF_ENTRIES];
  obl_evt_t       svw_stamp [  STAMP_ROWS];
  obl_sal_entry_t svw_sal   [ SAL_ENTRIES];
  obl_evt_t       svw_count;

  always_comb begin
    for (int lane = 0; lane < LOADS; lane++) begin
      svw_ver_ssbf_ssn_c4[lane] = svw_ssbf[ver_svw_ssbf_index_c4[lane]];
      svw_ver_stamp_c4[lane]    = svw_stamp[ver_svw_stamp_index_c4[lane]];
      svw_ver_sal_c4[lane]      = svw_sal[ver_svw_sal_index_c4[lane]];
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
    op.pred_ssn = '0;
    op.expected = '0;
    op.has_stale = 1'b0;
    op.stale = '0;
    op.expected_ssbf = '0;
    op.expected_sal = '0;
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
    end
    for (int lane = 0; lane < STORES; lane++) begin
      group.store_valid[lane] = 1'b0;
      group.store_op[lane] = 0;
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

  // Program generation and the in-order pass
  function automatic void make_program();
    obl_data_t      arch_mem       [obl_granule_t];
    obl_ssn_t       arch_ssbf      [int];
    obl_sal_entry_t arch_sal       [int];
    obl_ssn_t       ssn;
    obl_ssn_t       youngest_store;
    program_ops = new[knobs.ops];
    foreach (pool[i]) arch_mem[pool[i]] = l1_mem[pool[i]];
    ssn = knobs.first_ssn;
    youngest_store = ssn;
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
        op.mask   = obl_byte_mask_t'(((1 << (1 << op.size)) - 1) << op.offset);
        op.data   = {$urandom(), $urandom()};
        ssn++;
        op.ssn = ssn;
        youngest_store = ssn;
        arch_mem[op.granule] = apply_bytes(arch_mem[op.granule], op.data, op.mask);
        arch_ssbf[int'(SSBF_INDEX_W'(op.granule))] = ssn;
        arch_sal[int'(SAL_INDEX_W'(ssn))] = '{
            valid: 1'b1,
            granule: op.granule,
            mask: op.mask,
            split: 1'b0,
            evt: '0
        };
      end else if (pick < knobs.store_percent + knobs.load_percent) begin
        op.kind = OP_LOAD;
        op.size = obl_size_e'($urandom_range(3));
        op.offset = 3'($urandom_range(8 - (1 << op.size)));
        op.is_unsigned = 1'($urandom());
        op.fault = $urandom_range(99) < knobs.fault_percent;
        op.pred_ssn = youngest_store - obl_ssn_t'($urandom_range(4));
        op.expected = load_bytes(arch_mem[op.granule], op.offset, op.size, op.is_unsigned);
        op.expected_ssbf = arch_ssbf.exists(int'(SSBF_INDEX_W'(op.granule))) ?
            arch_ssbf[int'(SSBF_INDEX_W'(op.granule))] : '0;
        op.expected_sal = arch_sal.exists(int'(SAL_INDEX_W'(op.pred_ssn))) ?
            arch_sal[int'(SAL_INDEX_W'(op.pred_ssn))] : '0;
      end else begin
        op.kind = OP_OTHER;
      end
      program_ops[i] = op;
    end
  endfunction

  function automatic obl_data_t load_value(int op_index);
    obl_data_t value;
    obl_data_t flip;
    value = program_ops[op_index].expected;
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
      if (kind == OP_LOAD) begin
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
    end
    return port;
  endfunction

  // Inputs for the cycle that has just begun
  function automatic void drive();
    bit pipe_empty;
    pipe_empty = 1'b1;
    for (int s = FIRST_STAGE + 1; s <= LAST_STAGE; s++) if (stage[s].valid) pipe_empty = 1'b0;
    cmt_ver_load_c4 = '0;
    for (int lane = 0; lane < LOADS; lane++) begin
      if (stage[4].valid && stage[4].load_valid[lane]) begin
        op_t op;
        op = program_ops[stage[4].load_op[lane]];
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
        cmt_ver_load_c4[lane].ref_ssn = op.pred_ssn - 1'b1;
        cmt_ver_load_c4[lane].ref_evt = svw_count;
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
            program_ops[stage[s].store_op[lane]].granule == granule) begin
          if (s == 5) cov_same_group_store++;
          else cov_pipe_store++;
        end
      end
    end
  endfunction

  function automatic void check_verdict(int lane);
    op_t          op;
    obl_verdict_t verdict;
    bit           wrong;
    op = program_ops[stage[7].load_op[lane]];
    verdict = ver_cmt_verdict_c7[lane];
    verdicts++;
    wrong = stage[7].value[lane] != op.expected;
    if (op.fault) begin
      if (verdict.reexecuted || verdict.mismatch || verdict.l1_miss) begin
        fail($sformatf("faulting load op %0d was verified", stage[7].load_op[lane]));
      end
      return;
    end
    reexec_verdicts++;
    if (!verdict.reexecuted) fail($sformatf("load op %0d not re-executed", stage[7].load_op[lane]));
    if (verdict.l1_miss) begin
      l1_misses++;
      cov_miss_verdict++;
      if (stage[7].oldest[lane]) fail("oldest load reported an L1 miss");
      if (!stage[7].saw_miss[lane]) fail("L1 miss reported without a missing read");
      if (verdict.mismatch) fail("mismatch together with an L1 miss");
      return;
    end
    if (verdict.mismatch) mismatches++;
    if (wrong) begin
      expected_mismatches++;
      cov_mismatch++;
    end
    if (verdict.mismatch != wrong) begin
      fail($sformatf(
           "load op %0d lane %0d: mismatch %b, value %h, correct %h",
           stage[7].load_op[lane],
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
        if (u_dut.view_c5_q[lane].sal.valid !== op.expected_sal.valid ||
            u_dut.view_c5_q[lane].sal.granule !== op.expected_sal.granule ||
            u_dut.view_c5_q[lane].sal.mask !== op.expected_sal.mask ||
            u_dut.view_c5_q[lane].sal.split !== op.expected_sal.split) begin
          fail($sformatf(
               "load op %0d log view %p expected %p",
               stage[5].load_op[lane],
               u_dut.view_c5_q[lane].sal,
               op.expected_sal
               ));
        end
        if (u_dut.view_c5_q[lane].ref_ssn !== op.pred_ssn - 1'b1 ||
            u_dut.view_c5_q[lane].pred_ssn !== op.pred_ssn) begin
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
            (ver_cmt_verdict_c7[lane_load].mismatch || ver_cmt_verdict_c7[lane_load].l1_miss ||
             program_ops[group.load_op[lane_load]].fault)) begin
          stop = 1'b1;
        end
      end
      if (!stop) begin
        op_t op;
        op = program_ops[group.store_op[lane]];
        sb_granule.push_back(op.granule);
        sb_mask.push_back(op.mask);
        sb_data.push_back(op.data);
        svw_ssbf[SSBF_INDEX_W'(op.granule)] = op.ssn;
        svw_sal[SAL_INDEX_W'(op.ssn)] = '{
            valid: 1'b1,
            granule: op.granule,
            mask: op.mask,
            split: 1'b0,
            evt: svw_count
        };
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
        if (ver_cmt_verdict_c7[lane].mismatch || ver_cmt_verdict_c7[lane].l1_miss) begin
          stage[7].flush = 1'b1;
          stage[7].flush_op = op_index;
          stage[7].resume_op = op_index;
          stage[7].flush_cause = ver_cmt_verdict_c7[lane].mismatch ? OBL_FLUSH_MISSPEC :
              OBL_FLUSH_REEXEC;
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
    if ($urandom_range(9) == 0) begin
      svw_count++;
      svw_stamp[$urandom_range(STAMP_ROWS-1)] = svw_count;
    end

    // Loads leaving C5 with a read, for the event count
    if (!ver_cmt_hold && !flush) begin
      for (int lane = 0; lane < LOADS; lane++) begin
        if (stage[5].valid && stage[5].load_valid[lane] &&
            !program_ops[stage[5].load_op[lane]].fault) begin
          c5_left_need++;
        end
      end
    end
    if (flush && stage[5].valid) begin
      for (int lane = 0; lane < LOADS; lane++) begin
        if (stage[5].load_valid[lane] && issued_before_edge[lane]) flushed_in_c5++;
      end
    end

    if (flush) begin
      fetch_op = stage[8].resume_op;
      // A faulting load is done once its exception is taken
      retired_ops = stage[8].resume_op;
      for (int s = FIRST_STAGE; s <= LAST_STAGE; s++) stage[s] = blank_group();
    end else if (!ver_cmt_hold) begin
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

  task automatic cycle();
    @(negedge clk_i);
    if (rst_ni) sample ();
    @(posedge clk_i);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "obl_verify_tb watchdog");
    if (rst_ni) begin
      clock_model();
      if (u_dut.u_port.retry_q.valid) cov_retry++;
    end
    #0.1;
    drive();
    // The view register moves with C5, so it always belongs to the group there
    check_view_pending = rst_ni;
  endtask

  bit check_view_pending;

  always @(negedge clk_i) begin
    if (check_view_pending && rst_ni) check_view();
    check_view_pending = 1'b0;
  end

  function automatic void reset_model();
    foreach (svw_ssbf[i]) svw_ssbf[i] = '0;
    foreach (svw_stamp[i]) svw_stamp[i] = '0;
    foreach (svw_sal[i]) svw_sal[i] = '0;
    svw_count = '0;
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
        first_ssn: '0
    };
  endfunction

  function automatic void start_program();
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
  endfunction

  task automatic run_program(int unsigned limit);
    int unsigned start;
    start = cycle_count;
    while (retired_ops < program_ops.size() && cycle_count - start < limit) cycle();
    if (retired_ops < program_ops.size()) fail($sformatf("program stalled at op %0d", retired_ops));
    if (reexec_events != c5_left_need + flushed_in_c5) begin
      fail($sformatf(
           "re-execution events %0d, expected %0d", reexec_events, c5_left_need + flushed_in_c5));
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
      program_ops[i].mask = 8'hff;
      program_ops[i].data = {$urandom(), $urandom()};
      program_ops[i].ssn = obl_ssn_t'(i / 2 + 1);
      program_ops[i+1] = blank_op();
      program_ops[i+1].kind = OP_LOAD;
      program_ops[i+1].granule = pool[0];
      program_ops[i+1].size = OBL_SIZE_D;
      program_ops[i+1].expected = program_ops[i].data;
      program_ops[i+1].has_stale = 1'b1;
      program_ops[i+1].stale = i == 0 ? l1_mem[pool[0]] : program_ops[i-2].data;
      program_ops[i+1].expected_ssbf = program_ops[i].ssn;
      program_ops[i+1].pred_ssn = program_ops[i].ssn;
      program_ops[i+1].expected_sal = '{
          valid: 1'b1,
          granule: pool[0],
          mask: 8'hff,
          split: 1'b0,
          evt: '0
      };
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

    $display("coverage: pairs %0d retries %0d miss_verdicts %0d mismatches %0d", cov_pair,
             cov_retry, cov_miss_verdict, cov_mismatch);
    $display("coverage: same_group_store %0d pipe_store %0d sb_bytes %0d hold_with_flush %0d",
             cov_same_group_store, cov_pipe_store, cov_sb_bytes, cov_hold_flush);
    if (cov_pair == 0 || cov_retry == 0 || cov_miss_verdict == 0 || cov_mismatch == 0 ||
        cov_same_group_store == 0 || cov_pipe_store == 0 || cov_sb_bytes == 0) begin
      $display("FAIL coverage: a case was never reached");
      tests_failed++;
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "obl_verify_tb failed");
    $finish;
  end

endmodule
