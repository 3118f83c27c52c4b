// SVW unit testbench
//
// Our model keeps the three tables and the event count as plain arrays and
// applies each cycle's writes after the edge, so a read in the same cycle
// must return the old contents. Directed cases cover reset, two writes to one
// entry, split stores, a report beside a read and the training read ports,
// then a long random run.

`timescale 1ns / 1ps

module obl_svw_tb;
  import obl_pkg::*;

  localparam int unsigned LOADS = COMMIT_LOAD_LANES;
  localparam int unsigned STORES = COMMIT_STORE_LANES;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned HOT_INDICES = 6;

  logic                                           clk_i;
  logic                                           rst_ni;

  obl_cmt_store_t [STORES-1:0]                    cmt_svw_write_c7;
  logic           [ LOADS-1:0][ SSBF_INDEX_W-1:0] ver_svw_ssbf_index_c4;
  obl_ssn_t       [ LOADS-1:0]                    svw_ver_ssbf_ssn_c4;
  logic           [ LOADS-1:0][STAMP_INDEX_W-1:0] ver_svw_stamp_index_c4;
  obl_evt_t       [ LOADS-1:0]                    svw_ver_stamp_c4;
  logic           [ LOADS-1:0][  SAL_INDEX_W-1:0] ver_svw_sal_index_c4;
  obl_sal_entry_t [ LOADS-1:0]                    svw_ver_sal_c4;
  logic           [ LOADS-1:0][  SAL_INDEX_W-1:0] ver_svw_train_index_c5;
  obl_sal_entry_t [ LOADS-1:0]                    svw_ver_train_sal_c5;
  obl_l1_event_t                                  l1_lsu_event;
  logic                                           lsu_l1_event_ready;
  obl_evt_t                                       svw_event_count;
  obl_ssn_t                                       ssn_commit_ssn;

  obl_svw u_dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cmt_svw_write_c7      (cmt_svw_write_c7),
      .ver_svw_ssbf_index_c4 (ver_svw_ssbf_index_c4),
      .svw_ver_ssbf_ssn_c4   (svw_ver_ssbf_ssn_c4),
      .ver_svw_stamp_index_c4(ver_svw_stamp_index_c4),
      .svw_ver_stamp_c4      (svw_ver_stamp_c4),
      .ver_svw_sal_index_c4  (ver_svw_sal_index_c4),
      .svw_ver_sal_c4        (svw_ver_sal_c4),
      .ver_svw_train_index_c5(ver_svw_train_index_c5),
      .svw_ver_train_sal_c5  (svw_ver_train_sal_c5),
      .l1_lsu_event          (l1_lsu_event),
      .lsu_l1_event_ready    (lsu_l1_event_ready),
      .svw_event_count       (svw_event_count),
      .ssn_commit_ssn        (ssn_commit_ssn)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Model
  obl_ssn_t       model_ssbf          [SSBF_ENTRIES];
  obl_evt_t       model_stamp         [  STAMP_ROWS];
  obl_sal_entry_t model_sal           [ SAL_ENTRIES];
  obl_evt_t       model_count;
  logic           model_ready;

  obl_ssn_t       next_ssn;
  obl_granule_t   hot_granule         [ HOT_INDICES];

  int unsigned    errors;
  int unsigned    checks;
  int unsigned    cycle_count;
  int unsigned    tests_passed;
  int unsigned    tests_failed;
  string          test_name;

  int unsigned    cov_same_entry;
  int unsigned    cov_split;
  int unsigned    cov_read_write_hit;
  int unsigned    cov_event_read_hit;
  int unsigned    cov_event_held;
  int unsigned    cov_train_write_hit;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, what);
  endfunction

  function automatic void model_reset();
    foreach (model_ssbf[i]) model_ssbf[i] = '0;
    foreach (model_stamp[i]) model_stamp[i] = '0;
    foreach (model_sal[i]) model_sal[i] = '0;
    model_count = '0;
  endfunction

  function automatic void idle_inputs();
    cmt_svw_write_c7       = '0;
    l1_lsu_event           = '0;
    ver_svw_ssbf_index_c4  = '0;
    ver_svw_stamp_index_c4 = '0;
    ver_svw_sal_index_c4   = '0;
    ver_svw_train_index_c5 = '0;
  endfunction

  // Reads against the model, which still holds the state at the start of the cycle
  function automatic void check_outputs();
    for (int lane = 0; lane < LOADS; lane++) begin
      checks++;
      if (svw_ver_ssbf_ssn_c4[lane] !== model_ssbf[ver_svw_ssbf_index_c4[lane]]) begin
        fail($sformatf(
             "ssbf lane %0d index %0d: got %h expected %h",
             lane,
             ver_svw_ssbf_index_c4[lane],
             svw_ver_ssbf_ssn_c4[lane],
             model_ssbf[ver_svw_ssbf_index_c4[lane]]
             ));
      end
      if (svw_ver_stamp_c4[lane] !== model_stamp[ver_svw_stamp_index_c4[lane]]) begin
        fail($sformatf(
             "stamp lane %0d row %0d: got %h expected %h",
             lane,
             ver_svw_stamp_index_c4[lane],
             svw_ver_stamp_c4[lane],
             model_stamp[ver_svw_stamp_index_c4[lane]]
             ));
      end
      if (svw_ver_sal_c4[lane] !== model_sal[ver_svw_sal_index_c4[lane]]) begin
        fail($sformatf(
             "log lane %0d index %0d: got %p expected %p",
             lane,
             ver_svw_sal_index_c4[lane],
             svw_ver_sal_c4[lane],
             model_sal[ver_svw_sal_index_c4[lane]]
             ));
      end
      if (svw_ver_train_sal_c5[lane] !== model_sal[ver_svw_train_index_c5[lane]]) begin
        fail($sformatf(
             "training read lane %0d index %0d: got %p expected %p",
             lane,
             ver_svw_train_index_c5[lane],
             svw_ver_train_sal_c5[lane],
             model_sal[ver_svw_train_index_c5[lane]]
             ));
      end
    end
    checks++;
    if (svw_event_count !== model_count) begin
      fail($sformatf("event count %h expected %h", svw_event_count, model_count));
    end
    if (lsu_l1_event_ready !== model_ready) begin
      fail($sformatf("event ready %b expected %b", lsu_l1_event_ready, model_ready));
    end
  endfunction

  // Writes and the accepted report, applied after the edge
  function automatic void model_update();
    obl_evt_t count_at_write;
    count_at_write = model_count;
    for (int lane = 0; lane < STORES; lane++) begin
      for (int load = 0; load < LOADS; load++) begin
        if (cmt_svw_write_c7[lane].valid &&
            SSBF_INDEX_W'(cmt_svw_write_c7[lane].granule) == ver_svw_ssbf_index_c4[load]) begin
          cov_read_write_hit++;
        end
      end
    end
    for (int lane = 0; lane < STORES; lane++) begin
      for (int load = 0; load < LOADS; load++) begin
        if (cmt_svw_write_c7[lane].valid &&
            SAL_INDEX_W'(cmt_svw_write_c7[lane].ssn) == ver_svw_train_index_c5[load]) begin
          cov_train_write_hit++;
        end
      end
    end
    if (cmt_svw_write_c7[0].valid && cmt_svw_write_c7[1].valid &&
        SSBF_INDEX_W'(cmt_svw_write_c7[0].granule) == SSBF_INDEX_W'(cmt_svw_write_c7[1].granule)) begin
      cov_same_entry++;
    end
    for (int lane = 0; lane < STORES; lane++) begin
      if (cmt_svw_write_c7[lane].valid) begin
        model_ssbf[SSBF_INDEX_W'(cmt_svw_write_c7[lane].granule)] = cmt_svw_write_c7[lane].ssn;
        model_sal[SAL_INDEX_W'(cmt_svw_write_c7[lane].ssn)] = '{
            valid: 1'b1,
            granule: cmt_svw_write_c7[lane].granule,
            mask: cmt_svw_write_c7[lane].mask,
            split: cmt_svw_write_c7[lane].split,
            evt: count_at_write
        };
      end
    end
    if (l1_lsu_event.valid && model_ready) begin
      for (int load = 0; load < LOADS; load++) begin
        if (STAMP_INDEX_W'(l1_lsu_event.line) == ver_svw_stamp_index_c4[load]) cov_event_read_hit++;
      end
      model_count = model_count + 1'b1;
      model_stamp[STAMP_INDEX_W'(l1_lsu_event.line)] = model_count;
    end else if (l1_lsu_event.valid) begin
      cov_event_held++;
    end
  endfunction

  // One clock: check at the falling edge, update at the rising edge, then
  // the caller drives the next cycle
  task automatic settle();
    @(negedge clk_i);
    check_outputs();
  endtask

  task automatic clock_edge();
    @(posedge clk_i);
    cycle_count++;
    if (rst_ni) begin
      model_update();
      model_ready = 1'b1;
    end
    #0.1;
  endtask

  task automatic cycle();
    settle();
    clock_edge();
  endtask

  task automatic reset_dut(int unsigned cycles);
    #0.3;
    rst_ni = 1'b0;
    model_reset();
    model_ready = 1'b0;
    idle_inputs();
    repeat (cycles) cycle();
    rst_ni = 1'b1;
  endtask

  function automatic obl_granule_t random_granule();
    obl_granule_t granule;
    granule = GRANULE_ADDR_W'({$urandom(), $urandom()});
    if ($urandom_range(3) != 0) begin
      granule = hot_granule[$urandom_range(HOT_INDICES-1)];
      // Alias in the SSBF: same PA[12:3], other upper bits
      if ($urandom_range(3) == 0)
        granule[GRANULE_ADDR_W-1:SSBF_INDEX_W] = (GRANULE_ADDR_W - SSBF_INDEX_W)'({
          $urandom(), $urandom()
        });
    end
    return granule;
  endfunction

  function automatic obl_byte_mask_t random_mask();
    obl_size_e size;
    logic [2:0] offset;
    size   = obl_size_e'($urandom_range(3));
    offset = 3'($urandom_range(7)) & ~3'(obl_size_bytes(size) - 1);
    return obl_byte_mask_t'(((1 << obl_size_bytes(size)) - 1) << offset);
  endfunction

  function automatic void random_stimulus(int unsigned write_percent, int unsigned event_percent);
    idle_inputs();
    if ($urandom_range(99) < write_percent) begin
      if ($urandom_range(9) == 0) begin
        // Split store: both halves carry one SSN
        next_ssn++;
        for (int lane = 0; lane < STORES; lane++) begin
          cmt_svw_write_c7[lane].valid = 1'b1;
          cmt_svw_write_c7[lane].ssn   = next_ssn;
          cmt_svw_write_c7[lane].split = 1'b1;
          cmt_svw_write_c7[lane].mask  = lane == 0 ? 8'hf0 : 8'h0f;
          cmt_svw_write_c7[lane].data  = {$urandom(), $urandom()};
        end
        cmt_svw_write_c7[0].granule = random_granule();
        cmt_svw_write_c7[1].granule = cmt_svw_write_c7[0].granule + 1'b1;
        cov_split++;
      end else begin
        for (int lane = 0; lane < STORES; lane++) begin
          if (lane == 0 || $urandom_range(1) == 1) begin
            next_ssn++;
            cmt_svw_write_c7[lane].valid = 1'b1;
            cmt_svw_write_c7[lane].ssn = next_ssn;
            cmt_svw_write_c7[lane].granule = random_granule();
            cmt_svw_write_c7[lane].mask = random_mask();
            cmt_svw_write_c7[lane].data = {$urandom(), $urandom()};
            cmt_svw_write_c7[lane].rob_id = ROB_ID_W'($urandom());
          end
        end
        if (cmt_svw_write_c7[1].valid && $urandom_range(3) == 0) begin
          cmt_svw_write_c7[1].granule = cmt_svw_write_c7[0].granule;
        end
      end
    end
    if ($urandom_range(99) < event_percent) begin
      l1_lsu_event.valid = 1'b1;
      l1_lsu_event.line = obl_line_t'(random_granule() >> (LINE_OFFSET_W - GRANULE_OFFSET_W));
      l1_lsu_event.eviction = 1'($urandom());
    end
    for (int lane = 0; lane < LOADS; lane++) begin
      ver_svw_ssbf_index_c4[lane]  = SSBF_INDEX_W'(random_granule());
      ver_svw_stamp_index_c4[lane] = STAMP_INDEX_W'(random_granule() >> 3);
      ver_svw_sal_index_c4[lane]   = SAL_INDEX_W'(next_ssn - SSN_W'($urandom_range(5)));
      ver_svw_train_index_c5[lane] = SAL_INDEX_W'(next_ssn - SSN_W'($urandom_range(130)));
    end
    // Read what is being written in the same cycle now and then
    if (cmt_svw_write_c7[0].valid && $urandom_range(2) == 0) begin
      ver_svw_ssbf_index_c4[0] = SSBF_INDEX_W'(cmt_svw_write_c7[0].granule);
      ver_svw_sal_index_c4[1]  = SAL_INDEX_W'(cmt_svw_write_c7[0].ssn);
    end
    if (cmt_svw_write_c7[1].valid && $urandom_range(2) == 0) begin
      ver_svw_train_index_c5[$urandom_range(LOADS-1)] = SAL_INDEX_W'(cmt_svw_write_c7[1].ssn);
    end
    if (l1_lsu_event.valid && $urandom_range(2) == 0) begin
      ver_svw_stamp_index_c4[1] = STAMP_INDEX_W'(l1_lsu_event.line);
    end
  endfunction

  // Every entry of every table, two reads per table per cycle
  task automatic sweep_tables();
    for (int index = 0; index < SSBF_ENTRIES; index += LOADS) begin
      idle_inputs();
      for (int lane = 0; lane < LOADS; lane++) begin
        ver_svw_ssbf_index_c4[lane]  = SSBF_INDEX_W'(index + lane);
        ver_svw_stamp_index_c4[lane] = STAMP_INDEX_W'(index + lane);
        ver_svw_sal_index_c4[lane]   = SAL_INDEX_W'(index + lane);
        ver_svw_train_index_c5[lane] = SAL_INDEX_W'(SAL_ENTRIES - 1 - index - lane);
      end
      cycle();
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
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

  // Tests
  task automatic test_reset_values();
    begin_test("reset_values");
    // Dirty the tables, then reset and read everything back
    repeat (2000) begin
      random_stimulus(80, 50);
      cycle();
    end
    reset_dut(3);
    sweep_tables();
    end_test();
  endtask

  task automatic test_same_entry();
    obl_ssn_t old_ssn;
    begin_test("same_entry_two_writes");
    idle_inputs();
    for (int lane = 0; lane < STORES; lane++) begin
      next_ssn++;
      cmt_svw_write_c7[lane].valid = 1'b1;
      cmt_svw_write_c7[lane].ssn = next_ssn;
      cmt_svw_write_c7[lane].granule = hot_granule[0];
      cmt_svw_write_c7[lane].mask = 8'hff;
    end
    ver_svw_ssbf_index_c4[0] = SSBF_INDEX_W'(hot_granule[0]);
    old_ssn = model_ssbf[SSBF_INDEX_W'(hot_granule[0])];
    settle();
    if (svw_ver_ssbf_ssn_c4[0] !== old_ssn) fail("same-cycle read did not return the old SSN");
    clock_edge();
    idle_inputs();
    ver_svw_ssbf_index_c4[0] = SSBF_INDEX_W'(hot_granule[0]);
    settle();
    if (svw_ver_ssbf_ssn_c4[0] !== next_ssn) fail("younger store did not win the entry");
    clock_edge();
    end_test();
  endtask

  task automatic test_event_beside_read();
    obl_evt_t count_before;
    begin_test("event_beside_read_and_log_write");
    idle_inputs();
    count_before = model_count;
    l1_lsu_event.valid = 1'b1;
    l1_lsu_event.line = obl_line_t'(5);
    ver_svw_stamp_index_c4[0] = STAMP_INDEX_W'(5);
    next_ssn++;
    cmt_svw_write_c7[0].valid = 1'b1;
    cmt_svw_write_c7[0].ssn = next_ssn;
    cmt_svw_write_c7[0].granule = hot_granule[1];
    cmt_svw_write_c7[0].mask = 8'h0f;
    cycle();
    idle_inputs();
    ver_svw_stamp_index_c4[0] = STAMP_INDEX_W'(5);
    ver_svw_sal_index_c4[0]   = SAL_INDEX_W'(next_ssn);
    settle();
    if (svw_ver_stamp_c4[0] !== count_before + 1'b1) fail("stamp is not the advanced count");
    if (svw_ver_sal_c4[0].evt !== count_before) fail("log evt is not the count of its cycle");
    clock_edge();
    end_test();
  endtask

  // The training ports read the log beside the C4 ports, each at its own index
  task automatic test_train_reads();
    obl_ssn_t       first;
    obl_sal_entry_t old_entry;
    begin_test("train_read_ports");
    first = next_ssn + 1'b1;
    for (int store = 0; store < 4; store++) begin
      idle_inputs();
      next_ssn++;
      cmt_svw_write_c7[0].valid = 1'b1;
      cmt_svw_write_c7[0].ssn = next_ssn;
      cmt_svw_write_c7[0].granule = hot_granule[store];
      cmt_svw_write_c7[0].mask = obl_byte_mask_t'(8'h01 << store);
      cycle();
    end

    // Four indices at once, one per read port
    idle_inputs();
    ver_svw_sal_index_c4[0]   = SAL_INDEX_W'(first);
    ver_svw_sal_index_c4[1]   = SAL_INDEX_W'(first + 1'b1);
    ver_svw_train_index_c5[0] = SAL_INDEX_W'(first + 2'd2);
    ver_svw_train_index_c5[1] = SAL_INDEX_W'(first + 2'd3);
    settle();
    for (int lane = 0; lane < LOADS; lane++) begin
      if (svw_ver_train_sal_c5[lane].granule !== hot_granule[2+lane] ||
          svw_ver_train_sal_c5[lane].mask !== obl_byte_mask_t'(8'h01 << (2 + lane)) ||
          svw_ver_train_sal_c5[lane].valid !== 1'b1) begin
        fail($sformatf("training read lane %0d does not show its own store", lane));
      end
    end
    clock_edge();

    // A write in the cycle of the read is seen one cycle later
    idle_inputs();
    ver_svw_train_index_c5[1] = SAL_INDEX_W'(first);
    old_entry = model_sal[SAL_INDEX_W'(first)];
    cmt_svw_write_c7[1].valid = 1'b1;
    cmt_svw_write_c7[1].ssn = first + 16'd128;
    cmt_svw_write_c7[1].granule = hot_granule[5];
    cmt_svw_write_c7[1].mask = 8'hff;
    settle();
    if (svw_ver_train_sal_c5[1] !== old_entry) fail("training read saw a write of its own cycle");
    clock_edge();
    idle_inputs();
    ver_svw_train_index_c5[1] = SAL_INDEX_W'(first);
    settle();
    if (svw_ver_train_sal_c5[1].granule !== hot_granule[5]) begin
      fail("training read missed the write of the previous cycle");
    end
    clock_edge();
    end_test();
  endtask

  task automatic test_random(int unsigned cycles, int unsigned write_percent,
                             int unsigned event_percent, string name);
    begin_test(name);
    repeat (cycles) begin
      random_stimulus(write_percent, event_percent);
      cycle();
    end
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    repeat (3000) begin
      random_stimulus(70, 40);
      cycle();
    end
    // Asynchronous assertion in the middle of a busy cycle
    random_stimulus(100, 100);
    #0.5;
    rst_ni = 1'b0;
    model_reset();
    model_ready = 1'b0;
    #0.1;
    if (svw_event_count !== '0 || lsu_l1_event_ready !== 1'b0) fail("reset did not act at once");
    idle_inputs();
    l1_lsu_event.valid = 1'b1;
    l1_lsu_event.line  = obl_line_t'(9);
    repeat (2) cycle();
    // First cycle after reset: the report waits for ready, a store writes
    rst_ni = 1'b1;
    next_ssn++;
    cmt_svw_write_c7[0].valid = 1'b1;
    cmt_svw_write_c7[0].ssn = next_ssn;
    cmt_svw_write_c7[0].granule = hot_granule[2];
    cmt_svw_write_c7[0].mask = 8'hff;
    ver_svw_ssbf_index_c4[0] = SSBF_INDEX_W'(hot_granule[2]);
    cycle();
    cmt_svw_write_c7 = '0;
    cycle();
    if (model_count !== 16'd1) fail("the report in the first ready cycle was not taken once");
    l1_lsu_event = '0;
    sweep_tables();
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("obl_svw_tb seed %0d", seed);

    tests_passed   = 0;
    tests_failed   = 0;
    cycle_count    = 0;
    checks         = 0;
    next_ssn       = '0;
    ssn_commit_ssn = '0;
    for (int i = 0; i < HOT_INDICES; i++)
    hot_granule[i] = GRANULE_ADDR_W'({$urandom(), $urandom()});
    rst_ni = 1'b1;
    idle_inputs();
    reset_dut(4);

    test_reset_values();
    test_same_entry();
    test_event_beside_read();
    test_train_reads();
    test_random(RANDOM_CYCLES, 60, 30, "random");
    next_ssn = 16'hffc0;
    test_random(4000, 90, 90, "random_ssn_and_count_wrap");
    test_reset_mid_traffic();

    // Each rule must have been exercised
    if (cov_same_entry == 0) begin
      $display("FAIL coverage: same entry");
      tests_failed++;
    end
    if (cov_split == 0) begin
      $display("FAIL coverage: split store");
      tests_failed++;
    end
    if (cov_read_write_hit == 0) begin
      $display("FAIL coverage: read beside write");
      tests_failed++;
    end
    if (cov_event_read_hit == 0) begin
      $display("FAIL coverage: stamp read beside report");
      tests_failed++;
    end
    if (cov_train_write_hit == 0) begin
      $display("FAIL coverage: training read beside write");
      tests_failed++;
    end
    if (cov_event_held == 0) begin
      $display("FAIL coverage: report held in reset");
      tests_failed++;
    end
    $display(
        "coverage: same_entry %0d split %0d read_beside_write %0d stamp_beside_report %0d held %0d",
        cov_same_entry, cov_split, cov_read_write_hit, cov_event_read_hit, cov_event_held);
    $display("coverage: training read beside write %0d", cov_train_write_hit);
    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "obl_svw_tb failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #2000000;
    $fatal(1, "obl_svw_tb watchdog");
  end

endmodule
