// Register block. One control register, one status register built from the
// SSN and event broadcasts, and sixteen 64-bit event counters. A request is
// answered with registered read data in the next cycle, and a write to a
// counter in the same cycle as one of its events takes the written value.

module obl_csr
  import obl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Register port
    input  obl_csr_req_t  csr_lsu_req,
    output obl_csr_resp_t lsu_csr_resp,

    // Sources
    input obl_csr_events_t csr_events,
    input obl_ssn_t        ssn_commit_ssn,
    input obl_ssn_t        sb_drained_ssn,
    input obl_evt_t        svw_event_count,

    // Control
    output obl_csr_ctrl_t csr_all_ctrl
);

  localparam int unsigned INDEX_W = CSR_ADDR_W - GRANULE_OFFSET_W;
  localparam int unsigned COUNTERS = 16;
  localparam int unsigned EVENT_W = 2;

  typedef enum logic [INDEX_W-1:0] {
    CSR_CTRL           = INDEX_W'(0),
    CSR_STATUS         = INDEX_W'(1),
    CSR_LOADS_RETIRED  = INDEX_W'(2),
    CSR_STORES_RETIRED = INDEX_W'(3),
    CSR_LOADS_REEXEC   = INDEX_W'(4),
    CSR_MISSPEC        = INDEX_W'(5),
    CSR_REEXEC_MISS    = INDEX_W'(6),
    CSR_FLUSHES        = INDEX_W'(7),
    CSR_SB_FULL_CYCLES = INDEX_W'(8),
    CSR_LOAD_REPLAYS   = INDEX_W'(9),
    CSR_BYPASS_DIRECT  = INDEX_W'(10),
    CSR_BYPASS_EXTRACT = INDEX_W'(11),
    CSR_DELAYED        = INDEX_W'(12),
    CSR_RENAME_STALLS  = INDEX_W'(13),
    CSR_REEXEC_SSBF    = INDEX_W'(14),
    CSR_REEXEC_STAMP   = INDEX_W'(15),
    CSR_REEXEC_BYPASS  = INDEX_W'(16),
    CSR_REEXEC_AGED    = INDEX_W'(17)
  } csr_index_e;

  localparam logic [INDEX_W-1:0] FIRST_COUNTER = CSR_LOADS_RETIRED;

  typedef logic [CSR_DATA_W-1:0] csr_data_t;

  // Request decode, address bits [2:0] ignored
  logic [INDEX_W-1:0] request_index;
  logic               request_write;

  assign request_index = csr_lsu_req.addr[CSR_ADDR_W-1:GRANULE_OFFSET_W];
  assign request_write = csr_lsu_req.valid && csr_lsu_req.write;

  // Control register
  obl_csr_ctrl_t ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.reexec_all       <= 1'b0;
      ctrl_q.predictor_enable <= 1'b1;
      ctrl_q.counters_enable  <= 1'b1;
    end else if (request_write && request_index == CSR_CTRL) begin
      ctrl_q.reexec_all       <= csr_lsu_req.wdata[0];
      ctrl_q.predictor_enable <= csr_lsu_req.wdata[1];
      ctrl_q.counters_enable  <= csr_lsu_req.wdata[2];
    end
  end

  assign csr_all_ctrl = ctrl_q;

  // Event counts, in register order
  logic [COUNTERS-1:0][EVENT_W-1:0] event_count;

  always_comb begin
    event_count[0]  = csr_events.loads_retired;
    event_count[1]  = csr_events.stores_retired;
    event_count[2]  = csr_events.loads_reexec;
    event_count[3]  = EVENT_W'(csr_events.misspec);
    event_count[4]  = EVENT_W'(csr_events.reexec_miss);
    event_count[5]  = EVENT_W'(csr_events.flush);
    event_count[6]  = EVENT_W'(csr_events.sb_full);
    event_count[7]  = csr_events.load_replays;
    event_count[8]  = csr_events.bypass_direct;
    event_count[9]  = csr_events.bypass_extract;
    event_count[10] = csr_events.delayed;
    event_count[11] = EVENT_W'(csr_events.rename_stall);
    event_count[12] = EVENT_W'(csr_events.reexec_ssbf);
    event_count[13] = EVENT_W'(csr_events.reexec_stamp);
    event_count[14] = EVENT_W'(csr_events.reexec_bypass);
    event_count[15] = EVENT_W'(csr_events.reexec_aged);
  end

  // Counters
  csr_data_t [COUNTERS-1:0] counter_q;

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    logic counter_write;
    logic counter_count;

    assign counter_write = request_write && request_index == FIRST_COUNTER + INDEX_W'(k);
    assign counter_count = ctrl_q.counters_enable && event_count[k] != '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[k] <= '0;
      end else if (counter_write) begin
        counter_q[k] <= csr_lsu_req.wdata;
      end else if (counter_count) begin
        counter_q[k] <= counter_q[k] + CSR_DATA_W'(event_count[k]);
      end
    end
  end

  // Read mux
  csr_data_t read_data;
  csr_data_t status;

  assign status = {
    {(CSR_DATA_W - SSN_W - SSN_W - EVT_W) {1'b0}}, svw_event_count, sb_drained_ssn, ssn_commit_ssn
  };

  always_comb begin
    read_data = '0;
    if (request_index == CSR_CTRL) begin
      read_data[0] = ctrl_q.reexec_all;
      read_data[1] = ctrl_q.predictor_enable;
      read_data[2] = ctrl_q.counters_enable;
    end else if (request_index == CSR_STATUS) begin
      read_data = status;
    end else if (request_index >= FIRST_COUNTER &&
                 request_index < FIRST_COUNTER + INDEX_W'(COUNTERS)) begin
      read_data = counter_q[request_index-FIRST_COUNTER];
    end
  end

  // Response, write responses carry zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_csr_resp.valid <= 1'b0;
    end else begin
      lsu_csr_resp.valid <= csr_lsu_req.valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_csr_resp.rdata <= '0;
    end else if (csr_lsu_req.valid) begin
      lsu_csr_resp.rdata <= csr_lsu_req.write ? '0 : read_data;
    end
  end

endmodule
