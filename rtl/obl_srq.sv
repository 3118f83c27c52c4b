// Store register queue

module obl_srq
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned SRQ_ENTRIES = obl_pkg::SRQ_ENTRIES,
    parameter int unsigned CKPT_COUNT  = obl_pkg::CKPT_COUNT
) (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic           [      RENAME_STORES-1:0]                          alloc_valid,
    input  obl_srq_entry_t [      RENAME_STORES-1:0]                          alloc_entry,
    input  logic           [         CKPT_COUNT-1:0]                          ckpt_save,
    input  logic           [         CKPT_COUNT-1:0][             SLOT_W-1:0] ckpt_stores,
    input  logic                                                              restore,
    input  logic           [ $clog2(CKPT_COUNT)-1:0]                          restore_ckpt,
    input  logic                                                              flush,
    input  logic           [                    1:0]                          retire_count,
    input  logic           [       RENAME_LOADS-1:0][$clog2(SRQ_ENTRIES)-1:0] read_index,
    output obl_srq_entry_t [       RENAME_LOADS-1:0]                          read_entry,
    output logic           [$clog2(SRQ_ENTRIES)-1:0]                          tail
);

  localparam int unsigned SRQ_POINTER_W = $clog2(SRQ_ENTRIES);

  typedef logic [SRQ_POINTER_W-1:0] obl_srq_pointer_t;

  obl_srq_entry_t   [  SRQ_ENTRIES-1:0] entry_q;
  obl_srq_pointer_t                     tail_q;
  obl_srq_pointer_t                     tail_d;
  logic                                 tail_en;
  obl_srq_pointer_t                     head_q;
  obl_srq_pointer_t                     head_d;
  logic                                 head_en;
  obl_srq_pointer_t [   CKPT_COUNT-1:0] ckpt_tail_q;
  obl_srq_pointer_t [   CKPT_COUNT-1:0] ckpt_tail_d;
  obl_srq_pointer_t [RENAME_STORES-1:0] write_index;
  logic             [       SLOT_W-1:0] alloc_count;

  // Index plus a small count, wrapping at SRQ_ENTRIES
  function automatic obl_srq_pointer_t srq_advance(obl_srq_pointer_t index,
                                                   logic [SLOT_W-1:0] count);
    logic [SRQ_POINTER_W:0] sum;
    sum = {1'b0, index} + (SRQ_POINTER_W + 1)'(count);
    if (sum >= (SRQ_POINTER_W + 1)'(SRQ_ENTRIES)) begin
      sum = sum - (SRQ_POINTER_W + 1)'(SRQ_ENTRIES);
    end
    return sum[SRQ_POINTER_W-1:0];
  endfunction

  // Allocation at the tail
  always_comb begin
    alloc_count = '0;
    for (int s = 0; s < RENAME_STORES; s++) begin
      write_index[s] = srq_advance(tail_q, SLOT_W'(s));
      alloc_count += SLOT_W'(alloc_valid[s]);
    end
  end

  for (genvar i = 0; i < SRQ_ENTRIES; i++) begin : g_entry
    logic           write_en;
    obl_srq_entry_t write_data;

    always_comb begin
      write_en   = 1'b0;
      write_data = alloc_entry[0];
      for (int s = 0; s < RENAME_STORES; s++) begin
        if (alloc_valid[s] && write_index[s] == SRQ_POINTER_W'(i)) begin
          write_en   = 1'b1;
          write_data = alloc_entry[s];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[i] <= '0;
      end else if (write_en) begin
        entry_q[i] <= write_data;
      end
    end
  end

  // Head follows retiring stores
  assign head_en = retire_count != '0;
  assign head_d  = srq_advance(head_q, SLOT_W'(retire_count));

  // Tail: flush, squash restore, or allocation
  assign tail_en = flush || restore || alloc_count != '0;

  always_comb begin
    if (flush) begin
      tail_d = head_d;
    end else if (restore) begin
      tail_d = ckpt_tail_q[restore_ckpt];
    end else begin
      tail_d = srq_advance(tail_q, alloc_count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
    end else if (head_en) begin
      head_q <= head_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (tail_en) begin
      tail_q <= tail_d;
    end
  end

  // Tail checkpoints
  for (genvar c = 0; c < CKPT_COUNT; c++) begin : g_ckpt
    assign ckpt_tail_d[c] = srq_advance(tail_q, ckpt_stores[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ckpt_tail_q[c] <= '0;
      end else if (ckpt_save[c]) begin
        ckpt_tail_q[c] <= ckpt_tail_d[c];
      end
    end
  end

  // Read ports. An AND-OR over the decoded index maps to far fewer cells than
  // a mux tree per bit.
  always_comb begin
    read_entry = '0;
    for (int r = 0; r < RENAME_LOADS; r++) begin
      for (int i = 0; i < SRQ_ENTRIES; i++) begin
        read_entry[r] |= read_index[r] == SRQ_POINTER_W'(i) ? entry_q[i] : '0;
      end
    end
  end

  assign tail = tail_q;

endmodule
