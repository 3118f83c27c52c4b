// Physical register sharing counters
//
// Every register has three 3-bit counters modulo 8: renamed (bypass references
// made at rename), committed (those whose load has retired) and released
// (releases at retire), and its live count is 1 + renamed - released. A release
// that takes the live count to 0 frees the register. A squash restores renamed
// from its checkpoint and a full flush copies committed into it, and a register
// that either of them leaves at 0 waits in the pending vector for an idle free
// slot. The counters sit in identical groups of 32 registers (obl_share_group),
// and this module decodes the tags for them and picks the registers to free.

module obl_share_counters
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned PREG_COUNT  = obl_pkg::PREG_COUNT,
    parameter int unsigned CKPT_COUNT  = obl_pkg::CKPT_COUNT,
    parameter int unsigned SHARE_GROUP = 32
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic             [      RENAME_LOADS-1:0] bypass_valid,
    input  obl_preg_t        [      RENAME_LOADS-1:0] bypass_tag,
    input  obl_slot_t        [      RENAME_LOADS-1:0] bypass_slot,
    input  logic             [      RENAME_WIDTH-1:0] alloc_valid,
    input  obl_preg_t        [      RENAME_WIDTH-1:0] alloc_tag,
    input  logic             [        CKPT_COUNT-1:0] ckpt_save,
    input  obl_slot_t        [        CKPT_COUNT-1:0] ckpt_slot,
    input  logic                                      restore,
    input  logic             [$clog2(CKPT_COUNT)-1:0] restore_ckpt,
    input  logic                                      flush,
    input  obl_free_t        [        FREE_WIDTH-1:0] release_tag,
    input  obl_free_t        [ COMMIT_LOAD_LANES-1:0] retire_bypass,
    input  obl_preg_t        [      RENAME_LOADS-1:0] query_tag,
    output obl_share_count_t [      RENAME_LOADS-1:0] query_live,
    output obl_free_t        [        FREE_WIDTH-1:0] free_tag
);

  localparam int unsigned FIND_GROUP = 16;
  localparam int unsigned FIND_GROUPS = (PREG_COUNT + FIND_GROUP - 1) / FIND_GROUP;
  localparam int unsigned SHARE_GROUPS = PREG_COUNT / SHARE_GROUP;
  localparam int unsigned MEMBER_W = $clog2(SHARE_GROUP);
  localparam int unsigned GROUP_W = PREG_W - MEMBER_W;
  localparam int unsigned COMMIT_LANES = COMMIT_LOAD_LANES + FREE_WIDTH - RENAME_WIDTH;

  typedef logic [SHARE_GROUP-1:0] obl_member_t;

  // Last valid lane of a tag, with the number of valid lanes of that tag up to it
  typedef struct packed {
    logic             head;
    obl_share_count_t count;
  } obl_lane_count_t;

  typedef obl_lane_count_t [FREE_WIDTH-1:0] obl_lane_counts_t;

  // The checker compares released and committed with renamed
  /* verilator lint_off UNUSEDSIGNAL */
  obl_share_count_t [  PREG_COUNT-1:0]                   renamed_q;
  obl_share_count_t [  PREG_COUNT-1:0]                   released_q;
  obl_share_count_t [  PREG_COUNT-1:0]                   committed_q;
  /* verilator lint_on UNUSEDSIGNAL */
  obl_share_count_t [SHARE_GROUPS-1:0][RENAME_LOADS-1:0] group_query_live;
  logic             [SHARE_GROUPS-1:0][  FREE_WIDTH-1:0] group_release_zero;
  obl_member_t      [RENAME_LOADS-1:0]                   query_member;
  logic             [  FREE_WIDTH-1:0]                   release_zero;
  obl_free_t        [  CKPT_COUNT-1:0][RENAME_LOADS-1:0] ckpt_bypass_q;
  obl_free_t        [  CKPT_COUNT-1:0][RENAME_LOADS-1:0] ckpt_bypass_d;
  obl_free_t        [  FREE_WIDTH-1:0]                   restore_lanes;
  obl_free_t        [  FREE_WIDTH-1:0]                   commit_lanes;
  obl_lane_counts_t                                      release_counts;
  obl_lane_counts_t                                      restore_counts;
  obl_lane_counts_t                                      commit_counts;
  obl_member_t      [RENAME_WIDTH-1:0]                   alloc_member;
  obl_member_t      [RENAME_LOADS-1:0]                   bypass_member;
  obl_member_t      [RENAME_LOADS-1:0]                   restore_member;
  obl_member_t      [  FREE_WIDTH-1:0]                   release_member;
  obl_member_t      [COMMIT_LANES-1:0]                   commit_member;
  logic             [  CKPT_COUNT-1:0][RENAME_LOADS-1:0] ckpt_older;
  logic             [  PREG_COUNT-1:0]                   orphan;
  logic             [  PREG_COUNT-1:0]                   pending_q;
  logic             [  PREG_COUNT-1:0]                   pending_d;
  logic                                                  pending_en;
  logic             [  PREG_COUNT-1:0]                   pending_low_onehot;
  logic             [  PREG_COUNT-1:0]                   pending_high_onehot;
  logic                                                  pending_low_found;
  logic                                                  pending_high_found;
  obl_preg_t                                             pending_low_tag;
  obl_preg_t                                             pending_high_tag;
  logic             [  FREE_WIDTH-1:0]                   release_frees;
  logic             [  FREE_WIDTH-1:0]                   release_bypassed;
  logic             [  FREE_WIDTH-1:0]                   drain_low_slot;
  logic             [  FREE_WIDTH-1:0]                   drain_high_slot;
  logic                                                  drain_low;
  logic                                                  drain_high;
  obl_free_t        [  FREE_WIDTH-1:0]                   free_d;

  // Lowest set bit as a one-hot, searched in groups to keep the chain short
  function automatic logic [PREG_COUNT-1:0] first_onehot(logic [PREG_COUNT-1:0] bits);
    logic [FIND_GROUPS*FIND_GROUP-1:0] padded;
    logic [           FIND_GROUPS-1:0] group_any;
    logic [           FIND_GROUPS-1:0] group_first;
    logic [FIND_GROUPS*FIND_GROUP-1:0] onehot;
    logic                              seen;
    padded = '0;
    padded[PREG_COUNT-1:0] = bits;
    for (int g = 0; g < FIND_GROUPS; g++) begin
      group_any[g] = padded[g*FIND_GROUP+:FIND_GROUP] != '0;
    end
    seen = 1'b0;
    for (int g = 0; g < FIND_GROUPS; g++) begin
      group_first[g] = group_any[g] && !seen;
      seen |= group_any[g];
    end
    for (int g = 0; g < FIND_GROUPS; g++) begin
      logic group_seen;
      group_seen = 1'b0;
      for (int b = 0; b < FIND_GROUP; b++) begin
        onehot[g*FIND_GROUP+b] = group_first[g] && padded[g*FIND_GROUP+b] && !group_seen;
        group_seen |= padded[g*FIND_GROUP+b];
      end
    end
    return onehot[PREG_COUNT-1:0];
  endfunction

  function automatic obl_preg_t onehot_index(logic [PREG_COUNT-1:0] onehot);
    obl_preg_t index;
    index = '0;
    for (int i = 0; i < PREG_COUNT; i++) begin
      index |= onehot[i] ? PREG_W'(i) : '0;
    end
    return index;
  endfunction

  function automatic logic [PREG_COUNT-1:0] reverse_bits(logic [PREG_COUNT-1:0] bits);
    for (int i = 0; i < PREG_COUNT; i++) begin
      reverse_bits[i] = bits[PREG_COUNT-1-i];
    end
  endfunction

  function automatic obl_member_t member_onehot(logic [MEMBER_W-1:0] member);
    obl_member_t onehot;
    onehot = '0;
    onehot[member] = 1'b1;
    return onehot;
  endfunction

  function automatic obl_lane_counts_t count_lanes(obl_free_t [FREE_WIDTH-1:0] lanes);
    obl_lane_counts_t counts;
    for (int j = 0; j < FREE_WIDTH; j++) begin
      counts[j].head  = lanes[j].valid;
      counts[j].count = '0;
      for (int i = 0; i < FREE_WIDTH; i++) begin
        if (lanes[i].valid && lanes[i].tag == lanes[j].tag) begin
          if (i > j) begin
            counts[j].head = 1'b0;
          end else begin
            counts[j].count += obl_share_count_t'(1);
          end
        end
      end
    end
    return counts;
  endfunction

  if (PREG_COUNT % SHARE_GROUP != 0 || SHARE_GROUP != 2 ** MEMBER_W) begin : g_group_check
    $error("PREG_COUNT must be a multiple of SHARE_GROUP, a power of two");
  end

  // Bypasses older than each saved branch. A checkpoint keeps renamed as it
  // stood before the rename group, with these bypasses on the side, and a
  // restore adds them back. We do not add them into the row at save time,
  // because that puts an adder on each of the 3,072 checkpoint counters.
  always_comb begin
    for (int c = 0; c < CKPT_COUNT; c++) begin
      for (int r = 0; r < RENAME_LOADS; r++) begin
        ckpt_older[c][r]          = bypass_slot[r] < ckpt_slot[c];
        ckpt_bypass_d[c][r].valid = bypass_valid[r] && ckpt_older[c][r];
        ckpt_bypass_d[c][r].tag   = bypass_tag[r];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_bypass_q <= '0;
    end else begin
      for (int c = 0; c < CKPT_COUNT; c++) begin
        if (ckpt_save[c]) begin
          ckpt_bypass_q[c] <= ckpt_bypass_d[c];
        end
      end
    end
  end

  // Lanes of each event family. Extract sources (release entries past the op
  // slots) also mark a retired load.
  always_comb begin
    restore_lanes = '0;
    commit_lanes  = '0;
    for (int r = 0; r < RENAME_LOADS; r++) begin
      restore_lanes[r] = ckpt_bypass_q[restore_ckpt][r];
    end
    for (int j = 0; j < COMMIT_LOAD_LANES; j++) begin
      commit_lanes[j] = retire_bypass[j];
    end
    for (int j = RENAME_WIDTH; j < FREE_WIDTH; j++) begin
      commit_lanes[COMMIT_LOAD_LANES+j-RENAME_WIDTH] = release_tag[j];
    end
  end

  assign release_counts = count_lanes(release_tag);
  assign restore_counts = count_lanes(restore_lanes);
  assign commit_counts  = count_lanes(commit_lanes);

  // Member decoders, shared by every group
  always_comb begin
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      alloc_member[k] = member_onehot(alloc_tag[k][MEMBER_W-1:0]);
    end
    for (int r = 0; r < RENAME_LOADS; r++) begin
      bypass_member[r]  = member_onehot(bypass_tag[r][MEMBER_W-1:0]);
      restore_member[r] = member_onehot(restore_lanes[r].tag[MEMBER_W-1:0]);
    end
    for (int j = 0; j < FREE_WIDTH; j++) begin
      release_member[j] = member_onehot(release_tag[j].tag[MEMBER_W-1:0]);
    end
    for (int j = 0; j < COMMIT_LANES; j++) begin
      commit_member[j] = member_onehot(commit_lanes[j].tag[MEMBER_W-1:0]);
    end
    for (int r = 0; r < RENAME_LOADS; r++) begin
      query_member[r] = member_onehot(query_tag[r][MEMBER_W-1:0]);
    end
  end

  // Counters and checkpoint rows, one module per group of registers
  for (genvar i = 0; i < SHARE_GROUPS; i++) begin : g_group
    localparam logic [GROUP_W-1:0] GROUP_INDEX = GROUP_W'(i);

    logic             [RENAME_WIDTH-1:0] alloc_select;
    logic             [RENAME_LOADS-1:0] bypass_select;
    obl_share_count_t [RENAME_LOADS-1:0] restore_count;
    obl_share_count_t [  FREE_WIDTH-1:0] release_count;
    obl_share_count_t [COMMIT_LANES-1:0] commit_count;

    always_comb begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        alloc_select[k] = alloc_valid[k] && alloc_tag[k][PREG_W-1:MEMBER_W] == GROUP_INDEX;
      end
      for (int r = 0; r < RENAME_LOADS; r++) begin
        bypass_select[r] = bypass_valid[r] && bypass_tag[r][PREG_W-1:MEMBER_W] == GROUP_INDEX;
        restore_count[r] = restore_counts[r].head && restore_lanes[r].tag[PREG_W-1:MEMBER_W] == GROUP_INDEX ?
            restore_counts[r].count : '0;
      end
      for (int j = 0; j < FREE_WIDTH; j++) begin
        release_count[j] = release_counts[j].head && release_tag[j].tag[PREG_W-1:MEMBER_W] == GROUP_INDEX ?
            release_counts[j].count : '0;
      end
      for (int j = 0; j < COMMIT_LANES; j++) begin
        commit_count[j] = commit_counts[j].head && commit_lanes[j].tag[PREG_W-1:MEMBER_W] == GROUP_INDEX ?
            commit_counts[j].count : '0;
      end
    end

    obl_share_group #(
        .CKPT_COUNT(CKPT_COUNT),
        .GROUP_SIZE(SHARE_GROUP)
    ) u_group (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush         (flush),
        .restore       (restore),
        .restore_ckpt  (restore_ckpt),
        .ckpt_save     (ckpt_save),
        .alloc_select  (alloc_select),
        .alloc_member  (alloc_member),
        .bypass_select (bypass_select),
        .bypass_member (bypass_member),
        .restore_count (restore_count),
        .restore_member(restore_member),
        .release_count (release_count),
        .release_member(release_member),
        .commit_count  (commit_count),
        .commit_member (commit_member),
        .query_member  (query_member),
        .renamed_q     (renamed_q[i*SHARE_GROUP+:SHARE_GROUP]),
        .released_q    (released_q[i*SHARE_GROUP+:SHARE_GROUP]),
        .committed_q   (committed_q[i*SHARE_GROUP+:SHARE_GROUP]),
        .query_live    (group_query_live[i]),
        .release_zero  (group_release_zero[i]),
        .orphan        (orphan[i*SHARE_GROUP+:SHARE_GROUP])
    );
  end

  // Live counts for the RN2 decision and zero tests of the releases, each
  // from the group of its tag
  always_comb begin
    query_live   = '0;
    release_zero = '0;
    for (int i = 0; i < SHARE_GROUPS; i++) begin
      for (int r = 0; r < RENAME_LOADS; r++) begin
        query_live[r] |= query_tag[r][PREG_W-1:MEMBER_W] == GROUP_W'(i) ? group_query_live[i][r] : '0;
      end
      for (int j = 0; j < FREE_WIDTH; j++) begin
        release_zero[j] |= release_tag[j].tag[PREG_W-1:MEMBER_W] == GROUP_W'(i) &&
                           group_release_zero[i][j];
      end
    end
  end

  // A release frees its tag when it is the last release of that tag this cycle
  // and the tag ends the cycle with no live reference. A bypass to a tag in the
  // cycle its last mapping is released keeps it alive.
  always_comb begin
    for (int j = 0; j < FREE_WIDTH; j++) begin
      release_bypassed[j] = 1'b0;
      for (int r = 0; r < RENAME_LOADS; r++) begin
        release_bypassed[j] |= bypass_valid[r] && bypass_tag[r] == release_tag[j].tag;
      end
      release_frees[j] = release_counts[j].head && release_zero[j] && !release_bypassed[j];
    end
  end

  // Pending orphans drain from both ends of the vector into idle slots
  assign pending_low_onehot  = first_onehot(pending_q);
  assign pending_high_onehot = reverse_bits(first_onehot(reverse_bits(pending_q)));
  assign pending_low_found   = pending_q != '0;
  assign pending_high_found  = pending_low_found && pending_high_onehot != pending_low_onehot;
  assign pending_low_tag     = onehot_index(pending_low_onehot);
  assign pending_high_tag    = onehot_index(pending_high_onehot);

  always_comb begin
    logic seen;
    drain_low_slot  = '0;
    drain_high_slot = '0;
    seen            = 1'b0;
    for (int j = 0; j < FREE_WIDTH; j++) begin
      if (!release_tag[j].valid && !seen) begin
        drain_low_slot[j] = 1'b1;
        seen              = 1'b1;
      end
    end
    seen = 1'b0;
    for (int j = FREE_WIDTH - 1; j >= 0; j--) begin
      if (!release_tag[j].valid && !seen) begin
        drain_high_slot[j] = 1'b1;
        seen               = 1'b1;
      end
    end
  end

  assign drain_low = pending_low_found && drain_low_slot != '0;
  assign drain_high = pending_high_found && drain_high_slot != '0 &&
                      drain_high_slot != drain_low_slot;

  always_comb begin
    for (int j = 0; j < FREE_WIDTH; j++) begin
      free_d[j].valid = release_frees[j];
      free_d[j].tag   = release_tag[j].tag;
      if (drain_low && drain_low_slot[j]) begin
        free_d[j].valid = 1'b1;
        free_d[j].tag   = pending_low_tag;
      end
      if (drain_high && drain_high_slot[j]) begin
        free_d[j].valid = 1'b1;
        free_d[j].tag   = pending_high_tag;
      end
    end
  end

  always_comb begin
    pending_d = pending_q | orphan;
    if (drain_low) begin
      pending_d &= ~pending_low_onehot;
    end
    if (drain_high) begin
      pending_d &= ~pending_high_onehot;
    end
  end

  assign pending_en = drain_low || drain_high || orphan != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (pending_en) begin
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_tag <= '0;
    end else begin
      free_tag <= free_d;
    end
  end

endmodule
