// Commit C1: admission of the ROB head ops and lane assignment
//
// We take the longest prefix of the presented ops that fits two load lanes,
// two store lanes and the free store-buffer entries, with a serializing op
// always alone and no store while the SVW asks us to hold stores. A load
// presented with deferred is serializing like an LR. Each access counts as
// one lane here, and C2 cuts the group where a split access needs more. The
// count is combinational, so it only depends on small prefix counts over the
// six ops, and the lane payloads and register read tags are picked by one-hot
// lane selects that do not wait for the count.

module obl_commit_admit
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input obl_commit_group_t                rob_lsu_commit_c1,
    input logic                             admit_enable_c1,
    input logic              [SB_INDEX_W:0] sb_cmt_free_count,
    input logic              [SB_INDEX_W:0] stores_in_flight,
    input logic                             store_hold_c1,

    output logic              [    COMMIT_COUNT_W-1:0] admit_count_c1,
    output obl_preg_t         [ COMMIT_READ_PORTS-1:0] read_tag_c1,
    output logic              [      COMMIT_WIDTH-1:0] slot_valid_c1,
    output obl_rob_id_t                                group_rob_c1,
    output obl_exc_cause_e    [      COMMIT_WIDTH-1:0] exc_cause_c1,
    output obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_c1,
    output logic              [ COMMIT_LOAD_LANES-1:0] load_valid_c1,
    output obl_cmt_load_c2_t  [ COMMIT_LOAD_LANES-1:0] load_c1,
    output logic              [COMMIT_STORE_LANES-1:0] store_valid_c1,
    output obl_cmt_store_c2_t [COMMIT_STORE_LANES-1:0] store_c1,
    output logic                                       serial_c1,
    output obl_cmt_atomic_t                            atomic_c1
);

  logic [COMMIT_WIDTH-1:0] present;
  logic [COMMIT_WIDTH-1:0] is_load;
  logic [COMMIT_WIDTH-1:0] is_store;
  logic [COMMIT_WIDTH-1:0] is_atomic;
  logic [COMMIT_WIDTH-1:0] is_deferred;
  logic [COMMIT_WIDTH-1:0] is_serial;
  logic [COMMIT_WIDTH-1:0] is_sb_fence;
  logic [COMMIT_WIDTH-1:0] fence_before;
  logic [COMMIT_WIDTH-1:0] fits;
  logic [COMMIT_WIDTH-1:0] take;
  logic [             2:0] loads_before    [      COMMIT_WIDTH];
  logic [             2:0] stores_before   [      COMMIT_WIDTH];
  logic [COMMIT_WIDTH-1:0] load_select     [ COMMIT_LOAD_LANES];
  logic [COMMIT_WIDTH-1:0] store_select    [COMMIT_STORE_LANES];
  logic [  SB_INDEX_W+1:0] room_needed_one;
  logic [  SB_INDEX_W+1:0] room_needed_two;
  logic                    room_one;
  logic                    room_two;

  // Op classes
  always_comb begin
    logic run;
    run = 1'b1;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      obl_kind_e       kind;
      logic            fence;
      logic      [3:0] pred;
      logic      [3:0] succ;
      kind = rob_lsu_commit_c1[i].payload.attr.kind;
      pred = rob_lsu_commit_c1[i].payload.attr.fence_pred;
      succ = rob_lsu_commit_c1[i].payload.attr.fence_succ;
      fence = kind == OBL_KIND_FENCE;
      run = run && rob_lsu_commit_c1[i].valid;
      present[i] = run;
      is_load[i] = kind inside {OBL_KIND_LOAD, OBL_KIND_LR};
      is_store[i] = kind inside {OBL_KIND_STORE, OBL_KIND_SC, OBL_KIND_AMO};
      is_atomic[i] = kind inside {OBL_KIND_LR, OBL_KIND_SC, OBL_KIND_AMO};
      is_deferred[i] = kind == OBL_KIND_LOAD && rob_lsu_commit_c1[i].deferred;
      is_sb_fence[i] = fence && (pred[FENCE_W] || pred[FENCE_O]);
      is_serial[i] = is_atomic[i] || is_deferred[i] ||
                     (is_sb_fence[i] && !rob_lsu_commit_c1[i].payload.attr.fence_tso &&
                      (succ[FENCE_R] || succ[FENCE_I]));
    end
  end

  // Prefix counts
  always_comb begin
    logic [2:0] loads;
    logic [2:0] stores;
    logic       fence;
    loads  = '0;
    stores = '0;
    fence  = 1'b0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      loads_before[i]  = loads;
      stores_before[i] = stores;
      fence_before[i]  = fence;
      loads            = loads + 3'(is_load[i]);
      stores           = stores + 3'(is_store[i]);
      fence            = fence || is_sb_fence[i];
    end
  end

  // Store buffer room, counted without coalescing
  assign room_needed_one = (SB_INDEX_W + 2)'(stores_in_flight) + 1'b1;
  assign room_needed_two = (SB_INDEX_W + 2)'(stores_in_flight) + (SB_INDEX_W + 2)'(2);
  assign room_one = (SB_INDEX_W + 2)'(sb_cmt_free_count) >= room_needed_one;
  assign room_two = (SB_INDEX_W + 2)'(sb_cmt_free_count) >= room_needed_two;

  // Admission
  always_comb begin
    logic run;
    run = admit_enable_c1;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      logic load_fits;
      logic store_fits;
      load_fits = !is_load[i] || loads_before[i] < 3'(COMMIT_LOAD_LANES);
      store_fits = !is_store[i] ||
                   (!store_hold_c1 &&
                    ((stores_before[i] == 3'd0 && room_one) ||
                     (stores_before[i] == 3'd1 && room_two)));
      fits[i] = present[i] && load_fits && store_fits &&
                (i == 0 || (!is_serial[i] && !is_serial[0]));
      run = run && fits[i];
      take[i] = run;
    end
  end

  always_comb begin
    admit_count_c1 = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      admit_count_c1 = admit_count_c1 + COMMIT_COUNT_W'(take[i]);
    end
  end

  assign slot_valid_c1 = take;
  assign serial_c1     = take[0] && is_serial[0];

  // Per-op records
  assign group_rob_c1  = rob_lsu_commit_c1[0].rob_id;

  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      slot_c1[i].pc = rob_lsu_commit_c1[i].payload.pc;
      slot_c1[i].dest_valid = rob_lsu_commit_c1[i].payload.dest_valid;
      slot_c1[i].prev_tag = rob_lsu_commit_c1[i].payload.prev_tag;
      slot_c1[i].exc_valid = rob_lsu_commit_c1[i].exc_valid;
      slot_c1[i].sb_fence = is_sb_fence[i];
      slot_c1[i].serial_fence = is_sb_fence[i] && is_serial[i];
      slot_c1[i].atomic = is_atomic[i];
      slot_c1[i].deferred = is_deferred[i];
      exc_cause_c1[i] = rob_lsu_commit_c1[i].exc_cause;
    end
  end

  // LR, SC, AMO and deferred loads only enter as the first op
  always_comb begin
    atomic_c1.kind       = rob_lsu_commit_c1[0].payload.attr.kind;
    atomic_c1.amo_op     = rob_lsu_commit_c1[0].payload.attr.amo_op;
    atomic_c1.size       = rob_lsu_commit_c1[0].payload.attr.size;
    atomic_c1.dest_valid = rob_lsu_commit_c1[0].payload.dest_valid;
    atomic_c1.dest_tag   = rob_lsu_commit_c1[0].payload.dest_tag;
  end

  // Lane selects
  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        load_select[l][i] = is_load[i] && loads_before[i] == 3'(l);
      end
      for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
        store_select[s][i] = is_store[i] && stores_before[i] == 3'(s);
      end
    end
  end

  // Lane payloads and register read tags
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_valid_c1[l] = |(load_select[l] & take);
      load_c1[l] = '0;
      read_tag_c1[COMMIT_STORE_LANES*2+2*l] = '0;
      read_tag_c1[COMMIT_STORE_LANES*2+2*l+1] = '0;
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        if (load_select[l][i]) begin
          load_c1[l].pos = obl_slot_t'(i);
          load_c1[l].rob_id = rob_lsu_commit_c1[i].rob_id;
          load_c1[l].atomic = is_atomic[i];
          load_c1[l].skip = rob_lsu_commit_c1[i].exc_valid;
          load_c1[l].imm = rob_lsu_commit_c1[i].payload.imm;
          load_c1[l].size = rob_lsu_commit_c1[i].payload.attr.size;
          load_c1[l].is_unsigned = rob_lsu_commit_c1[i].payload.attr.is_unsigned;
          load_c1[l].is_fp = rob_lsu_commit_c1[i].payload.attr.is_fp;
          load_c1[l].dest_valid = rob_lsu_commit_c1[i].payload.dest_valid;
          load_c1[l].dest_tag = rob_lsu_commit_c1[i].payload.dest_tag;
          load_c1[l].history = rob_lsu_commit_c1[i].payload.history;
          load_c1[l].ssn = rob_lsu_commit_c1[i].payload.ssn;
          load_c1[l].ref_ssn = rob_lsu_commit_c1[i].ref_ssn;
          load_c1[l].ref_evt = rob_lsu_commit_c1[i].ref_evt;
          load_c1[l].outcome = rob_lsu_commit_c1[i].payload.outcome;
          load_c1[l].pred_ssn = rob_lsu_commit_c1[i].payload.pred_ssn;
          load_c1[l].bypass_shift = rob_lsu_commit_c1[i].payload.bypass_shift;
          load_c1[l].extract_valid = rob_lsu_commit_c1[i].payload.extract_valid;
          load_c1[l].extract_tag = rob_lsu_commit_c1[i].payload.extract_tag;
          read_tag_c1[COMMIT_STORE_LANES*2+2*l] = rob_lsu_commit_c1[i].payload.base_tag;
          read_tag_c1[COMMIT_STORE_LANES*2+2*l+1] = rob_lsu_commit_c1[i].payload.dest_tag;
        end
      end
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_valid_c1[s] = |(store_select[s] & take);
      store_c1[s] = '0;
      read_tag_c1[2*s] = '0;
      read_tag_c1[2*s+1] = '0;
      for (int i = 0; i < COMMIT_WIDTH; i++) begin
        if (store_select[s][i]) begin
          store_c1[s].pos = obl_slot_t'(i);
          store_c1[s].rob_id = rob_lsu_commit_c1[i].rob_id;
          store_c1[s].atomic = is_atomic[i];
          store_c1[s].skip = rob_lsu_commit_c1[i].exc_valid;
          store_c1[s].imm = rob_lsu_commit_c1[i].payload.imm;
          store_c1[s].size = rob_lsu_commit_c1[i].payload.attr.size;
          store_c1[s].ssn = rob_lsu_commit_c1[i].payload.ssn;
          store_c1[s].no_merge = fence_before[i];
          read_tag_c1[2*s] = rob_lsu_commit_c1[i].payload.base_tag;
          read_tag_c1[2*s+1] = rob_lsu_commit_c1[i].payload.data_tag;
        end
      end
    end
  end

endmodule
