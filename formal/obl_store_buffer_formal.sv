// Store buffer proof harness: every committed store drains exactly once, in order
//
// Two watched bytes are picked freely. Every write to a watched byte carries
// its write count there as data, so the byte value seen on a drain port tells
// which write left. Because the buffer only moves data, labelled data covers
// every data pattern. One write to the second watched byte is tracked, and
// when it leaves, every older write to the first watched byte must have left.

module obl_store_buffer_formal
  import obl_pkg::*;
#(
    parameter  int unsigned SB_ENTRIES = obl_pkg::SB_ENTRIES,
    localparam int unsigned SB_INDEX_W = $clog2(SB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,
    input obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7,
    input logic cmt_sb_fence,
    input obl_sb_search_req_t ver_sb_search_c5,
    input logic [COMMIT_STORE_LANES-1:0] l1_lsu_drain_ready,
    input obl_ssn_t ssn_commit_ssn,
    input obl_granule_t [1:0] watch_granule,
    input logic [1:0][2:0] watch_byte,
    input logic [COMMIT_STORE_LANES-1:0] track_pick,
    output logic [1:0][COMMIT_STORE_LANES-1:0][7:0] write_label,
    output logic [SB_INDEX_W:0] free_count
);

  localparam int unsigned WATCHED = 2;
  localparam int unsigned LANES = COMMIT_STORE_LANES;

  typedef logic [7:0] label_t;

  // Unit under proof
  logic                            empty;
  logic                            full;
  obl_ssn_t                        drained_ssn;
  obl_sb_search_resp_t             search_c6;
  obl_l1_drain_t       [LANES-1:0] drain;

  obl_store_buffer #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmt_sb_write_c7   (cmt_sb_write_c7),
      .cmt_sb_fence      (cmt_sb_fence),
      .sb_cmt_free_count (free_count),
      .sb_empty          (empty),
      .ver_sb_search_c5  (ver_sb_search_c5),
      .sb_ver_search_c6  (search_c6),
      .lsu_l1_drain      (drain),
      .l1_lsu_drain_ready(l1_lsu_drain_ready),
      .ssn_commit_ssn    (ssn_commit_ssn),
      .sb_drained_ssn    (drained_ssn),
      .sb_csr_full       (full)
  );

  // Watched byte traffic
  logic   [WATCHED-1:0][        LANES-1:0] write_hit;
  logic   [WATCHED-1:0][        LANES-1:0] write_data_ok;
  logic   [WATCHED-1:0][        LANES-1:0] drain_hit;
  label_t [WATCHED-1:0][        LANES-1:0] drain_label;
  label_t [WATCHED-1:0][        LANES-1:0] drained_after;
  label_t [WATCHED-1:0]                    written_q;
  label_t [WATCHED-1:0]                    drained_q;
  logic   [  LANES-1:0]                    drain_fire;
  logic   [  LANES-1:0][GRANULE_BYTES-1:0] write_unwatched;
  logic   [  LANES-1:0]                    write_zeros_ok;

  always_comb begin
    write_unwatched = '1;
    for (int p = 0; p < LANES; p++) begin
      drain_fire[p] = drain[p].valid && l1_lsu_drain_ready[p];
    end
    for (int w = 0; w < WATCHED; w++) begin
      for (int l = 0; l < LANES; l++) begin
        write_hit[w][l] = rst_ni && cmt_sb_write_c7[l].valid &&
            cmt_sb_write_c7[l].granule == watch_granule[w] &&
            cmt_sb_write_c7[l].mask[watch_byte[w]];
        write_label[w][l] = written_q[w] + label_t'(1);
        if (l == 1) begin
          write_label[w][l] = written_q[w] + label_t'(write_hit[w][0]) + label_t'(1);
        end
        write_data_ok[w][l] = !write_hit[w][l] ||
            cmt_sb_write_c7[l].data[8*watch_byte[w]+:8] == write_label[w][l];
        if (cmt_sb_write_c7[l].granule == watch_granule[w]) begin
          write_unwatched[l][watch_byte[w]] = 1'b0;
        end

        drain_hit[w][l] = drain_fire[l] && drain[l].granule == watch_granule[w] &&
            drain[l].mask[watch_byte[w]];
        drain_label[w][l] = drain[l].data[8*watch_byte[w]+:8];
      end
      drained_after[w][0] = drain_hit[w][0] ? drain_label[w][0] : drained_q[w];
      drained_after[w][1] = drain_hit[w][1] ? drain_label[w][1] : drained_after[w][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      drained_q <= '0;
    end else begin
      for (int w = 0; w < WATCHED; w++) begin
        written_q[w] <= written_q[w] + label_t'(write_hit[w][0]) + label_t'(write_hit[w][1]);
        drained_q[w] <= drained_after[w][1];
      end
    end
  end

  // Tracked write
  logic tracking_q;
  label_t track_label_q;
  label_t track_older_q;
  logic track_capture;
  logic track_lane;
  logic [LANES-1:0] track_leaves;

  assign track_capture = !tracking_q && |(track_pick & write_hit[1]);
  assign track_lane    = !(track_pick[0] && write_hit[1][0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q    <= 1'b0;
      track_label_q <= '0;
      track_older_q <= '0;
    end else if (track_capture) begin
      tracking_q    <= 1'b1;
      track_label_q <= write_label[1][track_lane];
      track_older_q <= written_q[0] + (track_lane ? label_t'(write_hit[0][0]) : label_t'(0));
    end
  end

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      track_leaves[p] = tracking_q && drain_hit[1][p] && drain_label[1][p] >= track_label_q;
    end
  end

  // Environment
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      write_zeros_ok[l] = 1'b1;
      for (int b = 0; b < GRANULE_BYTES; b++) begin
        if (write_unwatched[l][b] && cmt_sb_write_c7[l].data[8*b+:8] != 8'd0) begin
          write_zeros_ok[l] = 1'b0;
        end
      end
    end
  end

  logic [1:0] write_count;
  assign write_count = 2'(cmt_sb_write_c7[0].valid) + 2'(cmt_sb_write_c7[1].valid);

  m_ready1_with_ready0 :
  assume property (@(posedge clk_i) !l1_lsu_drain_ready[1] || l1_lsu_drain_ready[0]);

  // Commit admits stores only against free entries, without coalescing credit.
  m_room :
  assume property (@(posedge clk_i) !rst_ni || (SB_INDEX_W + 1)'(write_count) <= free_count);

  m_labels :
  assume property (@(posedge clk_i) &write_data_ok);

  // Labels are one byte, so a watched byte takes at most 254 writes between resets.
  m_label_room :
  assume property (@(posedge clk_i) written_q[0] < 8'd253 && written_q[1] < 8'd253);

  // Bytes nobody watches are zero, which no label can be, so a byte taken
  // from the wrong lane still shows.
  m_unwatched_zero :
  assume property (@(posedge clk_i) &write_zeros_ok);

`ifdef FORMAL
  // The buffer only compares granules with each other and copies them, so
  // the watched granules are pinned to 0 and to 0 or 1 without losing a case.
  // This cuts the solver time by an order of magnitude. Byte positions stay free.
  always_comb begin
    assume (watch_granule[0] == '0 && watch_granule[1][GRANULE_ADDR_W-1:1] == '0);
  end

  // Watched positions are free but fixed, and the run starts in reset.
  logic                            started_q = 1'b0;
  obl_granule_t [WATCHED-1:0]      watch_granule_q;
  logic         [WATCHED-1:0][2:0] watch_byte_q;

  always_ff @(posedge clk_i) begin
    started_q       <= 1'b1;
    watch_granule_q <= watch_granule;
    watch_byte_q    <= watch_byte;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (watch_granule == watch_granule_q && watch_byte == watch_byte_q);
    end
  end
`endif

  // Occupancy and status
  a_occupancy :
  assert property (@(posedge clk_i) free_count <= (SB_INDEX_W + 1)'(SB_ENTRIES));

  a_empty_status :
  assert property (@(posedge clk_i) empty == (free_count == (SB_INDEX_W + 1)'(SB_ENTRIES)));

  a_port1_with_port0 :
  assert property (@(posedge clk_i) !drain[1].valid || drain[0].valid);

  // Nothing held, offered or taken in reset
  a_reset_quiet :
  assert property (@(posedge clk_i) rst_ni || (empty && !drain[0].valid && !drain[1].valid &&
                                               free_count == (SB_INDEX_W + 1)'(SB_ENTRIES)));

  for (genvar w = 0; w < WATCHED; w++) begin : g_watch
    // Labels rise on every transfer of the byte, so no write leaves twice or late
    a_port0_in_order :
    assert property (@(posedge clk_i) !drain_hit[w][0] || drain_label[w][0] > drained_q[w]);

    a_port1_in_order :
    assert property (@(posedge clk_i) !drain_hit[w][1] || drain_label[w][1] > drained_after[w][0]);

    a_port0_was_written :
    assert property (@(posedge clk_i) !drain_hit[w][0] || drain_label[w][0] <= written_q[w]);

    a_port1_was_written :
    assert property (@(posedge clk_i) !drain_hit[w][1] || drain_label[w][1] <= written_q[w]);

    // An empty buffer has sent out the youngest write of the byte
    a_none_lost :
    assert property (@(posedge clk_i) !rst_ni || !empty || drained_q[w] == written_q[w]);
  end

  for (genvar p = 0; p < LANES; p++) begin : g_port
    a_older_left_first :
    assert property (@(posedge clk_i) !track_leaves[p] || drained_after[0][p] >= track_older_q);
  end


  // Queue shape
  // Occupancy, the pointers and the valid bits agree, and the merge target
  // register names the youngest entry. Together with the checks above this
  // is inductive, so the queue task is proved without a depth bound.
  typedef logic [SB_INDEX_W-1:0] sb_index_t;

  logic      queue_ok;
  sb_index_t entry_position;

  always_comb begin
    queue_ok = u_dut.count_q <= (SB_INDEX_W + 1)'(SB_ENTRIES) &&
        u_dut.tail_q == u_dut.head_q + sb_index_t'(u_dut.count_q);
    if (u_dut.youngest_open_q && (u_dut.count_q == '0 ||
        u_dut.youngest_granule_q != u_dut.entry_q[u_dut.tail_q-sb_index_t'(1)].granule)) begin
      queue_ok = 1'b0;
    end
    entry_position = '0;
    for (int i = 0; i < SB_ENTRIES; i++) begin
      entry_position = sb_index_t'(i) - u_dut.head_q;
      if (u_dut.entry_valid_q[i] != ((SB_INDEX_W + 1)'(entry_position) < u_dut.count_q)) begin
        queue_ok = 1'b0;
      end
    end
  end

  a_queue_shape :
  assert property (@(posedge clk_i) !rst_ni || queue_ok);

  // Labels in the queue
  // Walking from the head, the entries holding a watched byte carry rising
  // labels above the last one drained, and the youngest holder carries the
  // last one written. An older write to the first byte sits no later than
  // the entry that will carry the tracked write out. These close k-induction
  // for the ordering checks.
  logic [WATCHED-1:0] labels_ok;
  logic               track_ok;

  always_comb begin
    label_t    [WATCHED-1:0] last;
    logic                    older_seen;
    logic                    track_found;
    sb_index_t               index;
    logic                    holds;

    for (int w = 0; w < WATCHED; w++) begin
      labels_ok[w] = 1'b1;
      last[w]      = drained_q[w];
    end
    older_seen  = drained_q[0] >= track_older_q;
    track_found = 1'b0;
    track_ok    = 1'b1;

    for (int p = 0; p < SB_ENTRIES; p++) begin
      index = u_dut.head_q + sb_index_t'(p);
      for (int w = 0; w < WATCHED; w++) begin
        holds = (SB_INDEX_W + 1)'(p) < u_dut.count_q &&
            u_dut.entry_q[index].granule == watch_granule[w] &&
            u_dut.entry_q[index].mask[watch_byte[w]];
        if (holds) begin
          labels_ok[w] &= u_dut.entry_q[index].data[8*watch_byte[w]+:8] > last[w];
          last[w] = u_dut.entry_q[index].data[8*watch_byte[w]+:8];
          if (w == 0 && last[w] >= track_older_q) begin
            older_seen = 1'b1;
          end
          if (w == 1 && last[w] >= track_label_q && !track_found) begin
            track_found = 1'b1;
            track_ok    = older_seen;
          end
        end
      end
    end

    for (int w = 0; w < WATCHED; w++) begin
      labels_ok[w] &= last[w] == written_q[w];
    end

    if (tracking_q) begin
      track_ok &= track_label_q != '0 && track_label_q <= written_q[1] &&
          track_older_q <= written_q[0];
      if (drained_q[1] >= track_label_q) begin
        track_ok = drained_q[0] >= track_older_q;
      end
    end else begin
      track_ok = 1'b1;
    end
  end

  a_labels :
  assert property (@(posedge clk_i) !rst_ni || &labels_ok);

  a_track :
  assert property (@(posedge clk_i) !rst_ni || track_ok);

  // Reach of the proof: a full buffer and both pointers past the last entry
  logic full_seen_q;
  logic head_wrapped_q;
  logic tail_wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_seen_q    <= 1'b0;
      head_wrapped_q <= 1'b0;
      tail_wrapped_q <= 1'b0;
    end else begin
      if (full) full_seen_q <= 1'b1;
      if ((SB_INDEX_W + 1)'(u_dut.head_q) + (SB_INDEX_W + 1)'(u_dut.drain_count) >=
          (SB_INDEX_W + 1)'(SB_ENTRIES)) begin
        head_wrapped_q <= 1'b1;
      end
      if ((SB_INDEX_W + 1)'(u_dut.tail_q) + (SB_INDEX_W + 1)'(u_dut.alloc_count) >=
          (SB_INDEX_W + 1)'(SB_ENTRIES)) begin
        tail_wrapped_q <= 1'b1;
      end
    end
  end

  c_full_and_wrap :
  cover property (@(posedge clk_i) full_seen_q && head_wrapped_q && tail_wrapped_q &&
                  track_leaves[0] && track_older_q != '0);

  c_tracked_leaves :
  cover property (@(posedge clk_i) track_leaves[0] && track_older_q != '0);

  c_pair_drain :
  cover property (@(posedge clk_i) drain_hit[0][1] && drain_hit[1][0]);

endmodule
