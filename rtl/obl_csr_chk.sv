// Register block assertions

module obl_csr_chk
  import obl_pkg::*;
#(
    parameter int unsigned COUNTERS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input obl_csr_req_t    csr_lsu_req,
    input obl_csr_resp_t   lsu_csr_resp,
    input obl_csr_events_t csr_events,
    input obl_csr_ctrl_t   csr_all_ctrl,

    input logic [COUNTERS-1:0][CSR_DATA_W-1:0] counter_q
);

  localparam int unsigned INDEX_W = CSR_ADDR_W - GRANULE_OFFSET_W;
  localparam int unsigned FIRST_COUNTER = 2;
  localparam int unsigned MAPPED = FIRST_COUNTER + COUNTERS;

  logic [INDEX_W-1:0] request_index;
  assign request_index = csr_lsu_req.addr[CSR_ADDR_W-1:GRANULE_OFFSET_W];

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Per-counter increments in register order
  logic [COUNTERS-1:0][1:0] increment;

  always_comb begin
    increment     = '0;
    increment[0]  = csr_events.loads_retired;
    increment[1]  = csr_events.stores_retired;
    increment[2]  = csr_events.loads_reexec;
    increment[3]  = {1'b0, csr_events.misspec};
    increment[4]  = {1'b0, csr_events.reexec_miss};
    increment[5]  = {1'b0, csr_events.flush};
    increment[6]  = {1'b0, csr_events.sb_full};
    increment[7]  = csr_events.load_replays;
    increment[8]  = csr_events.bypass_direct;
    increment[9]  = csr_events.bypass_extract;
    increment[10] = csr_events.delayed;
    increment[11] = {1'b0, csr_events.rename_stall};
    increment[12] = {1'b0, csr_events.reexec_ssbf};
    increment[13] = {1'b0, csr_events.reexec_stamp};
    increment[14] = {1'b0, csr_events.reexec_bypass};
    increment[15] = {1'b0, csr_events.reexec_aged};
  end

  // Reset values and no response from the edge after reset is seen low. The
  // check waits one edge because from a random power-on state the reset may
  // only act at the first clock edge.
  a_reset_values :
  assert property (disable iff (1'b0) !rst_ni |=> !lsu_csr_resp.valid &&
                                                  csr_all_ctrl == 3'b011 && counter_q == '0);

  // Expected state one cycle on, kept in flops so that every property below
  // compares current values only
  logic                                         check_q;
  logic                                         response_q;
  logic                                         read_unmapped_q;
  obl_csr_ctrl_t                                ctrl_expected_q;
  obl_csr_ctrl_t                                ctrl_written;
  logic          [COUNTERS-1:0][CSR_DATA_W-1:0] counter_expected_q;
  logic                                         control_write;
  logic          [COUNTERS-1:0]                 counter_write;

  assign control_write = csr_lsu_req.valid && csr_lsu_req.write && request_index == '0;

  always_comb begin
    ctrl_written.reexec_all       = csr_lsu_req.wdata[0];
    ctrl_written.predictor_enable = csr_lsu_req.wdata[1];
    ctrl_written.counters_enable  = csr_lsu_req.wdata[2];
  end

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      counter_write[k] = csr_lsu_req.valid && csr_lsu_req.write &&
                         request_index == INDEX_W'(FIRST_COUNTER + k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q            <= 1'b0;
      response_q         <= 1'b0;
      read_unmapped_q    <= 1'b0;
      ctrl_expected_q    <= '1;
      counter_expected_q <= '0;
    end else begin
      check_q <= 1'b1;
      response_q <= csr_lsu_req.valid;
      read_unmapped_q <= csr_lsu_req.valid && !csr_lsu_req.write &&
                         request_index >= INDEX_W'(MAPPED);
      ctrl_expected_q <= control_write ? ctrl_written : csr_all_ctrl;
      for (int k = 0; k < COUNTERS; k++) begin
        if (counter_write[k]) begin
          counter_expected_q[k] <= csr_lsu_req.wdata;
        end else if (csr_all_ctrl.counters_enable) begin
          counter_expected_q[k] <= counter_q[k] + CSR_DATA_W'(increment[k]);
        end else begin
          counter_expected_q[k] <= counter_q[k];
        end
      end
    end
  end

  // One response per request, in the next cycle
  a_response_follows :
  assert property (lsu_csr_resp.valid == response_q);

  a_unmapped_read_zero :
  assert property (read_unmapped_q |-> lsu_csr_resp.rdata == '0);

  a_control :
  assert property (check_q |-> csr_all_ctrl == ctrl_expected_q);

  // Write wins, otherwise count by the event while enabled
  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    a_counter :
    assert property (check_q |-> counter_q[k] == counter_expected_q[k]);
  end

endmodule

bind obl_csr obl_csr_chk u_csr_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .csr_lsu_req (csr_lsu_req),
    .lsu_csr_resp(lsu_csr_resp),
    .csr_events  (csr_events),
    .csr_all_ctrl(csr_all_ctrl),
    .counter_q   (counter_q)
);
