// Register block unit testbench
//
// The model holds CTRL and the sixteen counters by register offset, as the
// register map gives them, and predicts every response and the control
// outputs cycle by cycle.

module obl_csr_tb;
  import obl_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned COUNTERS = 16;

  // Offsets from the register map
  localparam logic [7:0] OFFSET_CTRL = 8'h00;
  localparam logic [7:0] OFFSET_STATUS = 8'h08;
  localparam logic [7:0] OFFSET_LOADS_RETIRED = 8'h10;
  localparam logic [7:0] OFFSET_STORES_RETIRED = 8'h18;
  localparam logic [7:0] OFFSET_LOADS_REEXEC = 8'h20;
  localparam logic [7:0] OFFSET_MISSPEC = 8'h28;
  localparam logic [7:0] OFFSET_REEXEC_MISS = 8'h30;
  localparam logic [7:0] OFFSET_FLUSHES = 8'h38;
  localparam logic [7:0] OFFSET_SB_FULL_CYCLES = 8'h40;
  localparam logic [7:0] OFFSET_LOAD_REPLAYS = 8'h48;
  localparam logic [7:0] OFFSET_BYPASS_DIRECT = 8'h50;
  localparam logic [7:0] OFFSET_BYPASS_EXTRACT = 8'h58;
  localparam logic [7:0] OFFSET_DELAYED = 8'h60;
  localparam logic [7:0] OFFSET_RENAME_STALLS = 8'h68;
  localparam logic [7:0] OFFSET_REEXEC_SSBF = 8'h70;
  localparam logic [7:0] OFFSET_REEXEC_STAMP = 8'h78;
  localparam logic [7:0] OFFSET_REEXEC_BYPASS = 8'h80;
  localparam logic [7:0] OFFSET_REEXEC_AGED = 8'h88;
  localparam logic [7:0] OFFSET_FIRST_UNMAPPED = 8'h90;

  logic            clk_i;
  logic            rst_ni;
  obl_csr_req_t    csr_lsu_req;
  obl_csr_resp_t   lsu_csr_resp;
  obl_csr_events_t csr_events;
  obl_ssn_t        ssn_commit_ssn;
  obl_ssn_t        sb_drained_ssn;
  obl_evt_t        svw_event_count;
  obl_csr_ctrl_t   csr_all_ctrl;

  obl_csr u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .csr_lsu_req    (csr_lsu_req),
      .lsu_csr_resp   (lsu_csr_resp),
      .csr_events     (csr_events),
      .ssn_commit_ssn (ssn_commit_ssn),
      .sb_drained_ssn (sb_drained_ssn),
      .svw_event_count(svw_event_count),
      .csr_all_ctrl   (csr_all_ctrl)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Stimulus for the next cycle
  obl_csr_req_t           stim_req;
  obl_csr_events_t        stim_events;
  obl_ssn_t               stim_commit;
  obl_ssn_t               stim_drained;
  obl_evt_t               stim_event_count;
  logic                   stim_rst_n;

  // Model
  logic            [ 2:0] model_ctrl;
  logic            [63:0] model_counter         [COUNTERS];
  logic                   expect_valid;
  logic            [63:0] expect_rdata;

  int unsigned            errors;
  int unsigned            cycle_count;
  int unsigned            tests_passed;
  int unsigned            tests_failed;
  string                  test_name;

  int unsigned            cov_collisions;
  int unsigned            cov_disabled_events;
  int unsigned            cov_unmapped_reads;
  int unsigned            cov_reset_requests;
  int unsigned            cov_first_after_reset;
  int unsigned            cov_wraps;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, what);
  endfunction

  function automatic logic [1:0] event_of(int unsigned k, obl_csr_events_t events);
    case (k)
      0: return events.loads_retired;
      1: return events.stores_retired;
      2: return events.loads_reexec;
      3: return {1'b0, events.misspec};
      4: return {1'b0, events.reexec_miss};
      5: return {1'b0, events.flush};
      6: return {1'b0, events.sb_full};
      7: return events.load_replays;
      8: return events.bypass_direct;
      9: return events.bypass_extract;
      10: return events.delayed;
      11: return {1'b0, events.rename_stall};
      12: return {1'b0, events.reexec_ssbf};
      13: return {1'b0, events.reexec_stamp};
      14: return {1'b0, events.reexec_bypass};
      default: return {1'b0, events.reexec_aged};
    endcase
  endfunction

  function automatic void model_reset();
    model_ctrl = 3'b110;
    foreach (model_counter[k]) model_counter[k] = '0;
    expect_valid = 1'b0;
    expect_rdata = '0;
  endfunction

  function automatic logic [63:0] model_read(logic [7:0] addr);
    int unsigned index = int'(addr[7:3]);
    if (index == 0) return {61'b0, model_ctrl};
    if (index == 1) return {16'b0, stim_event_count, stim_drained, stim_commit};
    if (index >= 2 && index < 2 + COUNTERS) return model_counter[index-2];
    return '0;
  endfunction

  function automatic void model_update();
    int unsigned index = int'(stim_req.addr[7:3]);
    logic        write = stim_req.valid && stim_req.write;
    expect_valid = stim_req.valid;
    if (stim_req.valid) begin
      expect_rdata = stim_req.write ? '0 : model_read(stim_req.addr);
      if (!stim_req.write && index >= 2 + COUNTERS) cov_unmapped_reads++;
    end
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      logic [1:0] increment = event_of(k, stim_events);
      if (write && index == k + 2) begin
        if (increment != 0) cov_collisions++;
        model_counter[k] = stim_req.wdata;
      end else if (model_ctrl[2]) begin
        if (model_counter[k] + 64'(increment) < model_counter[k]) cov_wraps++;
        model_counter[k] = model_counter[k] + 64'(increment);
      end else if (increment != 0) begin
        cov_disabled_events++;
      end
    end
    if (write && index == 0) model_ctrl = stim_req.wdata[2:0];
  endfunction

  task automatic run_cycle();
    @(negedge clk_i);
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle_count);
    if (!stim_rst_n) begin
      model_reset();
      if (stim_req.valid) cov_reset_requests++;
    end
    rst_ni          = stim_rst_n;
    csr_lsu_req     = stim_req;
    csr_events      = stim_events;
    ssn_commit_ssn  = stim_commit;
    sb_drained_ssn  = stim_drained;
    svw_event_count = stim_event_count;
    #0.1;
    if (lsu_csr_resp.valid !== expect_valid) begin
      fail($sformatf("response valid %b expected %b", lsu_csr_resp.valid, expect_valid));
    end else if (expect_valid && lsu_csr_resp.rdata !== expect_rdata) begin
      fail($sformatf("read data %h expected %h", lsu_csr_resp.rdata, expect_rdata));
    end
    if (csr_all_ctrl.reexec_all !== model_ctrl[0] ||
        csr_all_ctrl.predictor_enable !== model_ctrl[1] ||
        csr_all_ctrl.counters_enable !== model_ctrl[2]) begin
      fail($sformatf("control outputs %b expected %b", csr_all_ctrl, model_ctrl));
    end
    if (stim_rst_n) model_update();
  endtask

  function automatic void clear_stim();
    stim_req    = '0;
    stim_events = '0;
  endfunction

  task automatic access (logic write, logic [7:0] addr, logic [63:0] wdata = '0);
    stim_req.valid = 1'b1;
    stim_req.write = write;
    stim_req.addr  = addr;
    stim_req.wdata = wdata;
    run_cycle();
    stim_req = '0;
  endtask

  // Read with a value worked out by hand as well as by the model
  task automatic read_expect(logic [7:0] addr, logic [63:0] value, string what);
    access (1'b0, addr);
    run_cycle();
    if (lsu_csr_resp.rdata !== value)
      fail($sformatf("%s: read %h expected %h", what, lsu_csr_resp.rdata, value));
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

  // Directed tests
  task automatic test_reset_values();
    begin_test("reset_values");
    clear_stim();
    stim_commit      = 16'h1234;
    stim_drained     = 16'h1230;
    stim_event_count = 16'h00ab;
    read_expect(OFFSET_CTRL, 64'h6, "CTRL after reset");
    read_expect(OFFSET_STATUS, 64'h0000_00ab_1230_1234, "STATUS");
    read_expect(OFFSET_RENAME_STALLS, 64'h0, "counter after reset");
    if (csr_all_ctrl !== 3'b011) fail("control outputs after reset");
    end_test();
  endtask

  task automatic test_counting();
    begin_test("counting");
    clear_stim();
    access (1'b1, OFFSET_LOADS_RETIRED, 64'd0);
    stim_events.loads_retired = 2'd3;
    run_cycle();
    stim_events.loads_retired = 2'd2;
    run_cycle();
    clear_stim();
    read_expect(OFFSET_LOADS_RETIRED, 64'd5, "3 + 2 loads");
    // Write and event in one cycle: the write wins
    stim_events.loads_retired = 2'd3;
    access (1'b1, OFFSET_LOADS_RETIRED, 64'd100);
    clear_stim();
    read_expect(OFFSET_LOADS_RETIRED, 64'd100, "write wins");
    // Wrap
    access (1'b1, OFFSET_FLUSHES, '1);
    stim_events.flush = 1'b1;
    run_cycle();
    clear_stim();
    read_expect(OFFSET_FLUSHES, 64'd0, "counter wraps");
    // Disabled counting
    access (1'b1, OFFSET_CTRL, 64'h3);
    stim_events = '1;
    run_cycle();
    run_cycle();
    clear_stim();
    read_expect(OFFSET_SB_FULL_CYCLES, 64'd0, "no count while disabled");
    access (1'b1, OFFSET_CTRL, 64'h7);
    stim_events = '1;
    run_cycle();
    clear_stim();
    read_expect(OFFSET_SB_FULL_CYCLES, 64'd1, "count enabled again");
    read_expect(OFFSET_DELAYED, 64'd3, "two-bit field");
    end_test();
  endtask

  task automatic test_decode();
    begin_test("decode");
    clear_stim();
    access (1'b1, OFFSET_STATUS, '1);
    access (1'b1, OFFSET_FIRST_UNMAPPED, '1);
    access (1'b1, 8'hf8, '1);
    read_expect(OFFSET_FIRST_UNMAPPED, 64'h0, "unmapped read");
    read_expect(8'hff, 64'h0, "unmapped read at the top");
    access (1'b1, OFFSET_MISSPEC | 8'h5, 64'h55);
    read_expect(OFFSET_MISSPEC | 8'h3, 64'h55, "address bits [2:0] ignored");
    access (1'b1, OFFSET_CTRL, 64'hffff_fff8);
    read_expect(OFFSET_CTRL, 64'h0, "CTRL upper bits read zero");
    if (csr_all_ctrl.reexec_all || csr_all_ctrl.predictor_enable || csr_all_ctrl.counters_enable) begin
      fail("control outputs follow CTRL");
    end
    access (1'b1, OFFSET_CTRL, 64'h5);
    read_expect(OFFSET_CTRL, 64'h5, "CTRL write");
    end_test();
  endtask

  // Each cause pulse lands in its own register and nowhere else
  task automatic test_cause_counters();
    begin_test("cause_counters");
    clear_stim();
    access (1'b1, OFFSET_LOADS_REEXEC, 64'd0);
    access (1'b1, OFFSET_REEXEC_SSBF, 64'd0);
    access (1'b1, OFFSET_REEXEC_STAMP, 64'd10);
    access (1'b1, OFFSET_REEXEC_BYPASS, 64'd0);
    access (1'b1, OFFSET_REEXEC_AGED, 64'd0);
    stim_events.loads_reexec = 2'd1;
    stim_events.reexec_ssbf  = 1'b1;
    repeat (3) run_cycle();
    clear_stim();
    stim_events.loads_reexec = 2'd1;
    stim_events.reexec_stamp = 1'b1;
    run_cycle();
    clear_stim();
    stim_events.loads_reexec  = 2'd1;
    stim_events.reexec_bypass = 1'b1;
    repeat (2) run_cycle();
    clear_stim();
    stim_events.loads_reexec = 2'd1;
    stim_events.reexec_aged  = 1'b1;
    repeat (4) run_cycle();
    clear_stim();
    read_expect(OFFSET_REEXEC_SSBF, 64'd3, "SSBF cause");
    read_expect(OFFSET_REEXEC_STAMP, 64'd11, "stamp cause");
    read_expect(OFFSET_REEXEC_BYPASS, 64'd2, "bypass cause");
    read_expect(OFFSET_REEXEC_AGED, 64'd4, "age cause");
    read_expect(OFFSET_LOADS_REEXEC, 64'd10, "all re-executions");
    // Write and event in one cycle on the last register of the map
    stim_events.reexec_aged = 1'b1;
    access (1'b1, OFFSET_REEXEC_AGED, 64'h1234);
    clear_stim();
    read_expect(OFFSET_REEXEC_AGED, 64'h1234, "write wins");
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    clear_stim();
    access (1'b1, OFFSET_BYPASS_DIRECT, 64'd77);
    stim_req.valid = 1'b1;
    stim_req.addr  = OFFSET_BYPASS_DIRECT;
    stim_events    = '1;
    apply_reset(3);
    // A read in the first cycle after reset
    clear_stim();
    cov_first_after_reset++;
    read_expect(OFFSET_BYPASS_DIRECT, 64'd0, "counter cleared by reset");
    end_test();
  endtask

  task automatic random_traffic(string name, int unsigned cycles);
    logic [7:0] offsets[18] = '{
        OFFSET_CTRL,
        OFFSET_STATUS,
        OFFSET_LOADS_RETIRED,
        OFFSET_STORES_RETIRED,
        OFFSET_LOADS_REEXEC,
        OFFSET_MISSPEC,
        OFFSET_REEXEC_MISS,
        OFFSET_FLUSHES,
        OFFSET_SB_FULL_CYCLES,
        OFFSET_LOAD_REPLAYS,
        OFFSET_BYPASS_DIRECT,
        OFFSET_BYPASS_EXTRACT,
        OFFSET_DELAYED,
        OFFSET_RENAME_STALLS,
        OFFSET_REEXEC_SSBF,
        OFFSET_REEXEC_STAMP,
        OFFSET_REEXEC_BYPASS,
        OFFSET_REEXEC_AGED
    };
    begin_test(name);
    for (int unsigned c = 0; c < cycles; c++) begin
      clear_stim();
      stim_events      = obl_csr_events_t'($urandom);
      stim_commit      = obl_ssn_t'($urandom);
      stim_drained     = obl_ssn_t'($urandom);
      stim_event_count = obl_evt_t'($urandom);
      if ($urandom_range(0, 9) < 6) begin
        stim_req.valid = 1'b1;
        stim_req.write = $urandom_range(0, 3) == 0;
        if ($urandom_range(0, 3) == 0) begin
          stim_req.addr = 8'($urandom);
        end else begin
          stim_req.addr = offsets[$urandom_range(0, 17)] | 8'($urandom_range(0, 7));
        end
        stim_req.wdata = {$urandom, $urandom};
        // Keep counting on most of the time
        if (stim_req.addr[7:3] == 5'd0 && $urandom_range(0, 3) != 0) begin
          stim_req.wdata[2] = 1'b1;
        end
        if ($urandom_range(0, 7) == 0) stim_req.wdata = {32'hffff_ffff, 32'hffff_fff0 | $urandom};
      end
      if (c != 0 && $urandom_range(0, 1999) == 0) begin
        apply_reset($urandom_range(1, 3));
        cov_first_after_reset++;
      end
      run_cycle();
    end
    end_test();
  endtask

  task automatic check_coverage();
    begin_test("rule_coverage");
    if (cov_collisions == 0) fail("no write and event in one cycle");
    if (cov_disabled_events == 0) fail("no event while counting is disabled");
    if (cov_unmapped_reads == 0) fail("no unmapped read");
    if (cov_reset_requests == 0) fail("no request during reset");
    if (cov_first_after_reset == 0) fail("no request in the first cycle after reset");
    if (cov_wraps == 0) fail("no counter wrap");
    $display(
        "coverage: collisions %0d disabled events %0d unmapped reads %0d requests in reset %0d first after reset %0d wraps %0d",
        cov_collisions, cov_disabled_events, cov_unmapped_reads, cov_reset_requests,
        cov_first_after_reset, cov_wraps);
    end_test();
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    test_name = "reset";
    clear_stim();
    stim_commit      = '0;
    stim_drained     = '0;
    stim_event_count = '0;
    rst_ni           = 1'b0;
    model_reset();
    apply_reset(3);

    test_reset_values();
    test_counting();
    test_decode();
    test_reset_mid_traffic();
    test_cause_counters();
    random_traffic("random_with_resets", 40000);
    check_coverage();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "register block unit test failed");
    $finish;
  end

endmodule
