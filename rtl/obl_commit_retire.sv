// Commit C7 store gate and C8 retire, flush selection, counts and training
//
// C8 retires its group up to the oldest op that requests a flush and raises
// the flush from that op. The requests come from the ROB, from the lanes
// (alignment, translation) and from the verify verdicts captured at C7. A C7
// store is only written when nothing at or before it in C7 requests a flush,
// C8 does not flush, and no interrupt is taken between C7 and C8. The two
// halves of a split access sit on two lanes with one position, and count as
// one op. A split load brings its own compare result instead of a verdict.

module obl_commit_retire
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic ver_cmt_hold,
    input logic core_lsu_irq,

    // C7
    input logic              [      COMMIT_WIDTH-1:0] slot_valid_c7,
    input obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_c7,
    input logic              [ COMMIT_LOAD_LANES-1:0] load_valid_c7,
    input obl_cmt_load_c5_t  [ COMMIT_LOAD_LANES-1:0] load_c7,
    input obl_verdict_t      [ COMMIT_LOAD_LANES-1:0] verdict_c7,
    input logic              [COMMIT_STORE_LANES-1:0] store_valid_c7,
    input obl_cmt_store_c5_t [COMMIT_STORE_LANES-1:0] store_c7,

    // C8
    input logic                 [      COMMIT_WIDTH-1:0] slot_valid_c8,
    input obl_cmt_slot_t        [      COMMIT_WIDTH-1:0] slot_c8,
    input obl_rob_id_t                                   group_rob_c8,
    input logic                 [ COMMIT_LOAD_LANES-1:0] load_valid_c8,
    input obl_cmt_load_c5_t     [ COMMIT_LOAD_LANES-1:0] load_c8,
    input obl_verdict_t         [ COMMIT_LOAD_LANES-1:0] verdict_c8,
    input obl_cmt_train_t       [ COMMIT_LOAD_LANES-1:0] train_c8,
    input obl_cmt_first_fault_t                          first_fault_c8,
    input logic                 [COMMIT_STORE_LANES-1:0] store_valid_c8,
    input obl_cmt_store_c8_t    [COMMIT_STORE_LANES-1:0] store_c8,
    input logic                                          irq_c8,

    output obl_flush_t                              flush_c8,
    output obl_retire_t                             retire_c8,
    output obl_train_req_t [ COMMIT_LOAD_LANES-1:0] train_request_c8,
    output logic           [                   1:0] store_retire_c8,
    output logic           [                   1:0] load_retire_c8,
    output logic                                    sb_fence_c8,
    output logic                                    serial_fence_retire_c8,
    output logic                                    irq_take_c7,
    output logic           [COMMIT_STORE_LANES-1:0] store_write_c7,
    output logic                                    fence_in_c8
);

  logic      [ COMMIT_LOAD_LANES-1:0] verdict_flush_c7;
  obl_slot_t [COMMIT_STORE_LANES-1:0] store_pos_c7;
  logic      [COMMIT_STORE_LANES-1:0] store_fault_c7;
  logic      [ COMMIT_LOAD_LANES-1:0] verdict_flush_c8;
  obl_slot_t [COMMIT_STORE_LANES-1:0] store_pos_c8;
  logic      [COMMIT_STORE_LANES-1:0] store_fault_c8;
  logic      [      COMMIT_WIDTH-1:0] request_c7;
  logic      [      COMMIT_WIDTH-1:0] request_upto_c7;
  logic      [COMMIT_STORE_LANES-1:0] verdict_block_c7;
  logic      [      COMMIT_WIDTH-1:0] request_c8;
  logic      [      COMMIT_WIDTH-1:0] first_c8;
  logic      [      COMMIT_WIDTH-1:0] retire_mask;
  logic                               flush_raw;
  logic                               flush_now;
  logic      [ COMMIT_LOAD_LANES-1:0] load_first;
  logic      [COMMIT_STORE_LANES-1:0] store_first;

  // C7 flush requests other than the verdicts, which the store gate adds
  // itself
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      verdict_flush_c7[l] = verdict_c7[l].valid && (verdict_c7[l].mismatch || verdict_c7[l].l1_miss);
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_pos_c7[s]   = store_c7[s].pos;
      store_fault_c7[s] = store_c7[s].fault;
    end
    request_c7 = obl_cmt_flush_requests(
      slot_valid_c7,
      slot_c7,
      load_valid_c7,
      load_c7,
      '0,
      store_valid_c7,
      store_pos_c7,
      store_fault_c7
    );
  end

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      seen = seen || request_c7[i];
      request_upto_c7[i] = seen;
    end
  end

  // C8 flush requests
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      verdict_flush_c8[l] = verdict_c8[l].mismatch || verdict_c8[l].l1_miss;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_pos_c8[s]   = store_c8[s].pos;
      store_fault_c8[s] = store_c8[s].fault;
    end
    request_c8 = obl_cmt_flush_requests(
      slot_valid_c8,
      slot_c8,
      load_valid_c8,
      load_c8,
      verdict_flush_c8,
      store_valid_c8,
      store_pos_c8,
      store_fault_c8
    );
  end

  // Oldest request and retire mask
  always_comb begin
    logic seen;
    seen = irq_c8;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      first_c8[i] = request_c8[i] && !seen;
      seen        = seen || request_c8[i];
    end
  end

  assign retire_mask = obl_cmt_retire_mask(slot_valid_c8, request_c8, irq_c8);

  assign flush_raw   = irq_c8 ? slot_valid_c8[0] : |request_c8;
  assign flush_now   = flush_raw && !ver_cmt_hold;

  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_first[l] = load_valid_c8[l] && first_c8[load_c8[l].pos];
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_first[s] = store_valid_c8[s] && first_c8[store_c8[s].pos];
    end
  end

  // Flush record of the oldest request. Its own exception or lane fault is
  // the one in the stage's first fault record, and otherwise a mismatch of
  // either half comes before a miss.
  always_comb begin
    logic      faulted;
    logic      mismatch;
    obl_slot_t first_pos;
    flush_c8  = '0;
    faulted   = 1'b0;
    mismatch  = 1'b0;
    first_pos = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      if (first_c8[i]) begin
        first_pos            = obl_slot_t'(i);
        flush_c8.redirect_pc = slot_c8[i].pc;
        faulted              = slot_c8[i].exc_valid;
      end
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      if (load_first[l]) begin
        faulted  = faulted || load_c8[l].fault;
        mismatch = mismatch || verdict_c8[l].mismatch || load_c8[l].mismatch;
      end
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      if (store_first[s]) faulted = faulted || store_c8[s].fault;
    end
    if (|first_c8) begin
      if (faulted) begin
        flush_c8.cause     = first_fault_c8.cause;
        flush_c8.exc_cause = first_fault_c8.exc_cause;
        flush_c8.exc_tval  = first_fault_c8.tval;
      end else begin
        flush_c8.cause = mismatch ? OBL_FLUSH_MISSPEC : OBL_FLUSH_REEXEC;
      end
    end
    flush_c8.rob_id = group_rob_c8 + ROB_ID_W'(first_pos);
    if (flush_c8.cause != OBL_FLUSH_EXCEPTION) begin
      flush_c8.exc_cause = obl_exc_cause_e'('0);
      flush_c8.exc_tval  = '0;
    end
    if (irq_c8) begin
      flush_c8.cause       = OBL_FLUSH_INTERRUPT;
      flush_c8.rob_id      = group_rob_c8;
      flush_c8.redirect_pc = slot_c8[0].pc;
      flush_c8.exc_cause   = obl_exc_cause_e'('0);
      flush_c8.exc_tval    = '0;
    end
    flush_c8.valid = flush_now;
  end

  // Retire report
  always_comb begin
    retire_c8.valid  = ver_cmt_hold ? '0 : retire_mask;
    retire_c8.rob_id = group_rob_c8;
  end

  // Retire counts and fences
  always_comb begin
    store_retire_c8        = '0;
    load_retire_c8         = '0;
    sb_fence_c8            = 1'b0;
    serial_fence_retire_c8 = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      sb_fence_c8 = sb_fence_c8 || (retire_c8.valid[i] && slot_c8[i].sb_fence);
      serial_fence_retire_c8 = serial_fence_retire_c8 ||
                               (retire_c8.valid[i] && slot_c8[i].serial_fence);
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      logic retiring;
      retiring = load_valid_c8[l] && retire_c8.valid[load_c8[l].pos];
      load_retire_c8 = load_retire_c8 + 2'(retiring && !load_c8[l].split_high);
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_retire_c8 = store_retire_c8 + 2'(store_valid_c8[s] && !store_c8[s].split_high &&
                                             retire_c8.valid[store_c8[s].pos]);
    end
  end

  // Training requests. A load that misspeculates
  // trains in its flush cycle. Its request is valid only if it had no fault and
  // no own exception, so its flush cause is OBL_FLUSH_MISSPEC.
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      logic retiring;
      logic misspec;
      retiring = load_valid_c8[l] && retire_c8.valid[load_c8[l].pos];
      misspec = load_first[l] && flush_c8.valid && flush_c8.cause == OBL_FLUSH_MISSPEC;
      train_request_c8[l].valid = train_c8[l].valid && (retiring || misspec);
      train_request_c8[l].pc = slot_c8[load_c8[l].pos].pc;
      train_request_c8[l].history = load_c8[l].history;
      train_request_c8[l].dependence = train_c8[l].dependence;
      train_request_c8[l].distance = train_c8[l].distance;
      train_request_c8[l].bypassed = train_c8[l].bypassed;
      train_request_c8[l].bypass_correct = train_c8[l].bypass_correct;
    end
  end

  // C7 store gate and interrupt
  always_comb begin
    fence_in_c8 = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      fence_in_c8 = fence_in_c8 || (slot_valid_c8[i] && slot_c8[i].sb_fence);
    end
  end

  // A performed LR, SC, AMO or deferred load must retire, so the interrupt
  // waits for it
  assign irq_take_c7 = core_lsu_irq && slot_valid_c7[0] && !slot_c7[0].atomic &&
                       !slot_c7[0].deferred && !ver_cmt_hold && !flush_now;

  // A verdict only adds one term per store lane, with the position compare
  // taken from registers, to keep the verify answer short on its way to the
  // store buffer.
  always_comb begin
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      verdict_block_c7[s] = 1'b0;
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        verdict_block_c7[s] = verdict_block_c7[s] ||
                              (load_valid_c7[l] && load_c7[l].pos <= store_c7[s].pos &&
                               verdict_flush_c7[l]);
      end
      store_write_c7[s] = store_valid_c7[s] && !request_upto_c7[store_c7[s].pos] &&
                          !verdict_block_c7[s] &&
                          !ver_cmt_hold && !flush_now && !irq_take_c7;
    end
  end

endmodule
