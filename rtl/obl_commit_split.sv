// Commit C2: address regeneration and the granule lanes of a group
//
// The group was formed at C1 with one lane per load and per store, but an
// access that crosses a granule needs two lanes of its kind, and a store needs
// one store-buffer entry per granule. When the regenerated accesses do not
// fit, we cut the group before the first op that does not fit: the ops ahead
// of the cut go on to C3, and the rest stays in C2 for another cycle,
// renumbered from position 0 and lane 0, and goes on as a group of its own.

module obl_commit_split
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic              [      COMMIT_WIDTH-1:0] slot_valid_c2,
    input obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_c2,
    input obl_rob_id_t                                group_rob_c2,
    input obl_exc_cause_e    [      COMMIT_WIDTH-1:0] exc_cause_c2,
    input logic              [ COMMIT_LOAD_LANES-1:0] load_valid_c2,
    input obl_cmt_load_c2_t  [ COMMIT_LOAD_LANES-1:0] load_c2,
    input logic              [COMMIT_STORE_LANES-1:0] store_valid_c2,
    input obl_cmt_store_c2_t [COMMIT_STORE_LANES-1:0] store_c2,
    input obl_data_t         [ COMMIT_READ_PORTS-1:0] operand_c2,
    input logic              [                   1:0] store_room_c2,

    output logic                                       cut_c2,
    output logic              [      COMMIT_WIDTH-1:0] slot_valid_c3,
    output logic              [ COMMIT_LOAD_LANES-1:0] load_valid_c3,
    output obl_cmt_load_c3_t  [ COMMIT_LOAD_LANES-1:0] load_c3,
    output logic              [COMMIT_STORE_LANES-1:0] store_valid_c3,
    output obl_cmt_store_c3_t [COMMIT_STORE_LANES-1:0] store_c3,

    output logic              [      COMMIT_WIDTH-1:0] slot_valid_rest,
    output obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_rest,
    output obl_rob_id_t                                group_rob_rest,
    output obl_exc_cause_e    [      COMMIT_WIDTH-1:0] exc_cause_rest,
    output logic              [ COMMIT_LOAD_LANES-1:0] load_valid_rest,
    output obl_cmt_load_c2_t  [ COMMIT_LOAD_LANES-1:0] load_rest,
    output logic              [COMMIT_STORE_LANES-1:0] store_valid_rest,
    output obl_cmt_store_c2_t [COMMIT_STORE_LANES-1:0] store_rest,
    output obl_data_t         [ COMMIT_READ_PORTS-1:0] operand_rest
);

  // The cut rules below are written for two lanes of each kind
  if (COMMIT_LOAD_LANES != 2 || COMMIT_STORE_LANES != 2) begin : g_lane_check
    $error("obl_commit_split supports exactly two load and two store lanes");
  end

  localparam int unsigned LOAD_PORT = 2 * COMMIT_STORE_LANES;

  obl_vaddr_t     [ COMMIT_LOAD_LANES-1:0]                       load_vaddr;
  obl_vaddr_t     [ COMMIT_LOAD_LANES-1:0]                       load_vaddr_high;
  logic           [ COMMIT_LOAD_LANES-1:0][GRANULE_OFFSET_W-1:0] load_offset;
  obl_byte_mask_t [ COMMIT_LOAD_LANES-1:0]                       load_mask;
  obl_byte_mask_t [ COMMIT_LOAD_LANES-1:0]                       load_mask_high;
  logic           [ COMMIT_LOAD_LANES-1:0]                       load_crosses;
  logic           [ COMMIT_LOAD_LANES-1:0]                       load_misaligned;
  logic           [ COMMIT_LOAD_LANES-1:0]                       load_split;

  obl_vaddr_t     [COMMIT_STORE_LANES-1:0]                       store_vaddr;
  obl_vaddr_t     [COMMIT_STORE_LANES-1:0]                       store_vaddr_high;
  logic           [COMMIT_STORE_LANES-1:0][GRANULE_OFFSET_W-1:0] store_offset;
  obl_byte_mask_t [COMMIT_STORE_LANES-1:0]                       store_mask;
  obl_byte_mask_t [COMMIT_STORE_LANES-1:0]                       store_mask_high;
  logic           [COMMIT_STORE_LANES-1:0]                       store_crosses;
  logic           [COMMIT_STORE_LANES-1:0]                       store_misaligned;
  logic           [COMMIT_STORE_LANES-1:0]                       store_split;
  logic           [COMMIT_STORE_LANES-1:0][          2*XLEN-1:0] store_data;

  logic           [            SLOT_W-1:0]                       cut_pos;
  logic           [ COMMIT_LOAD_LANES-1:0]                       load_sent;
  logic           [COMMIT_STORE_LANES-1:0]                       store_sent;

  // Addresses
  for (genvar l = 0; l < COMMIT_LOAD_LANES; l++) begin : g_load_addr
    obl_commit_addr u_addr (
        .base      (operand_c2[LOAD_PORT+2*l]),
        .imm       (load_c2[l].imm),
        .size      (load_c2[l].size),
        .atomic    (load_c2[l].atomic),
        .vaddr     (load_vaddr[l]),
        .vaddr_high(load_vaddr_high[l]),
        .offset    (load_offset[l]),
        .mask      (load_mask[l]),
        .mask_high (load_mask_high[l]),
        .crosses   (load_crosses[l]),
        .misaligned(load_misaligned[l])
    );

    assign load_split[l] = load_valid_c2[l] && load_crosses[l] && !load_c2[l].atomic &&
                           !load_c2[l].skip;
  end

  for (genvar s = 0; s < COMMIT_STORE_LANES; s++) begin : g_store_addr
    obl_commit_addr u_addr (
        .base      (operand_c2[2*s]),
        .imm       (store_c2[s].imm),
        .size      (store_c2[s].size),
        .atomic    (store_c2[s].atomic),
        .vaddr     (store_vaddr[s]),
        .vaddr_high(store_vaddr_high[s]),
        .offset    (store_offset[s]),
        .mask      (store_mask[s]),
        .mask_high (store_mask_high[s]),
        .crosses   (store_crosses[s]),
        .misaligned(store_misaligned[s])
    );

    assign store_split[s] = store_valid_c2[s] && store_crosses[s] && !store_c2[s].atomic &&
                            !store_c2[s].skip;
    assign store_data[s] = obl_cmt_align_data(
        operand_c2[2*s+1], store_offset[s], store_mask[s], store_mask_high[s]
    );
  end

  // Cut position. A split load with a destination must be the first op of
  // its group, because it waits in C4 to be the oldest op. The second load
  // is cut when either load is split. A store is cut when the store lanes up
  // to it exceed two or the store-buffer room.
  always_comb begin
    logic [2:0] store_need0;
    logic [2:0] store_need1;
    logic       load_cut;
    logic       load_cut0;
    logic       store_cut0;
    logic       store_cut1;
    store_need0 = 3'd1 + 3'(store_split[0]);
    store_need1 = store_need0 + 3'd1 + 3'(store_split[1]);
    load_cut = load_valid_c2[1] && |load_split;
    load_cut0 = load_split[0] && load_c2[0].dest_valid && load_c2[0].pos != '0;
    store_cut0 = store_valid_c2[0] && store_need0 > 3'(store_room_c2);
    store_cut1 = store_valid_c2[1] && store_need1 > 3'(store_room_c2);

    cut_pos = SLOT_W'(COMMIT_WIDTH);
    if (load_cut0) begin
      cut_pos = load_c2[0].pos;
    end else if (load_cut) begin
      cut_pos = load_c2[1].pos;
    end
    if (store_cut0) begin
      if (store_c2[0].pos < cut_pos) cut_pos = store_c2[0].pos;
    end else if (store_cut1) begin
      if (store_c2[1].pos < cut_pos) cut_pos = store_c2[1].pos;
    end
    cut_c2 = load_cut0 || load_cut || store_cut0 || store_cut1;
  end

  always_comb begin
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      slot_valid_c3[i] = slot_valid_c2[i] && SLOT_W'(i) < cut_pos;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_sent[l] = load_valid_c2[l] && load_c2[l].pos < cut_pos;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_sent[s] = store_valid_c2[s] && store_c2[s].pos < cut_pos;
    end
  end

  // Granule lanes to C3. A split op takes lane 0 for its low granule and
  // lane 1 for its high granule.
  always_comb begin
    for (int a = 0; a < COMMIT_LOAD_LANES; a++) begin
      int   l;
      logic high;
      high                     = a == 1 && load_split[0];
      l                        = high ? 0 : a;
      load_valid_c3[a]         = high ? load_sent[0] : load_sent[a];
      load_c3[a].pos           = load_c2[l].pos;
      load_c3[a].rob_id        = load_c2[l].rob_id;
      load_c3[a].atomic        = load_c2[l].atomic;
      load_c3[a].skip          = load_c2[l].skip;
      load_c3[a].size          = load_c2[l].size;
      load_c3[a].is_unsigned   = load_c2[l].is_unsigned;
      load_c3[a].is_fp         = load_c2[l].is_fp;
      load_c3[a].dest_valid    = load_c2[l].dest_valid;
      load_c3[a].dest_tag      = load_c2[l].dest_tag;
      load_c3[a].history       = load_c2[l].history;
      load_c3[a].ssn           = load_c2[l].ssn;
      load_c3[a].ref_ssn       = load_c2[l].ref_ssn;
      load_c3[a].ref_evt       = load_c2[l].ref_evt;
      load_c3[a].outcome       = load_c2[l].outcome;
      load_c3[a].pred_ssn      = load_c2[l].pred_ssn;
      load_c3[a].bypass_shift  = load_c2[l].bypass_shift;
      load_c3[a].extract_valid = load_c2[l].extract_valid && !high;
      load_c3[a].extract_tag   = load_c2[l].extract_tag;
      load_c3[a].vaddr         = high ? load_vaddr_high[l] : load_vaddr[l];
      load_c3[a].offset        = load_offset[l];
      load_c3[a].mask          = high ? load_mask_high[l] : load_mask[l];
      load_c3[a].misaligned    = load_misaligned[l];
      load_c3[a].split         = load_split[l];
      load_c3[a].split_high    = high;
      load_c3[a].value         = operand_c2[LOAD_PORT+2*l+1];
    end
    for (int a = 0; a < COMMIT_STORE_LANES; a++) begin
      int   s;
      logic high;
      high                   = a == 1 && store_split[0];
      s                      = high ? 0 : a;
      store_valid_c3[a]      = high ? store_sent[0] : store_sent[a];
      store_c3[a].pos        = store_c2[s].pos;
      store_c3[a].rob_id     = store_c2[s].rob_id;
      store_c3[a].atomic     = store_c2[s].atomic;
      store_c3[a].skip       = store_c2[s].skip;
      store_c3[a].vaddr      = high ? store_vaddr_high[s] : store_vaddr[s];
      store_c3[a].mask       = high ? store_mask_high[s] : store_mask[s];
      store_c3[a].misaligned = store_misaligned[s];
      store_c3[a].split      = store_split[s];
      store_c3[a].split_high = high;
      store_c3[a].data       = high ? store_data[s][2*XLEN-1:XLEN] : store_data[s][XLEN-1:0];
      store_c3[a].ssn        = store_c2[s].ssn;
      store_c3[a].no_merge   = store_c2[s].no_merge;
    end
  end

  // Remainder, renumbered from position 0 and lane 0. A fence that went on
  // ahead of the cut retires before the remaining stores are written, so
  // their no_merge only counts the fences left behind with them.
  always_comb begin
    logic load_shift;
    logic store_shift;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      slot_valid_rest[i] = 1'b0;
      slot_rest[i] = slot_c2[i];
      exc_cause_rest[i] = exc_cause_c2[i];
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (k == i + int'(cut_pos)) begin
          slot_valid_rest[i] = slot_valid_c2[k];
          slot_rest[i] = slot_c2[k];
          exc_cause_rest[i] = exc_cause_c2[k];
        end
      end
    end

    group_rob_rest = group_rob_c2 + ROB_ID_W'(cut_pos);

    load_shift = load_sent[0];
    store_shift = store_sent[0];
    operand_rest = operand_c2;
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_valid_rest[l] = load_valid_c2[l] && !load_sent[l];
      load_rest[l] = load_c2[l];
      load_rest[l].pos = load_c2[l].pos - cut_pos;
    end
    if (load_shift) begin
      load_valid_rest = {1'b0, load_valid_rest[1]};
      load_rest[0] = load_rest[1];
      operand_rest[LOAD_PORT+:2] = operand_c2[LOAD_PORT+2+:2];
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_valid_rest[s] = store_valid_c2[s] && !store_sent[s];
      store_rest[s] = store_c2[s];
      store_rest[s].pos = store_c2[s].pos - cut_pos;
      store_rest[s].no_merge = 1'b0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (SLOT_W'(k) >= cut_pos && SLOT_W'(k) < store_c2[s].pos && slot_c2[k].sb_fence) begin
          store_rest[s].no_merge = 1'b1;
        end
      end
    end
    if (store_shift) begin
      store_valid_rest = {1'b0, store_valid_rest[1]};
      store_rest[0] = store_rest[1];
      operand_rest[0+:2] = operand_c2[2+:2];
    end
  end

endmodule
