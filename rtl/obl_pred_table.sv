// One bypass predictor table: three RAM copies and a training queue
//
// Each load slot of a rename group reads its own copy in RN0, and we compare
// the four tags of the set in RN1. Training is a read-modify-write, because the
// RAM has no write mask: the queue head reads its set on any copy that no
// lookup uses, the next cycle computes the new row, and the row is written to
// all three copies in a cycle with no lookup. One request is in flight at a
// time, so a read always sees every earlier write.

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
    input  logic                [COMMIT_LOAD_LANES-1:0] train_valid,
    input  obl_pred_train_t     [COMMIT_LOAD_LANES-1:0] train_request,
    input  logic                                        train_priority,
    output logic                                        queue_full,
    output logic                                        queue_empty,
    output obl_pred_count_t                             queue_count,
    output logic                                        queue_dropped
);

  // Queue
  logic                                  pop;
  logic                                  head_valid;
  obl_pred_train_t                       head_entry;

  // Read, update and write of the head
  logic                                  read_ready;
  logic                                  read_go;
  obl_pred_copy_t                        read_copy;
  logic                                  read_pending_q;
  obl_pred_copy_t                        read_copy_q;
  obl_pred_row_t                         read_row;
  obl_pred_update_t                      update;
  logic                                  write_go;
  logic                                  write_valid_q;
  obl_pred_set_index_t                   write_set_q;
  obl_pred_row_t                         write_row_q;

  // RAM ports
  logic                [PRED_COPIES-1:0] ram_enable;
  logic                [PRED_COPIES-1:0] ram_write;
  obl_pred_set_index_t [PRED_COPIES-1:0] ram_set;
  obl_pred_row_t                         ram_wdata;
  obl_pred_row_t       [PRED_COPIES-1:0] ram_rdata;

  // Lookup tags for RN1
  obl_pred_tag_t       [PRED_COPIES-1:0] lookup_tag_q;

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

  // Copy arbitration
  always_comb begin
    read_copy = '0;
    for (int c = PRED_COPIES - 1; c >= 0; c--) begin
      if (!lookup_valid_rn0[c]) begin
        read_copy = obl_pred_copy_t'(c);
      end
    end
  end

  assign write_go   = !sweep && write_valid_q && lookup_valid_rn0 == '0;
  assign read_ready = !sweep && head_valid && !read_pending_q && !write_valid_q;
  assign read_go    = read_ready && lookup_valid_rn0 != '1;

  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      ram_enable[c] = sweep || write_go || lookup_valid_rn0[c] ||
                      (read_go && read_copy == obl_pred_copy_t'(c));
      ram_write[c] = sweep || write_go;
      if (sweep) begin
        ram_set[c] = sweep_set;
      end else if (write_go) begin
        ram_set[c] = write_set_q;
      end else if (lookup_valid_rn0[c]) begin
        ram_set[c] = lookup_set_rn0[c];
      end else begin
        ram_set[c] = head_entry.set;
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
    end else begin
      for (int c = 0; c < PRED_COPIES; c++) begin
        if (lookup_valid_rn0[c]) begin
          lookup_tag_q[c] <= lookup_tag_rn0[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      lookup_hit_rn1[c]        = 1'b0;
      lookup_distance_rn1[c]   = '0;
      lookup_confidence_rn1[c] = '0;
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (ram_rdata[c].way[w].valid && ram_rdata[c].way[w].tag == lookup_tag_q[c]) begin
          lookup_hit_rn1[c] = 1'b1;
        end
      end
      // Tags are unique within a set, so the matching ways are OR-ed.
      for (int w = 0; w < PRED_WAYS; w++) begin
        if (ram_rdata[c].way[w].valid && ram_rdata[c].way[w].tag == lookup_tag_q[c]) begin
          lookup_distance_rn1[c] |= ram_rdata[c].way[w].distance;
          lookup_confidence_rn1[c] |= ram_rdata[c].way[w].confidence;
        end
      end
    end
  end

endmodule
