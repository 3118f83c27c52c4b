// One bypass predictor table: three RAM copies and a training queue
//
// Each load slot of a rename group reads its own copy in RN0, and we compare
// the four tags of the set in RN1. Training is a read-modify-write of one set,
// because the RAM has no write mask. The queue head reads its set on a copy no
// lookup needs or beside a lookup of the same set, and a changed row is written
// to all three copies at once. When lookups keep the ports it needs busy for
// PRED_STEAL_WAIT cycles, the training access takes them anyway, and each lookup
// it displaces reports itself lost instead of a result, so rename never waits.

module obl_pred_table
  import obl_pkg::*;
  import obl_bypass_pred_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        sweep,
    input  obl_pred_set_index_t                         sweep_set,
    input  logic                [      PRED_COPIES-1:0] lookup_valid_rn0,
    input  obl_pred_set_index_t [      PRED_COPIES-1:0] lookup_set_rn0,
    input  obl_pred_tag_t       [      PRED_COPIES-1:0] lookup_tag_rn0,
    output logic                [      PRED_COPIES-1:0] lookup_hit_rn1,
    output obl_dist_t           [      PRED_COPIES-1:0] lookup_distance_rn1,
    output obl_conf_t           [      PRED_COPIES-1:0] lookup_confidence_rn1,
    output logic                [      PRED_COPIES-1:0] lookup_lost_rn1,
    input  logic                [COMMIT_LOAD_LANES-1:0] train_valid,
    input  obl_pred_train_t     [COMMIT_LOAD_LANES-1:0] train_request,
    input  logic                                        train_priority,
    output logic                                        queue_empty,
    output obl_pred_count_t                             queue_count,
    output logic                                        queue_dropped
);

  // Queue
  logic                                  pop;
  logic                                  head_valid;
  obl_pred_train_t                       head_entry;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read, update and write of the head
  logic                                  read_wanted;
  logic                                  read_free;
  obl_pred_copy_t                        read_free_copy;
  logic                                  read_share;
  obl_pred_copy_t                        read_share_copy;
  logic                                  read_go;
  logic                                  read_steal;
  obl_pred_copy_t                        read_copy;
  logic                                  read_pending_q;
  obl_pred_copy_t                        read_copy_q;
  obl_pred_row_t                         read_row;
  obl_pred_update_t                      update;
  logic                                  write_wanted;
  logic                [PRED_COPIES-1:0] write_conflict;
  logic                                  write_go;
  logic                                  write_valid_q;
  obl_pred_set_index_t                   write_set_q;
  obl_pred_row_t                         write_row_q;
  obl_pred_wait_t                        wait_q;
  logic                                  steal;

  // RAM ports
  logic                [PRED_COPIES-1:0] ram_enable;
  logic                [PRED_COPIES-1:0] ram_write;
  obl_pred_set_index_t [PRED_COPIES-1:0] ram_set;
  obl_pred_row_t                         ram_wdata;
  obl_pred_row_t       [PRED_COPIES-1:0] ram_rdata;

  // Lookups
  logic                [PRED_COPIES-1:0] lost_rn0;
  logic                [PRED_COPIES-1:0] forward_rn0;
  logic                [PRED_COPIES-1:0] lost_q;
  logic                [PRED_COPIES-1:0] forward_q;
  obl_pred_tag_t       [PRED_COPIES-1:0] lookup_tag_q;
  obl_pred_row_t       [PRED_COPIES-1:0] lookup_row_rn1;

  obl_pred_train_queue u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid   (train_valid),
      .push_entry   (train_request),
      .push_priority(train_priority),
      .pop          (pop),
      .head_valid   (head_valid),
      .head_entry   (head_entry),
      .count        (queue_count),
      .full         (queue_full),
      .dropped      (queue_dropped)
  );

  assign queue_empty = !head_valid;

  // Head read: a free copy, else a lookup of the same set, else a forced copy
  assign read_wanted = !sweep && head_valid && !read_pending_q && !write_valid_q;

  always_comb begin
    read_free       = 1'b0;
    read_free_copy  = '0;
    read_share      = 1'b0;
    read_share_copy = '0;
    for (int c = PRED_COPIES - 1; c >= 0; c--) begin
      if (!lookup_valid_rn0[c]) begin
        read_free      = 1'b1;
        read_free_copy = obl_pred_copy_t'(c);
      end
      if (lookup_valid_rn0[c] && lookup_set_rn0[c] == head_entry.set) begin
        read_share      = 1'b1;
        read_share_copy = obl_pred_copy_t'(c);
      end
    end
  end

  assign read_go    = read_wanted && (read_free || read_share || steal);
  assign read_steal = read_go && !read_free && !read_share;

  always_comb begin
    if (read_free) begin
      read_copy = read_free_copy;
    end else if (read_share) begin
      read_copy = read_share_copy;
    end else begin
      read_copy = obl_pred_copy_t'(PRED_COPIES - 1);
    end
  end

  // Write: every copy at once, beside lookups of the same set only unless forced
  assign write_wanted = !sweep && write_valid_q;

  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      write_conflict[c] = lookup_valid_rn0[c] && lookup_set_rn0[c] != write_set_q;
    end
  end

  assign write_go = write_wanted && (write_conflict == '0 || steal);

  // Lookups displaced by training or served by the write
  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      lost_rn0[c] = (write_go && write_conflict[c]) ||
                    (read_steal && read_copy == obl_pred_copy_t'(c));
      forward_rn0[c] = write_go && lookup_valid_rn0[c] && !write_conflict[c];
    end
  end

  // Blocked cycles of the training access
  assign steal = wait_q == obl_pred_wait_t'(PRED_STEAL_WAIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (read_go || write_go || !(read_wanted || write_wanted)) begin
      wait_q <= '0;
    end else if (!steal) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // RAM ports
  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      ram_enable[c] = sweep || write_go || lookup_valid_rn0[c] ||
                      (read_go && read_copy == obl_pred_copy_t'(c));
      ram_write[c] = sweep || write_go;
      if (sweep) begin
        ram_set[c] = sweep_set;
      end else if (write_go) begin
        ram_set[c] = write_set_q;
      end else if (read_go && read_copy == obl_pred_copy_t'(c)) begin
        ram_set[c] = head_entry.set;
      end else begin
        ram_set[c] = lookup_set_rn0[c];
      end
    end
    ram_wdata = sweep ? '0 : write_row_q;
  end

  for (genvar c = 0; c < PRED_COPIES; c++) begin : g_copy
    obl_ram_sp #(
        .DEPTH(PRED_SETS),
        .WIDTH(PRED_ROW_W)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_enable[c]),
        .we_i   (ram_write[c]),
        .addr_i (ram_set[c]),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata[c])
    );
  end

  // Head update
  assign read_row = ram_rdata[read_copy_q];
  assign update   = obl_pred_train_row(read_row, head_entry);
  assign pop      = (read_pending_q && !update.changed) || write_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_copy_q    <= '0;
    end else begin
      read_pending_q <= read_go;
      if (read_go) begin
        read_copy_q <= read_copy;
      end
    end
  end

  // The row stays put in the cycle after its write, because no read can start in
  // a write cycle, and a lookup served by the write takes it from here.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_set_q   <= '0;
      write_row_q   <= '0;
    end else begin
      if (read_pending_q && update.changed) begin
        write_valid_q <= 1'b1;
        write_set_q   <= head_entry.set;
        write_row_q   <= update.row;
      end else if (write_go) begin
        write_valid_q <= 1'b0;
      end
    end
  end

  // Lookup tag compare
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_tag_q <= '0;
      lost_q       <= '0;
      forward_q    <= '0;
    end else begin
      lost_q    <= lost_rn0;
      forward_q <= forward_rn0;
      for (int c = 0; c < PRED_COPIES; c++) begin
        if (lookup_valid_rn0[c]) begin
          lookup_tag_q[c] <= lookup_tag_rn0[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      lookup_row_rn1[c]        = forward_q[c] ? write_row_q : ram_rdata[c];
      lookup_lost_rn1[c]       = lost_q[c];
      lookup_hit_rn1[c]        = 1'b0;
      lookup_distance_rn1[c]   = '0;
      lookup_confidence_rn1[c] = '0;
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (lookup_row_rn1[c].way[w].valid && lookup_row_rn1[c].way[w].tag == lookup_tag_q[c]) begin
          lookup_hit_rn1[c] = 1'b1;
        end
      end
      // Tags are unique within a set, so the matching ways are OR-ed.
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (lookup_row_rn1[c].way[w].valid && lookup_row_rn1[c].way[w].tag == lookup_tag_q[c]) begin
          lookup_distance_rn1[c] |= lookup_row_rn1[c].way[w].distance;
          if (!lookup_row_rn1[c].way[w].delay_only) begin
            lookup_confidence_rn1[c] |= lookup_row_rn1[c].way[w].confidence;
          end
        end
      end
    end
  end

endmodule
