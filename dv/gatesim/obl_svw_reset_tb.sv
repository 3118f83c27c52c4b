// Reset check of the synthesized obl_svw netlist

module obl_svw_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned READY_LIMIT = 4;
  localparam int unsigned CHECK_CYCLES = 64;

  // The netlist is synthesized at the laid-out sizes, which make gatesim
  // hands over as OBL_LAYOUT_<name> defines, and its index ports are that
  // narrow.
  localparam int unsigned LAYOUT_SSBF_INDEX_W = $clog2(`OBL_LAYOUT_SSBF_ENTRIES);
  localparam int unsigned LAYOUT_SAL_INDEX_W = $clog2(`OBL_LAYOUT_SAL_ENTRIES);

  `include "obl_gatesim_checks.svh"

  // Inputs
  // No store is written and no report arrives. The read ports have no side
  // effect, so their indices step through the tables, two entries a cycle,
  // and every SSBF entry, log entry and stamp set is read at least once.
  obl_cmt_store_t [COMMIT_STORE_LANES-1:0]                          svw_write = '0;
  obl_l1_event_t                                                    l1_event = '0;
  obl_ssn_t                                                         commit_ssn = '0;
  obl_ssn_t                                                         drained_ssn = '0;
  logic           [ COMMIT_LOAD_LANES-1:0][LAYOUT_SSBF_INDEX_W-1:0] ssbf_index;
  obl_line_t      [ COMMIT_LOAD_LANES-1:0]                          stamp_line;
  logic           [ COMMIT_LOAD_LANES-1:0][ LAYOUT_SAL_INDEX_W-1:0] sal_index;
  logic           [ COMMIT_LOAD_LANES-1:0][ LAYOUT_SAL_INDEX_W-1:0] train_index;

  // Outputs
  obl_ssn_t       [ COMMIT_LOAD_LANES-1:0]                          ssbf_ssn;
  obl_evt_t       [ COMMIT_LOAD_LANES-1:0]                          stamp;
  obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                          sal_entry;
  obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                          train_sal_entry;
  logic                                                             event_ready;
  obl_evt_t                                                         event_count;
  logic                                                             store_hold;

  obl_svw dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cmt_svw_write_c7      (svw_write),
      .ver_svw_ssbf_index_c4 (ssbf_index),
      .svw_ver_ssbf_ssn_c4   (ssbf_ssn),
      .ver_svw_stamp_line_c4 (stamp_line),
      .svw_ver_stamp_c4      (stamp),
      .ver_svw_sal_index_c4  (sal_index),
      .svw_ver_sal_c4        (sal_entry),
      .ver_svw_train_index_c5(train_index),
      .svw_ver_train_sal_c5  (train_sal_entry),
      .l1_lsu_event          (l1_event),
      .lsu_l1_event_ready    (event_ready),
      .svw_event_count       (event_count),
      .ssn_commit_ssn        (commit_ssn),
      .sb_drained_ssn        (drained_ssn),
      .svw_cmt_store_hold    (store_hold)
  );

  // Read indices
  // Lane l reads entry 2 * step + l of each table and line 2 * step + l of the stamps
  int unsigned read_step;

  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      ssbf_index[lane]  = LAYOUT_SSBF_INDEX_W'(2 * read_step + lane);
      stamp_line[lane]  = obl_line_t'(2 * read_step + lane);
      sal_index[lane]   = LAYOUT_SAL_INDEX_W'(2 * read_step + lane);
      train_index[lane] = LAYOUT_SAL_INDEX_W'(2 * read_step + lane);
    end
  end

  always @(posedge clk) read_step <= read_step + 1;

  // Checks

  // Reset clears every SSBF entry, stamp, floor and log entry and the event
  // count, and stops the sweeps, so every read is 0, no log entry is valid
  // and nothing holds stores. A log entry is only checked for its valid bit,
  // which qualifies the rest of it.
  task automatic check_outputs();
    logic [31:0] bits;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      check_value($sformatf("svw_ver_ssbf_ssn_c4[%0d] of entry %0d", lane, ssbf_index[lane]),
                 32'(ssbf_ssn[lane]), '0);
      check_value($sformatf("svw_ver_stamp_c4[%0d] of line %0h", lane, stamp_line[lane]),
                 32'(stamp[lane]), '0);
    end
    bits = '0;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) bits[lane] = sal_entry[lane].valid;
    check_value("svw_ver_sal_c4.valid", bits, '0);
    bits = '0;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) bits[lane] = train_sal_entry[lane].valid;
    check_value("svw_ver_train_sal_c5.valid", bits, '0);
    check_value("svw_event_count", 32'(event_count), '0);
    check_value("svw_cmt_store_hold", 32'(store_hold), '0);
  endtask

  // Reset, then check every cycle
  // The event ready must be low in reset, rise within READY_LIMIT cycles of
  // the release and stay high, because no sweep runs.
  int unsigned cycle;
  int unsigned netlist_index_bits;
  int          ready_cycle;

  initial begin
    failure_count = 0;
    netlist_index_bits = $bits(dut.ver_svw_ssbf_index_c4) + $bits(dut.ver_svw_sal_index_c4);
    if (netlist_index_bits != $bits(ssbf_index) + $bits(sal_index))
      fail("index ports of the netlist do not have the laid-out widths");
    ready_cycle = -1;
    read_step = 0;
    rst_n = 1'b0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= RESET_SETTLE) begin
        check_outputs();
        check_value("lsu_l1_event_ready in reset", 32'(event_ready), '0);
      end
    end
    @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_outputs();
      if ($isunknown(event_ready)) fail($sformatf("lsu_l1_event_ready is %b", event_ready));
      else if (ready_cycle >= 0 && !event_ready) fail("lsu_l1_event_ready fell with idle inputs");
      else if (ready_cycle < 0 && event_ready) ready_cycle = cycle;
    end

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset and %0d cycles after it", failure_count,
               CHECK_CYCLES);
    end else if (ready_cycle < 0 || ready_cycle >= READY_LIMIT) begin
      $display("FAIL lsu_l1_event_ready not set within %0d cycles after reset", READY_LIMIT);
    end else begin
      $display(
          "PASS outputs and table reads known and at reset value for %0d cycles, ready after %0d",
          CHECK_CYCLES, ready_cycle);
    end
    $finish;
  end

endmodule
