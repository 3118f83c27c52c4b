// Coherence event count and the per-line stamp table it writes

module obl_stamp_table
  import obl_pkg::*;
(
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Invalidations and evictions stamp alike, so the eviction flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_l1_event_t                                            l1_lsu_event,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                     lsu_l1_event_ready,
    output obl_evt_t                                                 event_count,
    input  logic          [COMMIT_LOAD_LANES-1:0][STAMP_INDEX_W-1:0] read_index_c4,
    output obl_evt_t      [COMMIT_LOAD_LANES-1:0]                    read_stamp_c4
);

  obl_evt_t stamp_q      [STAMP_ROWS];
  obl_evt_t count_q;
  obl_evt_t count_next;
  logic     ready_q;
  logic     event_accept;

  // Report handshake
  // The ready flop comes up one cycle after reset. The stamp wrap sweep will
  // gate it here once it exists.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign lsu_l1_event_ready = ready_q;
  assign event_accept = l1_lsu_event.valid && ready_q;
  assign count_next = count_q + 1'b1;
  assign event_count = count_q;

  // Count and stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (event_accept) begin
      count_q <= count_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int row = 0; row < STAMP_ROWS; row++) begin
        stamp_q[row] <= '0;
      end
    end else if (event_accept) begin
      stamp_q[STAMP_INDEX_W'(l1_lsu_event.line)] <= count_next;
    end
  end

  // Read ports
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      read_stamp_c4[lane] = stamp_q[read_index_c4[lane]];
    end
  end

endmodule
