// Bypass predictor row format, index and tag hashes, and the training update

package obl_bypass_pred_pkg;
  import obl_pkg::*;

  localparam int unsigned PRED_ENTRIES = 2048;
  localparam int unsigned PRED_WAYS = 4;
  localparam int unsigned PRED_SETS = PRED_ENTRIES / PRED_WAYS;
  localparam int unsigned PRED_SET_W = $clog2(PRED_SETS);
  localparam int unsigned PRED_TAG_W = 12;
  localparam int unsigned PRED_TRAIN_QUEUE = 8;
  localparam int unsigned PRED_COPIES = RENAME_LOADS;
  localparam int unsigned PRED_WAY_W = $clog2(PRED_WAYS);
  localparam int unsigned PRED_COPY_W = $clog2(PRED_COPIES);
  localparam int unsigned PRED_QUEUE_COUNT_W = $clog2(PRED_TRAIN_QUEUE + 1);
  localparam int unsigned PRED_STEAL_WAIT = 4;
  localparam int unsigned PRED_WAIT_W = $clog2(PRED_STEAL_WAIT + 1);

  // PC fields: PC[10:2] selects the set, PC[21:11] and PC[1] form the tag.
  localparam int unsigned PRED_PC_SET_LSB = 2;
  localparam int unsigned PRED_PC_TAG_LSB = PRED_PC_SET_LSB + PRED_SET_W;
  localparam int unsigned PRED_PC_HALF_BIT = 1;

  localparam obl_conf_t PRED_CONF_MAX = '1;

  typedef logic [PRED_SET_W-1:0] obl_pred_set_index_t;
  typedef logic [PRED_TAG_W-1:0] obl_pred_tag_t;
  typedef logic [PRED_WAY_W-1:0] obl_pred_way_index_t;
  typedef logic [PRED_COPY_W-1:0] obl_pred_copy_t;
  typedef logic [PRED_QUEUE_COUNT_W-1:0] obl_pred_count_t;
  typedef logic [PRED_WAIT_W-1:0] obl_pred_wait_t;

  // An entry that has bypassed wrongly keeps predicting its store but only
  // delays from then on (delay_only). The four bits fit in the padding of the
  // three 32-bit macro columns of a row, so they cost no RAM.
  typedef struct packed {
    logic          valid;
    obl_pred_tag_t tag;
    obl_dist_t     distance;
    obl_conf_t     confidence;
    logic          delay_only;
  } obl_pred_way_t;

  // One RAM word holds a whole set and its round-robin victim pointer.
  typedef struct packed {
    obl_pred_way_index_t           victim;
    obl_pred_way_t [PRED_WAYS-1:0] way;
  } obl_pred_row_t;

  localparam int unsigned PRED_ROW_W = $bits(obl_pred_row_t);

  // Training request after hashing, one per table
  typedef struct packed {
    obl_pred_set_index_t set;
    obl_pred_tag_t       tag;
    logic                dependence;
    obl_dist_t           distance;
    logic                wrong_bypass;
  } obl_pred_train_t;

  typedef struct packed {
    logic          changed;
    obl_pred_row_t row;
  } obl_pred_update_t;

  // Index and tag hashes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic obl_pred_set_index_t obl_pred_pc_set(obl_vaddr_t pc);
    return pc[PRED_PC_SET_LSB+:PRED_SET_W];
  endfunction

  function automatic obl_pred_tag_t obl_pred_pc_tag(obl_vaddr_t pc);
    return {pc[PRED_PC_TAG_LSB+:PRED_TAG_W-1], pc[PRED_PC_HALF_BIT]};
  endfunction

  function automatic obl_pred_set_index_t obl_pred_history_set(obl_history_t history);
    return PRED_SET_W'(history) ^ PRED_SET_W'(history >> PRED_SET_W);
  endfunction

  function automatic obl_pred_tag_t obl_pred_history_tag(obl_history_t history);
    return PRED_TAG_W'(history >> (HISTORY_W - PRED_TAG_W));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Training update of one set, whose index the caller has already used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic obl_pred_update_t obl_pred_train_row(obl_pred_row_t row,
                                                          obl_pred_train_t request);
    /* verilator lint_on UNUSEDSIGNAL */
    obl_pred_update_t    update;
    logic                hit;
    logic                free;
    obl_pred_way_index_t hit_way;
    obl_pred_way_index_t free_way;
    obl_pred_way_index_t fill_way;

    hit      = 1'b0;
    free     = 1'b0;
    hit_way  = '0;
    free_way = '0;
    for (int w = PRED_WAYS - 1; w >= 0; w--) begin
      if (row.way[w].valid && row.way[w].tag == request.tag) begin
        hit     = 1'b1;
        hit_way = obl_pred_way_index_t'(w);
      end
      if (!row.way[w].valid) begin
        free     = 1'b1;
        free_way = obl_pred_way_index_t'(w);
      end
    end

    fill_way       = free ? free_way : row.victim;

    update.changed = 1'b0;
    update.row     = row;

    if (!hit) begin
      if (request.dependence) begin
        update.changed                      = 1'b1;
        update.row.way[fill_way].valid      = 1'b1;
        update.row.way[fill_way].tag        = request.tag;
        update.row.way[fill_way].distance   = request.distance;
        update.row.way[fill_way].confidence = '0;
        update.row.way[fill_way].delay_only = 1'b0;
        if (!free) begin
          update.row.victim = row.victim + 1'b1;
        end
      end
    end else if (request.dependence && request.distance < row.way[hit_way].distance) begin
      // A nearer store moves the entry there and starts its count again.
      update.changed                     = 1'b1;
      update.row.way[hit_way].distance   = request.distance;
      update.row.way[hit_way].confidence = '0;
      update.row.way[hit_way].delay_only = row.way[hit_way].delay_only || request.wrong_bypass;
    end else if (request.wrong_bypass) begin
      update.changed = row.way[hit_way].confidence != '0 || !row.way[hit_way].delay_only;
      update.row.way[hit_way].confidence = '0;
      update.row.way[hit_way].delay_only = 1'b1;
    end else if (request.dependence && request.distance != row.way[hit_way].distance) begin
      // A farther store keeps the nearer distance and only restarts the count.
      update.changed                     = row.way[hit_way].confidence != '0;
      update.row.way[hit_way].confidence = '0;
    end else if (request.dependence && row.way[hit_way].confidence != PRED_CONF_MAX) begin
      update.changed                     = 1'b1;
      update.row.way[hit_way].confidence = row.way[hit_way].confidence + 1'b1;
    end

    return update;
  endfunction

endpackage
