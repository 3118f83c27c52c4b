// Store buffer assertions. Each tracker follows one byte of one C7 write
// until the entry that holds it leaves on a drain port, and flags a byte
// that is lost, leaves twice or is passed by a younger entry.

module obl_store_buffer_chk
  import obl_pkg::*;
  import obl_store_buffer_pkg::*;
#(
    parameter  int unsigned TRACKERS   = 4,
    parameter  int unsigned SB_ENTRIES = obl_pkg::SB_ENTRIES,
    localparam int unsigned SB_INDEX_W = $clog2(SB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7,
    input logic           [          SB_INDEX_W:0] sb_cmt_free_count,
    input logic                                    sb_empty,
    input logic                                    sb_csr_full,
    input obl_l1_drain_t  [COMMIT_STORE_LANES-1:0] lsu_l1_drain,
    input logic           [COMMIT_STORE_LANES-1:0] l1_lsu_drain_ready,

    // Internal state
    input logic          [SB_ENTRIES-1:0] entry_valid_q,
    input logic          [SB_INDEX_W-1:0] head_q,
    input logic          [SB_INDEX_W-1:0] tail_q,
    input logic          [  SB_INDEX_W:0] count_q,
    input logic          [  SB_INDEX_W:0] alloc_count,
    input obl_sb_entry_t [SB_ENTRIES-1:0] entry_q,
    input logic                           drain0_fire,
    input logic                           drain1_fire
);

  localparam int unsigned COUNT_W = SB_INDEX_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(SB_ENTRIES);

  typedef logic [SB_INDEX_W-1:0] sb_index_t;

  function automatic logic ssn_at_or_after(obl_ssn_t a, obl_ssn_t b);
    return a == b || obl_ssn_newer(a, b);
  endfunction

  obl_ssn_t [SB_ENTRIES-1:0] entry_first_ssn;
  obl_ssn_t [SB_ENTRIES-1:0] entry_last_ssn;

  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      entry_first_ssn[i] = entry_q[i].first_ssn;
      entry_last_ssn[i]  = entry_q[i].last_ssn;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Occupancy
  logic [COUNT_W-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      valid_count = valid_count + COUNT_W'(entry_valid_q[i]);
    end
  end

  a_count_bound :
  assert property (count_q <= FULL_COUNT);

  a_count_matches_valid :
  assert property (valid_count == count_q);

  a_tail_position :
  assert property (tail_q == head_q + sb_index_t'(count_q));

  a_room :
  assert property (alloc_count <= FULL_COUNT - count_q);

  a_status :
  assert property (sb_empty == (count_q == '0) && sb_cmt_free_count == FULL_COUNT - count_q &&
                   sb_csr_full == (count_q == FULL_COUNT));

  // Drain handshake
  a_port1_with_port0 :
  assert property (lsu_l1_drain[1].valid |-> lsu_l1_drain[0].valid);

  a_ready1_with_ready0 :
  assert property (l1_lsu_drain_ready[1] |-> l1_lsu_drain_ready[0]);

  a_port0_is_oldest :
  assert property (lsu_l1_drain[0].valid == !sb_empty);

  // Nothing is held or offered from the edge after reset is seen low. The
  // check waits one edge because from a random power-on state the reset may
  // only act at the first clock edge.
  a_reset_empty :
  assert property (disable iff (1'b0) !rst_ni |=> sb_empty && !lsu_l1_drain[0].valid &&
                                                  !lsu_l1_drain[1].valid);

  // SSN order inside the queue
  sb_index_t next_index;
  assign next_index = head_q + sb_index_t'(1);

  for (genvar i = 0; i < SB_ENTRIES; i++) begin : g_entry
    a_entry_range :
    assert property (entry_valid_q[i] |-> ssn_at_or_after(entry_last_ssn[i], entry_first_ssn[i]));

    // The next entry starts at or after this one ends. Equal SSNs come from
    // the two granules of one split store.
    a_entry_order :
    assert property (entry_valid_q[i] && entry_valid_q[(i+1)%SB_ENTRIES] &&
                     sb_index_t'((i + 1) % SB_ENTRIES) != head_q |->
                     ssn_at_or_after(
        entry_first_ssn[(i+1)%SB_ENTRIES], entry_last_ssn[i]
    ));
  end

  // Drain order across transfers
  logic     drained_any_q;
  obl_ssn_t drained_last_q;
  obl_ssn_t drained_first0;
  obl_ssn_t drained_last0;
  obl_ssn_t drained_first1;
  obl_ssn_t drained_last1;

  assign drained_first0 = entry_first_ssn[head_q];
  assign drained_last0  = entry_last_ssn[head_q];
  assign drained_first1 = entry_first_ssn[next_index];
  assign drained_last1  = entry_last_ssn[next_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_any_q  <= 1'b0;
      drained_last_q <= '0;
    end else if (drain0_fire) begin
      drained_any_q  <= 1'b1;
      drained_last_q <= drain1_fire ? drained_last1 : drained_last0;
    end
  end

  a_drain_in_order :
  assert property (drain0_fire && drained_any_q |-> ssn_at_or_after(
      drained_first0, drained_last_q
  ));

  a_drain_pair_in_order :
  assert property (drain1_fire |-> drain0_fire && ssn_at_or_after(drained_first1, drained_last0));

  // Tracked bytes
  logic [GRANULE_OFFSET_W-1:0] byte_rotate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byte_rotate_q <= '0;
    end else begin
      byte_rotate_q <= byte_rotate_q + 1'b1;
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_tracker
    localparam int unsigned LANE = t % COMMIT_STORE_LANES;

    logic                                    pending_q;
    logic                                    done_q;
    obl_granule_t                            granule_q;
    logic           [  GRANULE_OFFSET_W-1:0] byte_q;
    obl_ssn_t                                ssn_q;

    logic                                    write_valid;
    obl_granule_t                            write_granule;
    obl_byte_mask_t                          write_mask;
    obl_ssn_t                                write_ssn;
    logic                                    capture;
    logic           [  GRANULE_OFFSET_W-1:0] capture_byte;
    logic           [COMMIT_STORE_LANES-1:0] port_fire;
    logic           [COMMIT_STORE_LANES-1:0] port_holds;
    logic           [COMMIT_STORE_LANES-1:0] port_has_byte;
    logic           [COMMIT_STORE_LANES-1:0] port_passes;
    logic                                    leaves;

    assign write_valid   = cmt_sb_write_c7[LANE].valid;
    assign write_granule = cmt_sb_write_c7[LANE].granule;
    assign write_mask    = cmt_sb_write_c7[LANE].mask;
    assign write_ssn     = cmt_sb_write_c7[LANE].ssn;

    // First set mask bit at or after the rotating start position
    always_comb begin
      capture_byte = '0;
      for (int k = GRANULE_BYTES - 1; k >= 0; k--) begin
        if (write_mask[byte_rotate_q+GRANULE_OFFSET_W'(k)]) begin
          capture_byte = byte_rotate_q + GRANULE_OFFSET_W'(k);
        end
      end
    end

    assign capture = !pending_q && !done_q && write_valid && write_mask != '0;

    always_comb begin
      port_fire[0] = drain0_fire;
      port_fire[1] = drain1_fire;
      port_holds[0] = lsu_l1_drain[0].granule == granule_q &&
          ssn_at_or_after(ssn_q, drained_first0) && ssn_at_or_after(drained_last0, ssn_q);
      port_holds[1] = lsu_l1_drain[1].granule == granule_q &&
          ssn_at_or_after(ssn_q, drained_first1) && ssn_at_or_after(drained_last1, ssn_q);
      port_passes[0] = obl_ssn_newer(drained_first0, ssn_q);
      port_passes[1] = obl_ssn_newer(drained_first1, ssn_q);
      for (int p = 0; p < COMMIT_STORE_LANES; p++) begin
        port_has_byte[p] = lsu_l1_drain[p].mask[byte_q];
      end
    end

    assign leaves = pending_q && |(port_fire & port_holds);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q <= 1'b0;
        done_q    <= 1'b0;
        granule_q <= '0;
        byte_q    <= '0;
        ssn_q     <= '0;
      end else if (capture) begin
        pending_q <= 1'b1;
        granule_q <= write_granule;
        byte_q    <= capture_byte;
        ssn_q     <= write_ssn;
      end else if (leaves) begin
        pending_q <= 1'b0;
        done_q    <= 1'b1;
      end else if (done_q && |(port_fire & port_passes)) begin
        done_q <= 1'b0;
      end
    end

    // The entry holding the tracked store carries its byte
    a_byte_kept :
    assert property ((pending_q || done_q) && drain0_fire && port_holds[0] |-> port_has_byte[0]);

    a_byte_kept_port1 :
    assert property ((pending_q || done_q) && drain1_fire && port_holds[1] |-> port_has_byte[1]);

    // Not lost: the buffer cannot run empty before the byte has left
    a_not_lost :
    assert property (pending_q |-> !sb_empty);

    // In order: no younger entry leaves before it
    a_not_passed :
    assert property (pending_q && drain0_fire |-> port_holds[0] || !port_passes[0]);

    a_not_passed_port1 :
    assert property (pending_q && drain1_fire && !port_holds[0] |->
                     port_holds[1] || !port_passes[1]);

    // Exactly once: after it has left, no other entry holds it
    a_once :
    assert property (done_q |-> !(|(port_fire & port_holds)));

    c_leaves :
    cover property (leaves);
  end

endmodule

bind obl_store_buffer obl_store_buffer_chk #(
    .SB_ENTRIES(SB_ENTRIES)
) u_store_buffer_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmt_sb_write_c7   (cmt_sb_write_c7),
    .sb_cmt_free_count (sb_cmt_free_count),
    .sb_empty          (sb_empty),
    .sb_csr_full       (sb_csr_full),
    .lsu_l1_drain      (lsu_l1_drain),
    .l1_lsu_drain_ready(l1_lsu_drain_ready),
    .entry_valid_q     (entry_valid_q),
    .head_q            (head_q),
    .tail_q            (tail_q),
    .count_q           (count_q),
    .alloc_count       (alloc_count),
    .entry_q           (entry_q),
    .drain0_fire       (drain0_fire),
    .drain1_fire       (drain1_fire)
);
