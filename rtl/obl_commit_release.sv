// Commit C8 releases and direct-bypass retires
//
// We form the C8 retire mask a stage early, from the C7 values that C8 will
// hold, and keep it in a register beside the C8 stage. The releases and
// direct-bypass retires sent to rename then come from registers and the verify
// hold alone, instead of through the flush search of obl_commit_retire. Both
// take their requests and mask from the functions of obl_commit_pipe_pkg, and
// the bound checker of the commit pipeline compares the mask, the releases and
// the direct-bypass retires with the retire report every cycle.

module obl_commit_release
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hold,
    input logic flush_c8,
    input logic irq_take_c7,

    // C7, only the flush request fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              [      COMMIT_WIDTH-1:0] slot_valid_c7,
    input obl_cmt_slot_t     [      COMMIT_WIDTH-1:0] slot_c7,
    input logic              [ COMMIT_LOAD_LANES-1:0] load_valid_c7,
    input obl_cmt_load_c5_t  [ COMMIT_LOAD_LANES-1:0] load_c7,
    input obl_verdict_t      [ COMMIT_LOAD_LANES-1:0] verdict_c7,
    input logic              [COMMIT_STORE_LANES-1:0] store_valid_c7,
    input obl_cmt_store_c5_t [COMMIT_STORE_LANES-1:0] store_c7,

    // C8 payloads, only the tags and their qualifiers are used
    input obl_cmt_slot_t    [     COMMIT_WIDTH-1:0] slot_c8,
    input obl_cmt_load_c5_t [COMMIT_LOAD_LANES-1:0] load_c8,
    /* verilator lint_on UNUSEDSIGNAL */

    output obl_free_t [       FREE_WIDTH-1:0] release_c8,
    output obl_free_t [COMMIT_LOAD_LANES-1:0] bypass_retire_c8
);

  logic      [ COMMIT_LOAD_LANES-1:0] verdict_flush_next;
  obl_slot_t [COMMIT_STORE_LANES-1:0] store_pos_c7;
  logic      [COMMIT_STORE_LANES-1:0] store_fault_c7;
  logic      [      COMMIT_WIDTH-1:0] request_next;
  logic      [      COMMIT_WIDTH-1:0] retire_mask_next;
  logic      [ COMMIT_LOAD_LANES-1:0] load_retire_next;
  logic      [      COMMIT_WIDTH-1:0] retire_mask_q;
  logic      [ COMMIT_LOAD_LANES-1:0] load_retire_q;

  // Flush requests of the group entering C8, with the verdicts it will carry
  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      verdict_flush_next[l] = verdict_c7[l].mismatch || verdict_c7[l].l1_miss;
    end
    for (int s = 0; s < COMMIT_STORE_LANES; s++) begin
      store_pos_c7[s]   = store_c7[s].pos;
      store_fault_c7[s] = store_c7[s].fault;
    end
  end

  assign request_next = obl_cmt_flush_requests(
      slot_valid_c7,
      slot_c7,
      load_valid_c7,
      load_c7,
      verdict_flush_next,
      store_valid_c7,
      store_pos_c7,
      store_fault_c7
  );
  assign retire_mask_next = obl_cmt_retire_mask(slot_valid_c7, request_next, irq_take_c7);

  always_comb begin
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      load_retire_next[l] = load_valid_c7[l] && retire_mask_next[load_c7[l].pos];
    end
  end

  // Loaded, held and cleared with the C8 stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_mask_q <= '0;
      load_retire_q <= '0;
    end else if (flush_c8) begin
      retire_mask_q <= '0;
      load_retire_q <= '0;
    end else if (!hold) begin
      retire_mask_q <= retire_mask_next;
      load_retire_q <= load_retire_next;
    end
  end

  // Releases of retiring ops and extract sources, and direct-bypass retires
  always_comb begin
    release_c8 = '0;
    for (int i = 0; i < COMMIT_WIDTH; i++) begin
      release_c8[i].valid = !hold && retire_mask_q[i] && slot_c8[i].dest_valid;
      release_c8[i].tag   = slot_c8[i].prev_tag;
    end
    for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
      release_c8[COMMIT_WIDTH+l].valid = !hold && load_retire_q[l] && load_c8[l].extract_valid;
      release_c8[COMMIT_WIDTH+l].tag = load_c8[l].extract_tag;
      bypass_retire_c8[l].valid        = !hold && load_retire_q[l] && !load_c8[l].split_high &&
                                         load_c8[l].outcome == OBL_OUTCOME_DIRECT;
      bypass_retire_c8[l].tag = load_c8[l].dest_tag;
    end
  end

endmodule
