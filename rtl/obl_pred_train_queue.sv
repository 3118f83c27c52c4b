// Training queue of one predictor table
//
// Up to two requests arrive per cycle in program order and are kept while room
// lasts, counted at the start of the cycle. The head stays in the queue until
// its table update is done. In a flush cycle the youngest request must not be
// lost, so it is kept ahead of an older one and, with no room at all, takes the
// place of the youngest queued request.

module obl_pred_train_queue
  import obl_pkg::*;
  import obl_bypass_pred_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic            [COMMIT_LOAD_LANES-1:0] push_valid,
    input  obl_pred_train_t [COMMIT_LOAD_LANES-1:0] push_entry,
    input  logic                                    push_priority,
    input  logic                                    pop,
    output logic                                    head_valid,
    output obl_pred_train_t                         head_entry,
    output obl_pred_count_t                         count,
    output logic                                    full,
    output logic                                    dropped
);

  localparam int unsigned INDEX_W = $clog2(PRED_TRAIN_QUEUE);
  localparam obl_pred_count_t DEPTH = obl_pred_count_t'(PRED_TRAIN_QUEUE);

  typedef logic [INDEX_W-1:0] queue_index_t;

  // The pointers wrap by overflow.
  if (PRED_TRAIN_QUEUE != 2 ** INDEX_W) begin : g_depth_error
    $error("obl_pred_train_queue: PRED_TRAIN_QUEUE must be a power of two");
  end

  obl_pred_train_t [PRED_TRAIN_QUEUE-1:0] entry_q;
  queue_index_t                           head_q;
  queue_index_t                           tail_q;
  obl_pred_count_t                        count_q;

  logic                                   older_valid;
  logic                                   younger_valid;
  obl_pred_train_t                        older_entry;
  obl_pred_train_t                        younger_entry;
  obl_pred_count_t                        room;
  logic                                   append_first;
  logic                                   append_second;
  logic                                   replace;
  obl_pred_train_t                        first_entry;
  obl_pred_train_t                        second_entry;
  queue_index_t                           second_index;
  queue_index_t                           last_index;
  obl_pred_count_t                        appended;

  // Requests in program order
  always_comb begin
    older_valid   = push_valid[0] && push_valid[1];
    older_entry   = push_entry[0];
    younger_valid = push_valid[0] || push_valid[1];
    younger_entry = push_valid[1] ? push_entry[1] : push_entry[0];
  end

  // Room and placement
  always_comb begin
    room          = DEPTH - count_q;
    append_first  = 1'b0;
    append_second = 1'b0;
    replace       = 1'b0;
    first_entry   = older_valid ? older_entry : younger_entry;
    second_entry  = younger_entry;

    if (older_valid) begin
      if (room >= obl_pred_count_t'(2)) begin
        append_first  = 1'b1;
        append_second = 1'b1;
      end else if (push_priority && room == obl_pred_count_t'(1)) begin
        append_first = 1'b1;
        first_entry  = younger_entry;
      end else if (push_priority) begin
        replace = 1'b1;
      end else begin
        append_first = room != '0;
      end
    end else if (younger_valid) begin
      if (room != '0) begin
        append_first = 1'b1;
      end else if (push_priority) begin
        replace = 1'b1;
      end
    end

    appended = obl_pred_count_t'(append_first) + obl_pred_count_t'(append_second);
    dropped  = (older_valid || younger_valid) &&
               (obl_pred_count_t'(older_valid) + obl_pred_count_t'(younger_valid) != appended);
  end

  assign second_index = tail_q + 1'b1;
  assign last_index   = tail_q - 1'b1;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (append_first || pop) begin
        tail_q  <= tail_q + queue_index_t'(appended);
        count_q <= count_q + appended - obl_pred_count_t'(pop);
      end
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      if (append_first) begin
        entry_q[tail_q] <= first_entry;
      end
      if (append_second) begin
        entry_q[second_index] <= second_entry;
      end
      if (replace) begin
        entry_q[last_index] <= younger_entry;
      end
    end
  end

  assign head_valid = count_q != '0;
  assign head_entry = entry_q[head_q];
  assign count      = count_q;
  assign full       = count_q == DEPTH;

endmodule
