// SVW assertions: table writes, lane priority and the event count

module obl_svw_chk
  import obl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */

    // Ports
    input obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_svw_write_c7,
    input obl_l1_event_t                           l1_lsu_event,
    input logic                                    lsu_l1_event_ready,
    input obl_evt_t                                svw_event_count,

    // Table contents
    input obl_ssn_t       ssbf_q [ SSBF_BANKS][SSBF_ROWS],
    input obl_sal_entry_t sal_q  [SAL_ENTRIES],
    input obl_evt_t       stamp_q[ STAMP_ROWS]
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  localparam int unsigned BANK_W = $clog2(SSBF_BANKS);

  logic event_accept;
  assign event_accept = l1_lsu_event.valid && lsu_l1_event_ready;

  // Event count
  a_count_step :
  assert property (##1 svw_event_count == $past(svw_event_count) + EVT_W'($past(event_accept)));

  logic                     stamp_check_q;
  logic [STAMP_INDEX_W-1:0] stamp_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_check_q <= 1'b0;
      stamp_row_q   <= '0;
    end else begin
      stamp_check_q <= event_accept;
      stamp_row_q   <= STAMP_INDEX_W'(l1_lsu_event.line);
    end
  end

  a_stamp_written :
  assert property (stamp_check_q |-> stamp_q[stamp_row_q] == svw_event_count);

  // Ready stays up outside reset while no sweep exists
  a_ready_steady :
  assert property (lsu_l1_event_ready |=> lsu_l1_event_ready);

  // Store writes
  a_lanes_in_order :
  assert property (                   cmt_svw_write_c7[0].valid && cmt_svw_write_c7[1].valid |->
                   cmt_svw_write_c7[1].ssn == cmt_svw_write_c7[0].ssn ||
                   obl_ssn_newer(
      cmt_svw_write_c7[1].ssn, cmt_svw_write_c7[0].ssn
  ));

  for (genvar lane = 0; lane < COMMIT_STORE_LANES; lane++) begin : g_lane
    logic                    younger_same_entry;
    logic                    younger_same_log;
    logic [SSBF_INDEX_W-1:0] index;

    assign index = SSBF_INDEX_W'(cmt_svw_write_c7[lane].granule);

    if (lane + 1 < COMMIT_STORE_LANES) begin : g_older
      assign younger_same_entry = cmt_svw_write_c7[lane+1].valid &&
          SSBF_INDEX_W'(cmt_svw_write_c7[lane+1].granule) == index;
      assign younger_same_log = cmt_svw_write_c7[lane+1].valid &&
          SAL_INDEX_W'(cmt_svw_write_c7[lane+1].ssn) == SAL_INDEX_W'(cmt_svw_write_c7[lane].ssn);
    end else begin : g_youngest
      assign younger_same_entry = 1'b0;
      assign younger_same_log   = 1'b0;
    end

    // Expected contents one cycle after the write
    logic                              ssbf_check_q;
    logic                              log_check_q;
    logic           [SSBF_INDEX_W-1:0] index_q;
    obl_ssn_t                          ssn_q;
    obl_sal_entry_t                    entry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ssbf_check_q <= 1'b0;
        log_check_q  <= 1'b0;
        index_q      <= '0;
        ssn_q        <= '0;
        entry_q      <= '0;
      end else begin
        ssbf_check_q <= cmt_svw_write_c7[lane].valid && !younger_same_entry;
        log_check_q <= cmt_svw_write_c7[lane].valid && !younger_same_log;
        index_q <= index;
        ssn_q <= cmt_svw_write_c7[lane].ssn;
        entry_q <= '{
            valid: 1'b1,
            granule: cmt_svw_write_c7[lane].granule,
            mask: cmt_svw_write_c7[lane].mask,
            split: cmt_svw_write_c7[lane].split,
            evt: svw_event_count
        };
      end
    end

    a_ssbf_written :
    assert property (                     ssbf_check_q |->
                     ssbf_q[index_q[BANK_W-1:0]][index_q[SSBF_INDEX_W-1:BANK_W]] == ssn_q);

    a_log_written :
    assert property (log_check_q |-> sal_q[SAL_INDEX_W'(ssn_q)] == entry_q);
  end

  c_same_entry :
  cover property (cmt_svw_write_c7[0].valid && g_lane[0].younger_same_entry);

  c_event :
  cover property (event_accept);

endmodule

bind obl_svw obl_svw_chk u_svw_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmt_svw_write_c7  (cmt_svw_write_c7),
    .l1_lsu_event      (l1_lsu_event),
    .lsu_l1_event_ready(lsu_l1_event_ready),
    .svw_event_count   (svw_event_count),
    .ssbf_q            (u_ssbf.ssn_q),
    .sal_q             (u_store_log.entry_q),
    .stamp_q           (u_stamp_table.stamp_q)
);
