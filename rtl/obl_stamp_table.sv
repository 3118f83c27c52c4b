// Coherence event count and the tagged stamp table it writes
//
// Each accepted invalidation or eviction advances the event count and records
// the new count for its line in a set-associative table of recent events:
// a line already present is updated in place, otherwise the oldest way of the
// set is replaced. The stamp of a way that is replaced moves into the set's
// floor, which stands for every line the set no longer holds, so a read never
// returns a stamp older than the last event of its line.

module obl_stamp_table
  import obl_pkg::*;
  import obl_svw_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Invalidations and evictions stamp alike, so the eviction flag is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_l1_event_t                         l1_lsu_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  hold,
    output logic                                  lsu_l1_event_ready,
    output obl_evt_t                              event_count,
    input  obl_line_t     [COMMIT_LOAD_LANES-1:0] read_line_c4,
    output obl_evt_t      [COMMIT_LOAD_LANES-1:0] read_stamp_c4,
    input  logic                                  sweep_valid,
    input  svw_set_t                              sweep_set,
    input  svw_block_t                            sweep_block,
    output logic                                  sweep_conflict
);

  svw_stamp_entry_t [STAMP_WAYS-1:0] entry_q      [STAMP_SETS];
  obl_evt_t                          floor_q      [STAMP_SETS];
  svw_way_t                          victim_q     [STAMP_SETS];
  obl_evt_t                          count_q;
  obl_evt_t                          count_next;
  logic                              ready_q;
  logic                              event_accept;

  // Report handshake
  // The ready flop comes up one cycle after reset. A sweep that falls behind
  // holds reports off until it is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign lsu_l1_event_ready = ready_q && !hold;
  assign event_accept = l1_lsu_event.valid && lsu_l1_event_ready;
  assign count_next = count_q + 1'b1;
  assign event_count = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (event_accept) begin
      count_q <= count_next;
    end
  end

  // Event lookup
  svw_set_t event_set;
  svw_tag_t event_tag;
  logic     event_hit;
  svw_way_t event_way;
  logic     victim_valid;
  obl_evt_t victim_stamp;
  logic     floor_write;

  assign event_set = svw_stamp_set(l1_lsu_event.line);
  assign event_tag = svw_stamp_tag(l1_lsu_event.line);

  always_comb begin
    event_hit = 1'b0;
    event_way = victim_q[event_set];
    for (int way = 0; way < STAMP_WAYS; way++) begin
      if (entry_q[event_set][way].valid && entry_q[event_set][way].tag == event_tag) begin
        event_hit = 1'b1;
        event_way = svw_way_t'(way);
      end
    end
    victim_valid = entry_q[event_set][victim_q[event_set]].valid;
    victim_stamp = entry_q[event_set][victim_q[event_set]].stamp;
    floor_write = event_accept && !event_hit && victim_valid &&
        obl_ssn_newer(victim_stamp, floor_q[event_set]);
  end

  // Sweep check
  logic                  sweep_write;
  logic [STAMP_WAYS-1:0] sweep_raise;
  logic                  sweep_raise_floor;

  always_comb begin
    sweep_conflict = event_accept && event_set == sweep_set;
    sweep_write = sweep_valid && !sweep_conflict;
    for (int way = 0; way < STAMP_WAYS; way++) begin
      sweep_raise[way] = sweep_write &&
          svw_stale(entry_q[sweep_set][way].stamp[EVT_W-1:SWEEP_PERIOD_W], sweep_block);
    end
    sweep_raise_floor = sweep_write &&
        svw_stale(floor_q[sweep_set][EVT_W-1:SWEEP_PERIOD_W], sweep_block);
  end

  // Table writes
  // Ways keep their valid bit once set, so every way of a set holds a
  // distinct tag and a read matches at most one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < STAMP_SETS; set++) begin
        entry_q[set]  <= '0;
        floor_q[set]  <= '0;
        victim_q[set] <= '0;
      end
    end else begin
      for (int way = 0; way < STAMP_WAYS; way++) begin
        if (sweep_raise[way]) entry_q[sweep_set][way].stamp <= svw_floor(sweep_block);
      end
      if (sweep_raise_floor) floor_q[sweep_set] <= svw_floor(sweep_block);

      if (event_accept) begin
        entry_q[event_set][event_way] <= '{valid: 1'b1, tag: event_tag, stamp: count_next};
        if (!event_hit) victim_q[event_set] <= victim_q[event_set] + 1'b1;
      end
      if (floor_write) floor_q[event_set] <= victim_stamp;
    end
  end

  // Read ports
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      svw_set_t set;
      svw_tag_t tag;
      logic     hit;
      set = svw_stamp_set(read_line_c4[lane]);
      tag = svw_stamp_tag(read_line_c4[lane]);
      hit = 1'b0;
      read_stamp_c4[lane] = '0;
      for (int way = 0; way < STAMP_WAYS; way++) begin
        if (entry_q[set][way].valid && entry_q[set][way].tag == tag) begin
          hit = 1'b1;
          read_stamp_c4[lane] |= entry_q[set][way].stamp;
        end
      end
      if (!hit) read_stamp_c4[lane] = floor_q[set];
    end
  end

endmodule
