// SVW table helpers: stamp tags and the wrap sweep window

package obl_svw_pkg;

  import obl_pkg::*;

  localparam int unsigned SWEEP_BLOCK_W = SSN_W - SWEEP_PERIOD_W;
  localparam int unsigned STAMP_WAY_W = $clog2(STAMP_WAYS);
  localparam int unsigned STAMP_FOLDS = (LINE_ADDR_W + STAMP_TAG_W - 1) / STAMP_TAG_W;

  typedef logic [SWEEP_BLOCK_W-1:0] svw_block_t;
  typedef logic [STAMP_SET_W-1:0] svw_set_t;
  typedef logic [STAMP_TAG_W-1:0] svw_tag_t;
  typedef logic [STAMP_WAY_W-1:0] svw_way_t;

  typedef struct packed {
    logic     valid;
    svw_tag_t tag;
    obl_evt_t stamp;
  } svw_stamp_entry_t;

  // The set takes the low line bits and the tag the rest. Both take the set
  // count, a power of two up to STAMP_SETS, and the set comes back in the
  // width of the full table, for the caller to narrow.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic svw_set_t svw_stamp_set(obl_line_t line, int unsigned sets);
    return line[STAMP_SET_W-1:0] & svw_set_t'(sets - 1);
  endfunction

  // Line bits above the set, folded by XOR. Neighbouring pages get distinct
  // tags, and a shared tag only costs a needless re-execution.
  function automatic svw_tag_t svw_stamp_tag(obl_line_t line, int unsigned sets);
    logic     [STAMP_FOLDS*STAMP_TAG_W-1:0] upper;
    svw_tag_t                               tag;
    upper = '0;
    upper[LINE_ADDR_W-1:0] = line >> $clog2(sets);
    tag = '0;
    for (int fold = 0; fold < STAMP_FOLDS; fold++) begin
      tag ^= upper[fold*STAMP_TAG_W+:STAMP_TAG_W];
    end
    return tag;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A sweep for block k keeps values in blocks k - 1 to k + 1 of 2^13 and
  // raises every other value, which can only be older, to the start of k - 1.
  function automatic logic svw_stale(svw_block_t value_block, svw_block_t block);
    svw_block_t distance;
    distance = value_block - block + 1'b1;
    return distance > svw_block_t'(2);
  endfunction

  // Value a stale entry is raised to
  function automatic logic [SSN_W-1:0] svw_floor(svw_block_t block);
    return {block - 1'b1, {SWEEP_PERIOD_W{1'b0}}};
  endfunction

endpackage
