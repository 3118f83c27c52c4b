// Reset check of the synthesized obl_csr netlist

module obl_csr_reset_tb;
  import obl_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 64;
  localparam int unsigned ADDRESS_STEP = 8;
  localparam logic [CSR_DATA_W-1:0] CTRL_RESET = 64'h6;

  `include "obl_gatesim_checks.svh"

  // Inputs
  // Every event pulse and status source is 0, so every counter must stay at
  // its reset value of 0.
  obl_csr_req_t    request = '0;
  obl_csr_events_t events = '0;
  obl_ssn_t        commit_ssn = '0;
  obl_ssn_t        drained_ssn = '0;
  obl_evt_t        event_count = '0;

  // Outputs
  obl_csr_resp_t   response;
  obl_csr_ctrl_t   ctrl;

  obl_csr dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .csr_lsu_req    (request),
      .lsu_csr_resp   (response),
      .csr_events     (events),
      .ssn_commit_ssn (commit_ssn),
      .sb_drained_ssn (drained_ssn),
      .svw_event_count(event_count),
      .csr_all_ctrl   (ctrl)
  );

  // Control bits
  // CTRL resets to REEXEC_ALL 0, PRED_ENABLE 1 and COUNT_ENABLE 1.
  task automatic check_ctrl();
    if ($isunknown(ctrl)) fail($sformatf("csr_all_ctrl is %b", ctrl));
    else if (ctrl.reexec_all !== 1'b0 || ctrl.predictor_enable !== 1'b1 ||
             ctrl.counters_enable !== 1'b1) begin
      fail($sformatf("csr_all_ctrl is %b, not its reset value", ctrl));
    end
  endtask

  task automatic check_idle();
    check_ctrl();
    if ($isunknown(response.valid)) fail($sformatf("lsu_csr_resp.valid is %b", response.valid));
    else if (response.valid) fail("lsu_csr_resp.valid is set without a request");
  endtask

  // Reset, idle cycles, then a read of every address
  // The reads show the counters, which the unit only exports through the
  // register port. CTRL reads its reset value, STATUS reads 0 because its
  // sources are 0, and every counter and unmapped address reads 0.
  initial begin
    logic        [CSR_DATA_W-1:0] expected;
    int unsigned                  address;
    int unsigned                  reads;

    failure_count = 0;
    reads = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_idle();
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      check_idle();
    end

    for (address = 0; address < 2 ** CSR_ADDR_W; address += ADDRESS_STEP) begin
      request.valid = 1'b1;
      request.write = 1'b0;
      request.addr  = CSR_ADDR_W'(address);
      @(negedge clk);
      check_ctrl();
      expected = address == 0 ? CTRL_RESET : '0;
      if ($isunknown(response.valid) || !response.valid) begin
        fail($sformatf("no response to the read of 0x%02h (valid %b)", address, response.valid));
      end else if ($isunknown(response.rdata)) begin
        fail($sformatf("read of 0x%02h returned %h", address, response.rdata));
      end else if (response.rdata !== expected) begin
        fail($sformatf(
             "read of 0x%02h returned %h, reset value %h", address, response.rdata, expected));
      end
      reads++;
    end
    request = '0;
    @(negedge clk);
    check_idle();

    if (failure_count != 0) begin
      $display("FAIL %0d failed checks in reset, %0d idle cycles and %0d reads", failure_count,
               CHECK_CYCLES, reads);
    end else begin
      $display(
          "PASS control bits and response valid known and at reset for %0d cycles, %0d reads at reset values",
          CHECK_CYCLES, reads);
    end
    $finish;
  end

endmodule
