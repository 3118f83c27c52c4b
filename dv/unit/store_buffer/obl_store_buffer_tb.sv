// Store buffer unit testbench
//
// We keep our own model of the buffer as the specification states it: a list
// of entries from oldest to youngest, coalescing into the youngest one, drain
// of up to two per cycle and a search that overlays entries oldest first. A
// second, coalescing-free check keeps two memory images (every store in
// program order, and what the drain ports wrote) and compares them whenever
// the buffer is empty.

module obl_store_buffer_tb;
  import obl_pkg::*;

  localparam int unsigned LANES = COMMIT_STORE_LANES;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned HOT_GRANULES = 4;

  // Model entry
  typedef struct {
    obl_granule_t   granule;
    obl_byte_mask_t mask;
    obl_data_t      data;
    obl_ssn_t       first_ssn;
    obl_ssn_t       last_ssn;
    bit             sealed;
  } model_entry_t;

  logic                               clk_i;
  logic                               rst_ni;

  obl_cmt_store_t      [   LANES-1:0] cmt_sb_write_c7;
  logic                               cmt_sb_fence;
  logic                [SB_INDEX_W:0] sb_cmt_free_count;
  logic                               sb_empty;
  obl_sb_search_req_t                 ver_sb_search_c5;
  obl_sb_search_resp_t                sb_ver_search_c6;
  obl_l1_drain_t       [   LANES-1:0] lsu_l1_drain;
  logic                [   LANES-1:0] l1_lsu_drain_ready;
  obl_ssn_t                           ssn_commit_ssn;
  obl_ssn_t                           sb_drained_ssn;
  logic                               sb_csr_full;

  obl_store_buffer u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmt_sb_write_c7   (cmt_sb_write_c7),
      .cmt_sb_fence      (cmt_sb_fence),
      .sb_cmt_free_count (sb_cmt_free_count),
      .sb_empty          (sb_empty),
      .ver_sb_search_c5  (ver_sb_search_c5),
      .sb_ver_search_c6  (sb_ver_search_c6),
      .lsu_l1_drain      (lsu_l1_drain),
      .l1_lsu_drain_ready(l1_lsu_drain_ready),
      .ssn_commit_ssn    (ssn_commit_ssn),
      .sb_drained_ssn    (sb_drained_ssn),
      .sb_csr_full       (sb_csr_full)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Stimulus for the next cycle
  obl_cmt_store_t      [LANES-1:0] stim_write;
  logic                            stim_fence;
  logic                [LANES-1:0] stim_ready;
  obl_sb_search_req_t              stim_search;
  logic                            stim_rst_n;

  // Model state
  model_entry_t                    model_q                  [          $];
  obl_sb_search_resp_t             model_search;
  obl_ssn_t                        model_commit_ssn;
  logic                            model_retire_valid;
  obl_ssn_t                        model_retire_ssn;
  obl_ssn_t                        next_ssn;
  logic                [      7:0] arch_mem                 [obl_paddr_t];
  logic                [      7:0] l1_mem                   [obl_paddr_t];
  obl_paddr_t                      dirty_bytes              [          $];

  // Results
  int unsigned                     errors;
  int unsigned                     cycle_count;
  int unsigned                     tests_passed;
  int unsigned                     tests_failed;
  string                           test_name;

  // Coverage of the rules, each must be hit at least once
  int unsigned                     cov_merge_youngest;
  int unsigned                     cov_merge_lane1_new;
  int unsigned                     cov_merge_lane1_youngest;
  int unsigned                     cov_merge_lane1_alone;
  int unsigned                     cov_merge_waiting_head;
  int unsigned                     cov_block_fence;
  int unsigned                     cov_block_sealed;
  int unsigned                     cov_block_no_merge;
  int unsigned                     cov_block_leaving;
  int unsigned                     cov_full_cycles;
  int unsigned                     cov_drain_pair;
  int unsigned                     cov_search_multi;
  int unsigned                     cov_search_draining;
  int unsigned                     cov_reset_nonempty;
  int unsigned                     cov_write_after_reset;
  int unsigned                     cov_split;
  int unsigned                     cov_ssn_wrap;
  int unsigned                     cov_stores;

  // Hot granules make coalescing and multi-entry search hits common
  obl_granule_t                    hot_base;

  // Helpers
  function automatic obl_data_t overlay(obl_data_t old_data, obl_data_t new_data,
                                        obl_byte_mask_t mask);
    obl_data_t result = old_data;
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (mask[b]) result[8*b+:8] = new_data[8*b+:8];
    end
    return result;
  endfunction

  function automatic logic masked_equal(obl_data_t a, obl_data_t b, obl_byte_mask_t mask);
    for (int i = 0; i < GRANULE_BYTES; i++) begin
      if (mask[i] && a[8*i+:8] != b[8*i+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, what);
  endfunction

  function automatic void write_image(logic to_l1, obl_granule_t granule, obl_byte_mask_t mask,
                                      obl_data_t data);
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (mask[b]) begin
        obl_paddr_t address = {granule, GRANULE_OFFSET_W'(b)};
        if (to_l1) begin
          l1_mem[address] = data[8*b+:8];
        end else begin
          arch_mem[address] = data[8*b+:8];
          dirty_bytes.push_back(address);
        end
      end
    end
  endfunction

  function automatic void compare_images(string when);
    foreach (dirty_bytes[i]) begin
      obl_paddr_t address = dirty_bytes[i];
      if (!l1_mem.exists(address) || l1_mem[address] !== arch_mem[address]) begin
        fail($sformatf(
             "%s: byte %h expected %h from program order", when, address, arch_mem[address]));
        break;
      end
    end
    dirty_bytes.delete();
    if (l1_mem.num() != arch_mem.num()) fail($sformatf("%s: drained bytes never written", when));
  endfunction

  // Search as the specification states it: youngest byte wins
  function automatic obl_sb_search_resp_t model_search_result(obl_granule_t granule,
                                                              output int unsigned hits);
    obl_sb_search_resp_t result = '0;
    hits = 0;
    foreach (model_q[i]) begin
      if (model_q[i].granule == granule) begin
        hits++;
        result.mask = result.mask | model_q[i].mask;
        result.data = overlay(result.data, model_q[i].data, model_q[i].mask);
      end
    end
    return result;
  endfunction

  // Outputs against the model, before this cycle's update
  task automatic check_outputs();
    int unsigned size = model_q.size();
    obl_ssn_t expected_drained;

    if (sb_empty !== (size == 0)) fail($sformatf("sb_empty %b with %0d entries", sb_empty, size));
    if (sb_cmt_free_count !== (SB_INDEX_W + 1)'(SB_ENTRIES - size)) begin
      fail($sformatf("free count %0d with %0d entries", sb_cmt_free_count, size));
    end
    if (sb_csr_full !== (size == SB_ENTRIES)) fail("sb_csr_full");
    expected_drained = size == 0 ? model_commit_ssn : model_q[0].first_ssn - 1'b1;
    if (sb_drained_ssn !== expected_drained) begin
      fail($sformatf("drained SSN %h expected %h", sb_drained_ssn, expected_drained));
    end

    for (int p = 0; p < LANES; p++) begin
      if (lsu_l1_drain[p].valid !== (size > p)) begin
        fail($sformatf("drain port %0d valid %b with %0d entries", p, lsu_l1_drain[p].valid, size));
      end else if (size > p) begin
        if (lsu_l1_drain[p].granule !== model_q[p].granule ||
            lsu_l1_drain[p].mask !== model_q[p].mask ||
            !masked_equal(
                lsu_l1_drain[p].data, model_q[p].data, model_q[p].mask
            )) begin
          fail($sformatf(
               "drain port %0d granule %h mask %b data %h, expected %h %b %h",
               p,
               lsu_l1_drain[p].granule,
               lsu_l1_drain[p].mask,
               lsu_l1_drain[p].data,
               model_q[p].granule,
               model_q[p].mask,
               model_q[p].data
               ));
        end
      end
    end

    if (sb_ver_search_c6.mask !== model_search.mask || !masked_equal(
            sb_ver_search_c6.data, model_search.data, model_search.mask
        )) begin
      fail($sformatf(
           "search mask %b data %h, expected %b %h",
           sb_ver_search_c6.mask,
           sb_ver_search_c6.data,
           model_search.mask,
           model_search.data
           ));
    end
  endtask

  function automatic void model_reset();
    if (model_q.size() != 0) cov_reset_nonempty++;
    model_q.delete();
    model_search       = '0;
    model_commit_ssn   = '0;
    model_retire_valid = 1'b0;
    model_retire_ssn   = '0;
    next_ssn           = '0;
    // Discarded entries never reach L1, so program order restarts from L1.
    arch_mem           = l1_mem;
    dirty_bytes.delete();
  endfunction

  // One clock edge of the buffer as the specification states it
  function automatic void model_update();
    int unsigned       size = model_q.size();
    logic        [1:0] fire;
    logic              leaving;
    logic              open_youngest;
    logic              lane0_entry;
    int unsigned       hits;
    int unsigned       pushed;
    obl_ssn_t          youngest_written;
    logic              wrote;

    fire[0] = size >= 1 && stim_ready[0];
    fire[1] = size >= 2 && stim_ready[1] && fire[0];
    leaving = (size == 1 && fire[0]) || (size == 2 && fire[1]);
    open_youngest = size != 0 && !model_q[size-1].sealed && !stim_fence && !leaving;
    if (fire[1]) cov_drain_pair++;
    if (size == SB_ENTRIES) cov_full_cycles++;

    // Search sees the entries at the start of the cycle
    if (stim_search.valid) begin
      model_search = model_search_result(stim_search.granule, hits);
      if (hits > 1) cov_search_multi++;
      if (hits != 0 && fire[0] && model_q[0].granule == stim_search.granule) begin
        cov_search_draining++;
      end
    end

    // Writes, lane 0 first
    pushed      = 0;
    wrote       = 1'b0;
    lane0_entry = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      obl_cmt_store_t w = stim_write[lane];
      logic same_youngest;
      if (!w.valid) continue;
      cov_stores++;
      wrote            = 1'b1;
      youngest_written = w.ssn;
      write_image(1'b0, w.granule, w.mask, w.data);
      if (lane == 1 && lane0_entry) begin
        same_youngest = !w.no_merge && w.granule == model_q[$].granule;
        if (same_youngest && pushed != 0) cov_merge_lane1_new++;
        if (same_youngest && pushed == 0) cov_merge_lane1_youngest++;
      end else begin
        same_youngest = size != 0 && w.granule == model_q[size-1].granule;
        if (same_youngest && !w.no_merge && !leaving && !model_q[size-1].sealed && stim_fence) begin
          cov_block_fence++;
        end
        if (same_youngest && !w.no_merge && !leaving && model_q[size-1].sealed) cov_block_sealed++;
        if (same_youngest && w.no_merge) cov_block_no_merge++;
        if (same_youngest && !w.no_merge && leaving) cov_block_leaving++;
        same_youngest = same_youngest && !w.no_merge && open_youngest;
        if (same_youngest) begin
          cov_merge_youngest++;
          if (lane == 1) cov_merge_lane1_alone++;
          if (size <= LANES && !fire[size-1]) cov_merge_waiting_head++;
        end
      end
      if (same_youngest) begin
        model_q[$].mask     = model_q[$].mask | w.mask;
        model_q[$].data     = overlay(model_q[$].data, w.data, w.mask);
        model_q[$].last_ssn = w.ssn;
      end else begin
        model_entry_t entry;
        entry.granule   = w.granule;
        entry.mask      = w.mask;
        entry.data      = overlay('0, w.data, w.mask);
        entry.first_ssn = w.ssn;
        entry.last_ssn  = w.ssn;
        entry.sealed    = 1'b0;
        model_q.push_back(entry);
        pushed++;
      end
      lane0_entry = 1'b1;
    end
    if (stim_write[0].valid && stim_write[1].valid && stim_write[0].ssn == stim_write[1].ssn) begin
      cov_split++;
    end

    // A fence seals the youngest entry that was there before this cycle
    if (stim_fence && pushed == 0 && size != 0 && !leaving) model_q[$].sealed = 1'b1;

    // Drains leave from the front
    for (int p = 0; p < LANES; p++) begin
      if (fire[p]) begin
        model_entry_t entry = model_q.pop_front();
        write_image(1'b1, entry.granule, entry.mask, entry.data);
      end
    end

    // SSN_commit passes the stores of this cycle one cycle later, at C8
    if (model_retire_valid) begin
      if (model_retire_ssn < model_commit_ssn) cov_ssn_wrap++;
      model_commit_ssn = model_retire_ssn;
    end
    model_retire_valid = wrote;
    model_retire_ssn   = youngest_written;
  endfunction

  // One cycle: drive, check, update the model
  task automatic run_cycle();
    @(negedge clk_i);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("ERROR watchdog: %0d cycles", cycle_count);
      $fatal(1, "watchdog");
    end
    if (!stim_rst_n) model_reset();
    rst_ni             = stim_rst_n;
    cmt_sb_write_c7    = stim_write;
    cmt_sb_fence       = stim_fence;
    l1_lsu_drain_ready = stim_ready;
    ver_sb_search_c5   = stim_search;
    ssn_commit_ssn     = model_commit_ssn;
    #0.1;
    check_outputs();
    if (stim_rst_n) model_update();
    if (model_q.size() == 0) compare_images("empty buffer");
  endtask

  function automatic void clear_stim();
    stim_write  = '0;
    stim_fence  = 1'b0;
    stim_ready  = '0;
    stim_search = '0;
  endfunction

  // Store helpers for directed tests
  function automatic obl_cmt_store_t make_store(obl_granule_t granule, obl_byte_mask_t mask,
                                                obl_data_t data, logic no_merge = 1'b0);
    obl_cmt_store_t w = '0;
    next_ssn   = next_ssn + 1'b1;
    w.valid    = 1'b1;
    w.granule  = granule;
    w.mask     = mask;
    w.data     = data;
    w.ssn      = next_ssn;
    w.no_merge = no_merge;
    return w;
  endfunction

  task automatic idle(int unsigned cycles, logic [1:0] ready = 2'b00);
    clear_stim();
    stim_ready = ready;
    repeat (cycles) run_cycle();
  endtask

  task automatic drain_all();
    int unsigned guard = 0;
    clear_stim();
    stim_ready = 2'b11;
    while (model_q.size() != 0 && guard < 100) begin
      run_cycle();
      guard++;
    end
    idle(2, 2'b11);
    if (model_q.size() != 0) fail("buffer did not drain");
  endtask

  task automatic apply_reset(int unsigned cycles);
    stim_rst_n = 1'b0;
    repeat (cycles) run_cycle();
    stim_rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors    = 0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
  endtask

  // Directed tests, each with values worked out by hand as well
  task automatic test_same_cycle_merge();
    begin_test("same_cycle_merge");
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h0f, 64'h1111_1111_1111_1111);
    stim_write[1] = make_store(hot_base, 8'h3c, 64'h2222_2222_2222_2222);
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd15) fail("two stores to one granule must take one entry");
    if (lsu_l1_drain[0].mask !== 8'h3f || lsu_l1_drain[0].data[47:0] !== 48'h2222_2222_1111) begin
      fail("younger bytes must win inside one cycle");
    end
    drain_all();
    end_test();
  endtask

  task automatic test_fence_and_no_merge();
    begin_test("fence_and_no_merge");
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h01, 64'h01);
    run_cycle();
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h02, 64'h0200);
    stim_fence    = 1'b1;
    run_cycle();
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h04, 64'h03_0000);
    run_cycle();
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h08, 64'h0400_0000, 1'b1);
    run_cycle();
    idle(1);
    // Entries: {0x01}, {0x02, 0x04} merged after the fence, {0x08} by no_merge
    if (sb_cmt_free_count !== 5'd13) fail("fence or no_merge did not start a new entry");
    clear_stim();
    stim_fence = 1'b1;
    run_cycle();
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'h10, 64'h05_0000_0000);
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd12) fail("fence alone must seal the youngest entry");
    drain_all();
    end_test();
  endtask

  task automatic test_merge_and_drain();
    begin_test("merge_and_drain");
    // The entry waits at port 0 without ready, so a merge is allowed.
    clear_stim();
    stim_write[0] = make_store(hot_base + 1, 8'h01, 64'haa);
    run_cycle();
    clear_stim();
    stim_write[0] = make_store(hot_base + 1, 8'h02, 64'hbb00);
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd15 || lsu_l1_drain[0].mask !== 8'h03) begin
      fail("merge into a waiting head entry");
    end
    // The entry leaves in this cycle, so the store takes a new one.
    clear_stim();
    stim_write[0] = make_store(hot_base + 1, 8'h04, 64'hcc_0000);
    stim_ready    = 2'b01;
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd15 || lsu_l1_drain[0].mask !== 8'h04) begin
      fail("a leaving entry must not take a merge");
    end
    drain_all();
    end_test();
  endtask

  task automatic test_full_and_search();
    obl_sb_search_resp_t expected;
    begin_test("full_and_search");
    clear_stim();
    for (int i = 0; i < SB_ENTRIES; i++) begin
      obl_granule_t granule = hot_base + obl_granule_t'(i[0]);
      clear_stim();
      stim_write[0] = make_store(granule, 8'h01 << (i % 8), 64'(i + 1) << (8 * (i % 8)), 1'b1);
      run_cycle();
    end
    idle(1);
    if (sb_csr_full !== 1'b1 || sb_cmt_free_count !== '0) fail("sixteen entries must be full");
    // Search hot_base while its oldest entry drains in the same cycle
    clear_stim();
    stim_search.valid   = 1'b1;
    stim_search.granule = hot_base;
    stim_ready          = 2'b11;
    run_cycle();
    clear_stim();
    run_cycle();
    expected = '0;
    for (int i = 0; i < SB_ENTRIES; i += 2) begin
      expected.mask[i%8]        = 1'b1;
      expected.data[8*(i%8)+:8] = 8'(i + 1);
    end
    if (sb_ver_search_c6.mask !== expected.mask || !masked_equal(
            sb_ver_search_c6.data, expected.data, expected.mask
        )) begin
      fail("search over a full buffer with one entry draining");
    end
    drain_all();
    end_test();
  endtask

  task automatic test_split_store();
    obl_cmt_store_t low;
    obl_cmt_store_t high;
    begin_test("split_store");
    clear_stim();
    low           = make_store(hot_base + 2, 8'he0, 64'h0302_0100_0000_0000);
    high          = low;
    high.granule  = hot_base + 3;
    high.mask     = 8'h1f;
    high.data     = 64'h08_0706_0504;
    high.split    = 1'b1;
    low.split     = 1'b1;
    stim_write[0] = low;
    stim_write[1] = high;
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd14) fail("a split store takes two entries");
    // Only the low half drains, the store is not yet drained.
    clear_stim();
    stim_ready = 2'b01;
    run_cycle();
    clear_stim();
    run_cycle();
    if (sb_drained_ssn !== low.ssn - 1'b1) fail("half-drained split store");
    drain_all();
    if (sb_drained_ssn !== low.ssn) fail("drained SSN after the split store left");
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    obl_cmt_store_t first;
    begin_test("reset_mid_traffic");
    clear_stim();
    for (int i = 0; i < 6; i++) begin
      clear_stim();
      stim_write[0] = make_store(hot_base + obl_granule_t'(32'(8 + i)), 8'hff, {8{8'(i)}});
      run_cycle();
    end
    // Writes and ready during reset must be ignored.
    clear_stim();
    stim_write[0] = make_store(hot_base, 8'hff, '1);
    stim_ready    = 2'b11;
    apply_reset(3);
    // A store in the first cycle after reset
    clear_stim();
    first = make_store(hot_base + 5, 8'h81, 64'h4200_0000_0000_0024);
    stim_write[0] = first;
    cov_write_after_reset++;
    run_cycle();
    idle(1);
    if (sb_cmt_free_count !== 5'd15 || lsu_l1_drain[0].granule !== hot_base + 5) begin
      fail("first store after reset");
    end
    if (first.ssn !== 16'd1 || sb_drained_ssn !== 16'd0) fail("first SSN after reset must be 1");
    drain_all();
    end_test();
  endtask

  // Random traffic
  function automatic obl_byte_mask_t random_mask(output logic split, output obl_byte_mask_t high);
    int unsigned size = $urandom_range(0, 3);
    int unsigned bytes = 1 << size;
    int unsigned offset;
    logic [15:0] wide;
    split = 1'b0;
    high  = '0;
    if ($urandom_range(0, 19) == 0 && size != 0) begin
      offset = $urandom_range(8 - bytes + 1, 7);
      split  = 1'b1;
    end else begin
      offset = $urandom_range(0, (8 / bytes) - 1) * bytes;
    end
    wide = 16'((1 << bytes) - 1) << offset;
    high = wide[15:8];
    return wide[7:0];
  endfunction

  function automatic obl_granule_t random_granule();
    if ($urandom_range(0, 9) < 8)
      return hot_base + obl_granule_t'($urandom_range(0, HOT_GRANULES - 1));
    return obl_granule_t'({$urandom, $urandom});
  endfunction

  function automatic logic [1:0] random_ready(int unsigned mode);
    case (mode)
      0: return 2'b11;
      1: return $urandom_range(0, 9) < 9 ? 2'b11 : 2'b00;
      2: return 2'b01;
      3: return 2'b00;
      default: begin
        logic r0 = $urandom_range(0, 1) == 1;
        logic r1 = r0 && $urandom_range(0, 1) == 1;
        return {r1, r0};
      end
    endcase
  endfunction

  task automatic random_traffic(string name, int unsigned cycles, int unsigned reset_every);
    int unsigned ready_mode = 0;
    begin_test(name);
    for (int unsigned c = 0; c < cycles; c++) begin
      int unsigned room = SB_ENTRIES - model_q.size();
      int unsigned stores;
      clear_stim();
      if (c % 64 == 0) ready_mode = $urandom_range(0, 4);
      stim_ready = random_ready(ready_mode);
      stim_fence = $urandom_range(0, 19) == 0;
      if ($urandom_range(0, 1) == 1) begin
        stim_search.valid   = 1'b1;
        stim_search.granule = random_granule();
      end

      // The commit pipe only sends stores that fit without coalescing.
      stores = $urandom_range(0, 2);
      if (stores > room) stores = room;
      if (stores != 0) begin
        logic           split;
        obl_byte_mask_t high;
        obl_byte_mask_t mask = random_mask(split, high);
        stim_write[0] =
            make_store(random_granule(), mask, {$urandom, $urandom}, $urandom_range(0, 19) == 0);
        if (split && stores == 2) begin
          stim_write[1]         = stim_write[0];
          stim_write[1].granule = stim_write[0].granule + 1'b1;
          stim_write[1].mask    = high;
          stim_write[1].data    = {$urandom, $urandom};
          stim_write[1].split   = 1'b1;
          stim_write[0].split   = 1'b1;
        end else if (stores == 1 && $urandom_range(0, 9) == 0) begin
          // A lone store on lane 1
          stim_write[1] = stim_write[0];
          stim_write[0] = '0;
        end else if (stores == 2) begin
          stim_write[1] = make_store(
              random_granule(),
              random_mask(
                  split, high
              ),
              {
                $urandom, $urandom
              },
              $urandom_range(
                  0, 19) == 0
          );
        end
      end

      if (reset_every != 0 && c != 0 && $urandom_range(0, reset_every - 1) == 0) begin
        apply_reset($urandom_range(1, 4));
        // Exercise the first cycle after reset with a store
        cov_write_after_reset++;
        clear_stim();
        stim_write[0] = make_store(random_granule(), 8'hff, {$urandom, $urandom});
      end
      run_cycle();
    end
    drain_all();
    end_test();
  endtask

  task automatic check_coverage();
    begin_test("rule_coverage");
    if (cov_merge_youngest == 0) fail("no merge into the youngest entry");
    if (cov_merge_lane1_new == 0) fail("no lane 1 merge into a new lane 0 entry");
    if (cov_merge_lane1_youngest == 0) fail("no two-lane merge into the youngest entry");
    if (cov_merge_lane1_alone == 0) fail("no merge of a lone lane 1 store");
    if (cov_merge_waiting_head == 0) fail("no merge into an entry waiting at a drain port");
    if (cov_block_fence == 0) fail("no merge blocked by a fence in the same cycle");
    if (cov_block_sealed == 0) fail("no merge blocked by an earlier fence");
    if (cov_block_no_merge == 0) fail("no merge blocked by no_merge");
    if (cov_block_leaving == 0) fail("no merge blocked by a leaving entry");
    if (cov_full_cycles == 0) fail("buffer never full");
    if (cov_drain_pair == 0) fail("no two-entry drain");
    if (cov_search_multi == 0) fail("no search hitting several entries");
    if (cov_search_draining == 0) fail("no search of a draining entry");
    if (cov_reset_nonempty == 0) fail("no reset with entries held");
    if (cov_write_after_reset == 0) fail("no store in the first cycle after reset");
    if (cov_split == 0) fail("no split store");
    if (cov_ssn_wrap == 0) fail("SSN never wrapped");
    $display(
        "coverage: stores %0d merges %0d/%0d/%0d/%0d waiting-head %0d blocked fence %0d sealed %0d no_merge %0d leaving %0d full %0d pairs %0d multi-search %0d draining-search %0d resets %0d splits %0d wraps %0d",
        cov_stores, cov_merge_youngest, cov_merge_lane1_new, cov_merge_lane1_youngest,
        cov_merge_lane1_alone, cov_merge_waiting_head, cov_block_fence, cov_block_sealed,
        cov_block_no_merge, cov_block_leaving, cov_full_cycles, cov_drain_pair, cov_search_multi,
        cov_search_draining, cov_reset_nonempty, cov_split, cov_ssn_wrap);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    hot_base = obl_granule_t'({$urandom, $urandom});
    $display("seed %0d", seed);

    test_name = "reset";
    clear_stim();
    rst_ni     = 1'b0;
    stim_rst_n = 1'b0;
    model_reset();
    apply_reset(3);

    test_same_cycle_merge();
    test_fence_and_no_merge();
    test_merge_and_drain();
    test_full_and_search();
    test_split_store();
    test_reset_mid_traffic();
    random_traffic("random_with_resets", 30000, 3000);
    random_traffic("random_ssn_wrap", 120000, 0);
    check_coverage();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "store buffer unit test failed");
    $finish;
  end

endmodule
