// SVW assertions: table writes, lane priority, the event count and the sweep window

module obl_svw_chk
  import obl_pkg::*;
  import obl_svw_pkg::*;
#(
    parameter int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES,
    parameter int unsigned SAL_ENTRIES = obl_pkg::SAL_ENTRIES,
    parameter int unsigned STAMP_SETS = obl_pkg::STAMP_SETS,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES),
    localparam int unsigned SSBF_ROWS = SSBF_ENTRIES / SSBF_BANKS,
    localparam int unsigned SSBF_ROW_W = $clog2(SSBF_ROWS),
    localparam int unsigned SAL_INDEX_W = $clog2(SAL_ENTRIES),
    localparam int unsigned STAMP_SET_W = $clog2(STAMP_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */

    // Ports
    input obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_svw_write_c7,
    input obl_l1_event_t                           l1_lsu_event,
    input logic                                    lsu_l1_event_ready,
    input obl_evt_t                                svw_event_count,
    input obl_ssn_t                                ssn_commit_ssn,
    input obl_ssn_t                                sb_drained_ssn,
    input logic                                    svw_cmt_store_hold,

    // Table contents and sweeps
    input obl_ssn_t                          ssbf_q            [ SSBF_BANKS][SSBF_ROWS],
    input obl_sal_entry_t                    sal_q             [SAL_ENTRIES],
    input svw_stamp_entry_t [STAMP_WAYS-1:0] stamp_q           [ STAMP_SETS],
    input obl_evt_t                          floor_q           [ STAMP_SETS],
    input logic                              ssbf_sweep_active,
    input logic                              stamp_sweep_active,
    input logic                              log_sweep_active
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // The stamp set takes whole line bits, at most those of the full table
  if (STAMP_SETS != 1 << STAMP_SET_W || STAMP_SETS > obl_pkg::STAMP_SETS) begin : g_bad_sets
    $error("STAMP_SETS must be a power of two no larger than %0d", obl_pkg::STAMP_SETS);
  end

  localparam int unsigned BANK_W = $clog2(SSBF_BANKS);
  // Oldest age a swept value may reach, and how far a C7 store may run
  // ahead of SSN_commit
  localparam int unsigned WINDOW = (1 << (SWEEP_PERIOD_W + 1)) + (1 << SWEEP_LIMIT_W) + 64;
  localparam int unsigned AHEAD = 64;

  logic event_accept;
  assign event_accept = l1_lsu_event.valid && lsu_l1_event_ready;

  // Event count
  a_count_step :
  assert property (##1 svw_event_count == $past(svw_event_count) + EVT_W'($past(event_accept)));

  logic      stamp_check_q;
  obl_line_t stamp_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_check_q <= 1'b0;
      stamp_line_q  <= '0;
    end else begin
      stamp_check_q <= event_accept;
      stamp_line_q  <= l1_lsu_event.line;
    end
  end

  // The reported line holds the new count in one way of its set, and no
  // two valid ways of a set share a tag
  logic                       stamp_present;
  logic                       tags_distinct;

  logic     [STAMP_SET_W-1:0] line_set;
  svw_tag_t                   line_tag;

  assign line_set = STAMP_SET_W'(svw_stamp_set(stamp_line_q, STAMP_SETS));
  assign line_tag = svw_stamp_tag(stamp_line_q, STAMP_SETS);

  always_comb begin
    stamp_present = 1'b0;
    for (int way = 0; way < STAMP_WAYS; way++) begin
      if (stamp_q[line_set][way].valid && stamp_q[line_set][way].tag == line_tag &&
          stamp_q[line_set][way].stamp == svw_event_count) begin
        stamp_present = 1'b1;
      end
    end
    tags_distinct = 1'b1;
    for (int set = 0; set < STAMP_SETS; set++) begin
      for (int way = 0; way < STAMP_WAYS; way++) begin
        for (int other = way + 1; other < STAMP_WAYS; other++) begin
          if (stamp_q[set][way].valid && stamp_q[set][other].valid &&
              stamp_q[set][way].tag == stamp_q[set][other].tag) begin
            tags_distinct = 1'b0;
          end
        end
      end
    end
  end

  a_stamp_written :
  assert property (stamp_check_q |-> stamp_present);

  a_stamp_tags_distinct :
  assert property (tags_distinct);

  // Backpressure only from a sweep that is behind
  a_ready_only_sweep :
  assert property (##1 !lsu_l1_event_ready |-> !$past(
      rst_ni
  ) || stamp_sweep_active || log_sweep_active);

  // Store hold only from a sweep that is behind or from a wide SB
  obl_ssn_t span;
  logic     span_wide;

  assign span      = ssn_commit_ssn - sb_drained_ssn;
  assign span_wide = !span[SSN_W-1] && span >= obl_ssn_t'(1 << SWEEP_LIMIT_W);

  a_store_hold_reason :
  assert property (##1 svw_cmt_store_hold |-> ssbf_sweep_active || $past(span_wide));

  a_store_hold_span :
  assert property (span_wide |=> svw_cmt_store_hold);

  // Neighbour: the commit pipe stops stores at the hold, so the stores
  // already in C1 to C8 are all that can pass it
  a_drain_span_bounded :
  assert property (!span[SSN_W-1] && span < obl_ssn_t'((1 << SWEEP_LIMIT_W) + 64) ||
                   span[SSN_W-1] && (~span + 1'b1) <= obl_ssn_t'(COMMIT_STORE_LANES));

  // Sweep window, one SSBF row, stamp set and log entry per cycle
  logic [ SSBF_ROW_W-1:0] window_row_q;
  logic [STAMP_SET_W-1:0] window_set_q;
  logic [SAL_INDEX_W-1:0] window_index_q;
  logic                   window_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_row_q   <= '0;
      window_set_q   <= '0;
      window_index_q <= '0;
    end else begin
      window_row_q   <= window_row_q + 1'b1;
      window_set_q   <= window_set_q + 1'b1;
      window_index_q <= window_index_q + 1'b1;
    end
  end

  function automatic logic in_window(logic [SSN_W-1:0] value, logic [SSN_W-1:0] count);
    logic [SSN_W-1:0] age;
    logic [SSN_W-1:0] lead;
    age  = count - value;
    lead = value - count;
    return int'(age) <= WINDOW || int'(lead) <= AHEAD;
  endfunction

  always_comb begin
    window_ok = 1'b1;
    for (int bank = 0; bank < SSBF_BANKS; bank++) begin
      window_ok &= in_window(ssbf_q[bank][window_row_q], ssn_commit_ssn);
    end
    for (int way = 0; way < STAMP_WAYS; way++) begin
      window_ok &= in_window(stamp_q[window_set_q][way].stamp, svw_event_count);
    end
    window_ok &= in_window(floor_q[window_set_q], svw_event_count);
    if (sal_q[window_index_q].valid) begin
      window_ok &= in_window(sal_q[window_index_q].evt, svw_event_count);
    end
  end

  a_sweep_window :
  assert property (window_ok);

  // Store writes
  a_lanes_in_order :
  assert property (                   cmt_svw_write_c7[0].valid && cmt_svw_write_c7[1].valid |->
                   cmt_svw_write_c7[1].ssn == cmt_svw_write_c7[0].ssn ||
                   obl_ssn_newer(
      cmt_svw_write_c7[1].ssn, cmt_svw_write_c7[0].ssn
  ));

  // Split stores. The log keeps the high half as a page only, which is exact
  // because the high granule is the next one within the page or the first of
  // another page.
  a_split_pair :
  assert property (cmt_svw_write_c7[0].valid && cmt_svw_write_c7[0].split |->
                   cmt_svw_write_c7[1].valid && cmt_svw_write_c7[1].split &&
                   cmt_svw_write_c7[1].ssn == cmt_svw_write_c7[0].ssn);

  a_split_high_in_lane_1 :
  assert property (cmt_svw_write_c7[1].valid && cmt_svw_write_c7[1].split |->
                   cmt_svw_write_c7[0].valid && cmt_svw_write_c7[0].split);

  a_split_next_granule :
  assert property (cmt_svw_write_c7[0].valid && cmt_svw_write_c7[0].split |->
                   cmt_svw_write_c7[1].granule[PAGE_GRANULE_W-1:0] ==
                   cmt_svw_write_c7[0].granule[PAGE_GRANULE_W-1:0] + 1'b1);

  a_split_touches_boundary :
  assert property (cmt_svw_write_c7[0].valid && cmt_svw_write_c7[0].split |->
                   cmt_svw_write_c7[0].mask[GRANULE_BYTES-1] && cmt_svw_write_c7[1].mask[0]);

  for (genvar lane = 0; lane < COMMIT_STORE_LANES; lane++) begin : g_lane
    logic                    younger_same_entry;
    logic                    younger_same_log;
    logic [SSBF_INDEX_W-1:0] index;

    assign index = SSBF_INDEX_W'(cmt_svw_write_c7[lane].granule);

    if (lane + 1 < COMMIT_STORE_LANES) begin : g_older
      assign younger_same_entry = cmt_svw_write_c7[lane+1].valid &&
          SSBF_INDEX_W'(cmt_svw_write_c7[lane+1].granule) == index;
      assign younger_same_log = cmt_svw_write_c7[lane+1].valid && !cmt_svw_write_c7[lane+1].split &&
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
        log_check_q <= cmt_svw_write_c7[lane].valid && !younger_same_log &&
            !(lane == 1 && cmt_svw_write_c7[lane].split);
        index_q <= index;
        ssn_q <= cmt_svw_write_c7[lane].ssn;
        entry_q <= '{
            valid: 1'b1,
            granule: cmt_svw_write_c7[lane].granule,
            mask: cmt_svw_write_c7[lane].mask,
            split: cmt_svw_write_c7[lane].split,
            high_ppn: '0,
            high_mask: '0,
            evt: svw_event_count
        };
        if (lane == 0 && cmt_svw_write_c7[0].split) begin
          entry_q.high_ppn  <= cmt_svw_write_c7[1].granule[GRANULE_ADDR_W-1:PAGE_GRANULE_W];
          entry_q.high_mask <= cmt_svw_write_c7[1].mask;
        end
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

  c_split_pair :
  cover property (cmt_svw_write_c7[0].valid && cmt_svw_write_c7[0].split);

  c_event :
  cover property (event_accept);

endmodule

bind obl_svw obl_svw_chk #(
    .SSBF_ENTRIES(SSBF_ENTRIES),
    .SAL_ENTRIES (SAL_ENTRIES),
    .STAMP_SETS  (STAMP_SETS)
) u_svw_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmt_svw_write_c7  (cmt_svw_write_c7),
    .l1_lsu_event      (l1_lsu_event),
    .lsu_l1_event_ready(lsu_l1_event_ready),
    .svw_event_count   (svw_event_count),
    .ssn_commit_ssn    (ssn_commit_ssn),
    .sb_drained_ssn    (sb_drained_ssn),
    .svw_cmt_store_hold(svw_cmt_store_hold),
    .ssbf_q            (u_ssbf.ssn_q),
    .sal_q             (u_store_log.entry_q),
    .stamp_q           (u_stamp_table.entry_q),
    .floor_q           (u_stamp_table.floor_q),
    .ssbf_sweep_active (ssbf_sweep_active),
    .stamp_sweep_active(stamp_sweep_active),
    .log_sweep_active  (log_sweep_active)
);
