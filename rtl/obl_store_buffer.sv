// Committed-store buffer. Stores from C7 coalesce into the youngest entry
// when it holds the same granule, is not leaving this cycle and no fence
// separates them, and otherwise take a new entry at the tail of a circular
// queue. Entries drain in order to the two L1 write ports, and commit-stage
// re-execution searches them byte-wise with a registered result.

module obl_store_buffer
  import obl_pkg::*;
  import obl_store_buffer_pkg::*;
#(
    parameter  int unsigned SB_ENTRIES = obl_pkg::SB_ENTRIES,
    localparam int unsigned SB_INDEX_W = $clog2(SB_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Commit
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0] cmt_sb_write_c7,
    input  logic                                    cmt_sb_fence,
    output logic           [          SB_INDEX_W:0] sb_cmt_free_count,
    output logic                                    sb_empty,

    // Re-execution search
    input  obl_sb_search_req_t  ver_sb_search_c5,
    output obl_sb_search_resp_t sb_ver_search_c6,

    // L1 drain
    output obl_l1_drain_t [COMMIT_STORE_LANES-1:0] lsu_l1_drain,
    input  logic          [COMMIT_STORE_LANES-1:0] l1_lsu_drain_ready,

    // Sequence numbers
    input  obl_ssn_t ssn_commit_ssn,
    output obl_ssn_t sb_drained_ssn,

    // Counters
    output logic sb_csr_full
);

  localparam int unsigned COUNT_W = SB_INDEX_W + 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(SB_ENTRIES);

  typedef logic [SB_INDEX_W-1:0] sb_index_t;
  typedef logic [COUNT_W-1:0] sb_count_t;

  // The merge rules below are written for exactly two store lanes.
  if (COMMIT_STORE_LANES != 2) begin : g_lane_check
    $error("obl_store_buffer supports exactly two store lanes");
  end

  // Overlay the masked bytes of new_data onto old_data
  function automatic obl_data_t merge_bytes(obl_data_t old_data, obl_data_t new_data,
                                            obl_byte_mask_t mask);
    obl_data_t result;
    result = old_data;
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      if (mask[b]) begin
        result[8*b+:8] = new_data[8*b+:8];
      end
    end
    return result;
  endfunction

  // One-hot of the highest set bit
  function automatic logic [SB_ENTRIES-1:0] highest_one(logic [SB_ENTRIES-1:0] bits);
    logic [SB_ENTRIES-1:0] result;
    logic                  above;
    result = '0;
    above  = 1'b0;
    for (int i = SB_ENTRIES - 1; i >= 0; i--) begin
      result[i] = bits[i] && !above;
      above     = above || bits[i];
    end
    return result;
  endfunction

  // Queue state
  obl_sb_entry_t  [SB_ENTRIES-1:0] entry_q;
  logic           [SB_ENTRIES-1:0] entry_valid_q;
  sb_index_t                       head_q;
  sb_index_t                       tail_q;
  sb_count_t                       count_q;

  // Only the youngest entry can take a merge, so its granule and its open
  // flag (cleared by a fence) are kept in a register beside the queue. This
  // keeps a 16-way read of the entries out of the merge decision.
  obl_granule_t                    youngest_granule_q;
  logic                            youngest_open_q;

  // The buffer orders by SSN, so rob_id and split of a write are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  obl_cmt_store_t                  write0;
  obl_cmt_store_t                  write1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign write0 = cmt_sb_write_c7[0];
  assign write1 = cmt_sb_write_c7[1];

  // Drain ports
  sb_index_t next_index;
  sb_index_t youngest_index;
  logic      drain0_fire;
  logic      drain1_fire;
  logic      youngest_leaving;

  assign next_index     = head_q + sb_index_t'(1);
  assign youngest_index = tail_q - sb_index_t'(1);

  always_comb begin
    lsu_l1_drain[0].valid   = entry_valid_q[head_q];
    lsu_l1_drain[0].granule = entry_q[head_q].granule;
    lsu_l1_drain[0].mask    = entry_q[head_q].mask;
    lsu_l1_drain[0].data    = entry_q[head_q].data;

    lsu_l1_drain[1].valid   = entry_valid_q[head_q] && entry_valid_q[next_index];
    lsu_l1_drain[1].granule = entry_q[next_index].granule;
    lsu_l1_drain[1].mask    = entry_q[next_index].mask;
    lsu_l1_drain[1].data    = entry_q[next_index].data;
  end

  assign drain0_fire = lsu_l1_drain[0].valid && l1_lsu_drain_ready[0];
  assign drain1_fire = lsu_l1_drain[1].valid && l1_lsu_drain_ready[1] && drain0_fire;

  assign youngest_leaving = (count_q == sb_count_t'(1) && drain0_fire) ||
                            (count_q == sb_count_t'(2) && drain1_fire);

  // Merge or allocate
  logic youngest_mergeable;
  logic merge0;
  logic alloc0;
  logic join01;
  logic merge1_youngest;
  logic merge1_new;
  logic alloc1;
  logic alloc_first;
  logic alloc_second;

  assign youngest_mergeable = youngest_open_q && !cmt_sb_fence && !youngest_leaving;

  assign merge0 = write0.valid && !write0.no_merge && youngest_mergeable &&
                  write0.granule == youngest_granule_q;
  assign alloc0 = write0.valid && !merge0;

  assign join01 = write0.valid && write1.valid && !write1.no_merge &&
                  write1.granule == write0.granule;

  always_comb begin
    if (write0.valid) begin
      merge1_youngest = join01 && merge0;
    end else begin
      merge1_youngest = write1.valid && !write1.no_merge && youngest_mergeable &&
                        write1.granule == youngest_granule_q;
    end
  end

  assign merge1_new   = join01 && alloc0;
  assign alloc1       = write1.valid && !merge1_youngest && !merge1_new;
  assign alloc_first  = alloc0 || alloc1;
  assign alloc_second = alloc0 && alloc1;

  // New and merged entry contents
  obl_granule_t   first_granule;
  obl_byte_mask_t first_mask;
  obl_data_t      first_data;
  obl_ssn_t       first_ssn;
  obl_byte_mask_t first_join_mask;
  obl_sb_entry_t  first_entry;
  obl_sb_entry_t  second_entry;
  obl_byte_mask_t youngest_mask0;
  obl_byte_mask_t youngest_mask1;
  obl_sb_entry_t  youngest_entry;

  assign first_granule   = alloc0 ? write0.granule : write1.granule;
  assign first_mask      = alloc0 ? write0.mask : write1.mask;
  assign first_data      = alloc0 ? write0.data : write1.data;
  assign first_ssn       = alloc0 ? write0.ssn : write1.ssn;
  assign first_join_mask = merge1_new ? write1.mask : '0;

  always_comb begin
    first_entry.granule = first_granule;
    first_entry.mask = first_mask | first_join_mask;
    first_entry.data =
        merge_bytes(merge_bytes('0, first_data, first_mask), write1.data, first_join_mask);
    first_entry.first_ssn = first_ssn;
    first_entry.last_ssn = merge1_new ? write1.ssn : first_ssn;

    second_entry.granule = write1.granule;
    second_entry.mask = write1.mask;
    second_entry.data = merge_bytes('0, write1.data, write1.mask);
    second_entry.first_ssn = write1.ssn;
    second_entry.last_ssn = write1.ssn;
  end

  assign youngest_mask0 = merge0 ? write0.mask : '0;
  assign youngest_mask1 = merge1_youngest ? write1.mask : '0;

  always_comb begin
    youngest_entry = entry_q[youngest_index];
    youngest_entry.mask = youngest_entry.mask | youngest_mask0 | youngest_mask1;
    youngest_entry.data = merge_bytes(merge_bytes(youngest_entry.data, write0.data, youngest_mask0),
                                      write1.data, youngest_mask1);
    youngest_entry.last_ssn = merge1_youngest ? write1.ssn : write0.ssn;
  end

  // Entry write enables
  sb_index_t                  second_index;
  logic      [SB_ENTRIES-1:0] entry_alloc_first;
  logic      [SB_ENTRIES-1:0] entry_alloc_second;
  logic      [SB_ENTRIES-1:0] entry_merge;
  logic      [SB_ENTRIES-1:0] entry_drain;

  assign second_index = tail_q + sb_index_t'(1);

  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      entry_alloc_first[i] = alloc_first && tail_q == sb_index_t'(i);
      entry_alloc_second[i] = alloc_second && second_index == sb_index_t'(i);
      entry_merge[i] = (merge0 || merge1_youngest) && youngest_index == sb_index_t'(i);
      entry_drain[i]        = (drain0_fire && head_q == sb_index_t'(i)) ||
                              (drain1_fire && next_index == sb_index_t'(i));
    end
  end

  // Entry payload, not reset
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      if (entry_alloc_first[i]) begin
        entry_q[i] <= first_entry;
      end else if (entry_alloc_second[i]) begin
        entry_q[i] <= second_entry;
      end else if (entry_merge[i]) begin
        entry_q[i] <= youngest_entry;
      end
    end
  end

  // Queue control
  sb_count_t alloc_count;
  sb_count_t drain_count;
  sb_count_t count_next;

  assign alloc_count = sb_count_t'(alloc0) + sb_count_t'(alloc1);
  assign drain_count = sb_count_t'(drain0_fire) + sb_count_t'(drain1_fire);
  assign count_next  = count_q + alloc_count - drain_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
    end else begin
      for (int i = 0; i < SB_ENTRIES; i++) begin
        if (entry_alloc_first[i] || entry_alloc_second[i]) begin
          entry_valid_q[i] <= 1'b1;
        end else if (entry_drain[i]) begin
          entry_valid_q[i] <= 1'b0;
        end
      end
      if (drain0_fire) begin
        head_q <= head_q + sb_index_t'(drain_count);
      end
      if (alloc_first) begin
        tail_q <= tail_q + sb_index_t'(alloc_count);
      end
      if (alloc_first || drain0_fire) begin
        count_q <= count_next;
      end
    end
  end

  // Youngest entry tracking
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      youngest_open_q <= 1'b0;
    end else if (alloc_first) begin
      youngest_open_q <= 1'b1;
    end else if (cmt_sb_fence || youngest_leaving) begin
      youngest_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_first) begin
      youngest_granule_q <= alloc1 ? write1.granule : write0.granule;
    end
  end

  // Search, youngest byte wins
  logic                [SB_ENTRIES-1:0] search_match;
  logic                [SB_ENTRIES-1:0] entry_wrapped;
  obl_sb_search_resp_t                  search_result;

  always_comb begin
    for (int i = 0; i < SB_ENTRIES; i++) begin
      search_match[i]  = entry_valid_q[i] && entry_q[i].granule == ver_sb_search_c5.granule;
      entry_wrapped[i] = sb_index_t'(i) < head_q;
    end
  end

  // Entries below the head pointer have wrapped around and are younger than
  // every entry at or above it, so they are searched first.
  logic [GRANULE_BYTES-1:0][SB_ENTRIES-1:0] byte_holds;
  logic [GRANULE_BYTES-1:0][SB_ENTRIES-1:0] byte_pick;

  always_comb begin
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      for (int i = 0; i < SB_ENTRIES; i++) begin
        byte_holds[b][i] = search_match[i] && entry_q[i].mask[b];
      end
      if ((byte_holds[b] & entry_wrapped) != '0) begin
        byte_pick[b] = highest_one(byte_holds[b] & entry_wrapped);
      end else begin
        byte_pick[b] = highest_one(byte_holds[b] & ~entry_wrapped);
      end
    end
  end

  always_comb begin
    search_result = '0;
    for (int b = 0; b < GRANULE_BYTES; b++) begin
      search_result.mask[b] = byte_holds[b] != '0;
      for (int i = 0; i < SB_ENTRIES; i++) begin
        if (byte_pick[b][i]) begin
          search_result.data[8*b+:8] = search_result.data[8*b+:8] | entry_q[i].data[8*b+:8];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_ver_search_c6 <= '0;
    end else if (ver_sb_search_c5.valid) begin
      sb_ver_search_c6 <= search_result;
    end
  end

  // Status
  assign sb_empty          = count_q == '0;
  assign sb_cmt_free_count = FULL_COUNT - count_q;
  assign sb_csr_full       = count_q == FULL_COUNT;
  assign sb_drained_ssn    = sb_empty ? ssn_commit_ssn : entry_q[head_q].first_ssn - obl_ssn_t'(1);

endmodule
