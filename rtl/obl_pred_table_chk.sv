// Predictor table assertions: RAM port sharing, copy coherence and the training queue

module obl_pred_table_chk
  import obl_pkg::*;
  import obl_bypass_pred_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                                    sweep,
    input logic            [      PRED_COPIES-1:0] lookup_valid_rn0,
    input logic            [COMMIT_LOAD_LANES-1:0] train_valid,
    input logic                                    train_priority,
    input logic                                    queue_dropped,
    input obl_pred_count_t                         queue_count,

    // Internal state
    input logic                                  pop,
    input logic                                  head_valid,
    input logic                                  read_go,
    input logic                                  read_pending_q,
    input logic                                  write_go,
    input logic                                  write_valid_q,
    input logic                                  read_steal,
    input logic                                  steal,
    input logic                [PRED_COPIES-1:0] lost_rn0,
    input logic                [PRED_COPIES-1:0] forward_rn0,
    input obl_pred_set_index_t [PRED_COPIES-1:0] lookup_set_rn0,
    input obl_pred_set_index_t                   write_set_q,
    input obl_pred_row_t                         write_row_q,
    // The victim pointer of the row is not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_pred_row_t                         read_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input obl_pred_update_t                      update,
    input logic                [PRED_COPIES-1:0] ram_enable,
    input logic                [PRED_COPIES-1:0] ram_write,
    input obl_pred_set_index_t [PRED_COPIES-1:0] ram_set,
    input obl_pred_row_t       [PRED_COPIES-1:0] ram_rdata,
    input obl_pred_tag_t       [PRED_COPIES-1:0] lookup_tag_q
);

  localparam obl_pred_count_t DEPTH = obl_pred_count_t'(PRED_TRAIN_QUEUE);

  logic            [PRED_COPIES-1:0] lookup_q;
  logic            [PRED_COPIES-1:0] single_match;
  logic            [PRED_COPIES-1:0] same_set;
  obl_pred_count_t                   pushes;

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= lookup_valid_rn0;
    end
  end

  always_comb begin
    for (int c = 0; c < PRED_COPIES; c++) begin
      logic [PRED_WAYS-1:0] match;
      for (int w = 0; w < PRED_WAYS; w++) begin
        match[w] = ram_rdata[c].way[w].valid && ram_rdata[c].way[w].tag == lookup_tag_q[c];
      end
      single_match[c] = $onehot0(match);
      same_set[c]     = ram_set[c] == ram_set[0];
    end
    pushes = obl_pred_count_t'(train_valid[0]) + obl_pred_count_t'(train_valid[1]);
  end

  // RAM copies
  a_copies_written_together :
  assert property (ram_write == '0 || (ram_write == '1 && ram_enable == '1 && same_set == '1));

  // A lookup either reads its own set or is reported lost, and only training
  // that has waited its full time displaces one.
  for (genvar c = 0; c < PRED_COPIES; c++) begin : g_lookup
    a_lookup_own_set :
    assert property (lookup_valid_rn0[c] && !lost_rn0[c] |-> ram_set[c] == lookup_set_rn0[c]);

    a_write_served_or_lost :
    assert property (lookup_valid_rn0[c] && ram_write[c] |-> forward_rn0[c] || lost_rn0[c]);

    a_forward_same_set :
    assert property (forward_rn0[c] |-> write_go && lookup_set_rn0[c] == write_set_q);
  end

  a_lost_only_after_wait :
  assert property (lost_rn0 != '0 |-> steal && (write_go || read_steal));

  a_lost_only_looked_up :
  assert property ((lost_rn0 & ~lookup_valid_rn0) == '0);

  // Training rules seen on the row: no entry is dropped, a distance only
  // shrinks, and a delay-only entry stays delay-only.
  for (genvar w = 0; w < PRED_WAYS; w++) begin : g_rules
    logic kept;
    assign kept = read_pending_q && update.changed && read_row.way[w].valid &&
                  update.row.way[w].tag == read_row.way[w].tag;

    a_entry_not_dropped :
    assert property (read_pending_q && read_row.way[w].valid |-> update.row.way[w].valid);

    a_distance_only_shrinks :
    assert property (kept |-> update.row.way[w].distance <= read_row.way[w].distance);

    a_delay_only_stays :
    assert property (kept && read_row.way[w].delay_only |-> update.row.way[w].delay_only);

    a_confidence_steps :
    assert property (kept && update.row.way[w].confidence != read_row.way[w].confidence &&
                     update.row.way[w].confidence != '0 |->
                     update.row.way[w].confidence == read_row.way[w].confidence + 1'b1 &&
                     update.row.way[w].distance == read_row.way[w].distance);
  end

  a_forward_row_stable :
  assert property (write_go |=> $stable(write_row_q));

  a_training_progress :
  assert property (head_valid && !sweep |-> ##[0:PRED_STEAL_WAIT+1] (read_go || write_go || pop));

  a_sweep_alone :
  assert property (sweep |-> lookup_valid_rn0 == '0 && !read_go && !write_go);

  a_lookup_enables_copy :
  assert property ((lookup_valid_rn0 & ~ram_enable) == '0);

  a_tags_unique :
  assert property ((lookup_q & ~single_match) == '0);

  // Read-modify-write
  a_one_in_flight :
  assert property (!(read_pending_q && write_valid_q));

  a_read_from_head :
  assert property (read_go |-> head_valid && !read_pending_q && !write_valid_q);

  a_pop_from_head :
  assert property (pop |-> head_valid);

  a_write_pops :
  assert property (write_go |-> pop);

  // Training queue
  a_count_step :
  assert property (queue_count == $past(
      queue_count
  ) + $past(
      pushes
  ) - $past(
      obl_pred_count_t'(pop)
  ) || $past(
      queue_dropped
  ));

  a_drop_only_when_short :
  assert property (queue_dropped |-> queue_count + pushes > DEPTH);

  a_priority_request_kept :
  assert property (train_priority && train_valid != '0 |=> queue_count != '0);

  c_read_beside_lookup :
  cover property (read_go && lookup_valid_rn0 != '0);

  c_write :
  cover property (write_go);

  c_write_beside_lookup :
  cover property (write_go && forward_rn0 != '0);

  c_lookup_lost :
  cover property (lost_rn0 != '0);

endmodule

bind obl_pred_table obl_pred_table_chk u_pred_table_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .sweep           (sweep),
    .lookup_valid_rn0(lookup_valid_rn0),
    .train_valid     (train_valid),
    .train_priority  (train_priority),
    .queue_dropped   (queue_dropped),
    .queue_count     (queue_count),
    .pop             (pop),
    .head_valid      (head_valid),
    .read_go         (read_go),
    .read_pending_q  (read_pending_q),
    .write_go        (write_go),
    .write_valid_q   (write_valid_q),
    .read_steal      (read_steal),
    .steal           (steal),
    .lost_rn0        (lost_rn0),
    .forward_rn0     (forward_rn0),
    .lookup_set_rn0  (lookup_set_rn0),
    .write_set_q     (write_set_q),
    .write_row_q     (write_row_q),
    .read_row        (read_row),
    .update          (update),
    .ram_enable      (ram_enable),
    .ram_write       (ram_write),
    .ram_set         (ram_set),
    .ram_rdata       (ram_rdata),
    .lookup_tag_q    (lookup_tag_q)
);
