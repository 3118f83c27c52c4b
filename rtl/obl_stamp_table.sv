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
#(
    parameter  int unsigned STAMP_SETS  = obl_pkg::STAMP_SETS,
    localparam int unsigned STAMP_SET_W = $clog2(STAMP_SETS)
) (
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
    input  logic          [      STAMP_SET_W-1:0] sweep_set,
    input  svw_block_t                            sweep_block,
    output logic                                  sweep_conflict
);

  typedef logic [STAMP_SET_W-1:0] set_t;
  typedef svw_stamp_entry_t [STAMP_WAYS-1:0] row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  row_t     entry_q      [STAMP_SETS];
  obl_evt_t floor_q      [STAMP_SETS];
  svw_way_t victim_q     [STAMP_SETS];
  obl_evt_t count_q;
  obl_evt_t count_next;
  logic     ready_q;
  logic     event_accept;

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
  // The set is read once, and the hit and the victim are taken from that row.
  // Every set read ORs the selected set, which maps to fewer cells than a mux
  // tree per bit.
  set_t     event_set;
  svw_tag_t event_tag;
  row_t     event_row;
  svw_way_t event_victim;
  obl_evt_t event_floor;
  logic     event_hit;
  svw_way_t event_way;
  logic     victim_valid;
  obl_evt_t victim_stamp;
  logic     floor_write;

  assign event_set = set_t'(svw_stamp_set(l1_lsu_event.line, STAMP_SETS));
  assign event_tag = svw_stamp_tag(l1_lsu_event.line, STAMP_SETS);

  always_comb begin
    event_row = '0;
    event_victim = '0;
    event_floor = '0;
    for (int set = 0; set < STAMP_SETS; set++) begin
      event_row |= entry_q[set] & {ROW_W{event_set == set_t'(set)}};
      event_victim |= victim_q[set] & {STAMP_WAY_W{event_set == set_t'(set)}};
      event_floor |= floor_q[set] & {EVT_W{event_set == set_t'(set)}};
    end
    event_hit = 1'b0;
    event_way = event_victim;
    for (int way = 0; way < STAMP_WAYS; way++) begin
      if (event_row[way].valid && event_row[way].tag == event_tag) begin
        event_hit = 1'b1;
        event_way = svw_way_t'(way);
      end
    end
    victim_valid = event_row[event_victim].valid;
    victim_stamp = event_row[event_victim].stamp;
    floor_write = event_accept && !event_hit && victim_valid &&
        obl_ssn_newer(victim_stamp, event_floor);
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

  // Write enables
  // The event and the sweep never write the same set in one cycle, because
  // the sweep waits on a conflict.
  logic             [STAMP_SETS-1:0]                 set_event;
  logic             [STAMP_SETS-1:0]                 set_sweep;
  logic             [STAMP_SETS-1:0][STAMP_WAYS-1:0] way_event;
  logic             [STAMP_SETS-1:0][STAMP_WAYS-1:0] way_raise;
  svw_stamp_entry_t                                  event_entry;
  svw_way_t                                          victim_next;
  obl_evt_t                                          sweep_floor;

  always_comb begin
    for (int set = 0; set < STAMP_SETS; set++) begin
      set_event[set] = event_accept && event_set == set_t'(set);
      set_sweep[set] = sweep_set == set_t'(set);
      for (int way = 0; way < STAMP_WAYS; way++) begin
        way_event[set][way] = set_event[set] && event_way == svw_way_t'(way);
        way_raise[set][way] = set_sweep[set] && sweep_raise[way];
      end
    end
    event_entry = '{valid: 1'b1, tag: event_tag, stamp: count_next};
    victim_next = event_victim + 1'b1;
    sweep_floor = svw_floor(sweep_block);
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
      for (int set = 0; set < STAMP_SETS; set++) begin
        for (int way = 0; way < STAMP_WAYS; way++) begin
          if (way_event[set][way]) begin
            entry_q[set][way] <= event_entry;
          end else if (way_raise[set][way]) begin
            entry_q[set][way].stamp <= sweep_floor;
          end
        end

        if (set_event[set] && floor_write) begin
          floor_q[set] <= victim_stamp;
        end else if (set_sweep[set] && sweep_raise_floor) begin
          floor_q[set] <= sweep_floor;
        end

        if (set_event[set] && !event_hit) victim_q[set] <= victim_next;
      end
    end
  end

  // Read ports
  // Each lane reads its set row and floor once, then matches the tags.
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      set_t                      set;
      svw_tag_t                  tag;
      row_t                      row;
      obl_evt_t                  floor;
      logic     [STAMP_WAYS-1:0] hit;
      set   = set_t'(svw_stamp_set(read_line_c4[lane], STAMP_SETS));
      tag   = svw_stamp_tag(read_line_c4[lane], STAMP_SETS);
      row   = '0;
      floor = '0;
      for (int index = 0; index < STAMP_SETS; index++) begin
        row |= entry_q[index] & {ROW_W{set == set_t'(index)}};
        floor |= floor_q[index] & {EVT_W{set == set_t'(index)}};
      end
      for (int way = 0; way < STAMP_WAYS; way++) begin
        hit[way] = row[way].valid && row[way].tag == tag;
      end
      read_stamp_c4[lane] = floor & {EVT_W{hit == '0}};
      for (int way = 0; way < STAMP_WAYS; way++) begin
        read_stamp_c4[lane] |= row[way].stamp & {EVT_W{hit[way]}};
      end
    end
  end

endmodule
