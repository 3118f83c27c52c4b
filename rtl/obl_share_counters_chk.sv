// Reference conservation of the sharing counters

// The checkers sample the reset in disable iff, which Verilator reports as a
// synchronous use of an asynchronous reset
/* verilator lint_off SYNCASYNCNET */

module obl_share_counters_chk
  import obl_pkg::*;
#(
    parameter int unsigned PREG_COUNT = obl_pkg::PREG_COUNT
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic      [     RENAME_LOADS-1:0]                    bypass_valid,
    input obl_preg_t [     RENAME_LOADS-1:0]                    bypass_tag,
    input logic      [     RENAME_WIDTH-1:0]                    alloc_valid,
    input obl_preg_t [     RENAME_WIDTH-1:0]                    alloc_tag,
    input logic                                                 restore,
    input logic                                                 flush,
    input obl_free_t [       FREE_WIDTH-1:0]                    release_tag,
    input obl_free_t [COMMIT_LOAD_LANES-1:0]                    retire_bypass,
    input obl_free_t [       FREE_WIDTH-1:0]                    free_tag,
    input logic      [       PREG_COUNT-1:0][SHARE_COUNT_W-1:0] renamed_q,
    input logic      [       PREG_COUNT-1:0][SHARE_COUNT_W-1:0] released_q,
    input logic      [       PREG_COUNT-1:0][SHARE_COUNT_W-1:0] committed_q,
    input logic      [       PREG_COUNT-1:0]                    pending_q
);

  localparam int unsigned PREG_INDEX_W = $clog2(PREG_COUNT);

  logic [PREG_COUNT-1:0][SHARE_COUNT_W-1:0] live;
  logic [PREG_COUNT-1:0]                    freed_q;
  logic [PREG_COUNT-1:0]                    live_zero;
  logic [PREG_COUNT-1:0]                    alloc_now;

  always_comb begin
    for (int g = 0; g < PREG_COUNT; g++) begin
      live[g]      = SHARE_COUNT_W'(1) + renamed_q[g] - released_q[g];
      live_zero[g] = live[g] == '0;
    end
  end

  always_comb begin
    alloc_now = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_valid[k]) begin
        alloc_now[alloc_tag[k][PREG_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  // Registers handed back and not yet allocated again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freed_q <= '0;
    end else begin
      for (int j = 0; j < FREE_WIDTH; j++) begin
        if (free_tag[j].valid) begin
          freed_q[free_tag[j].tag[PREG_INDEX_W-1:0]] <= 1'b1;
        end
      end
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (alloc_valid[k]) begin
          freed_q[alloc_tag[k][PREG_INDEX_W-1:0]] <= 1'b0;
        end
      end
    end
  end

  // A bypass never takes the live count past its maximum
  for (genvar r = 0; r < RENAME_LOADS; r++) begin : g_bypass
    logic [SHARE_COUNT_W:0] after;

    always_comb begin
      after = {1'b0, live[bypass_tag[r][PREG_INDEX_W-1:0]]};
      for (int j = 0; j <= r; j++) begin
        after += (SHARE_COUNT_W + 1)'(bypass_valid[j] && bypass_tag[j] == bypass_tag[r]);
      end
    end

    a_live_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_valid[r] |-> after <= (SHARE_COUNT_W + 1)'(SHARE_LIVE_MAX));

    // The producer of the data may be allocated by the same group
    a_bypass_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_valid[r] |-> (!freed_q[bypass_tag[r][PREG_INDEX_W-1:0]] || alloc_now[bypass_tag[r][PREG_INDEX_W-1:0]]) &&
      !pending_q[bypass_tag[r][PREG_INDEX_W-1:0]]);
  end

  // Releases never exceed the references a register holds
  for (genvar j = 0; j < FREE_WIDTH; j++) begin : g_release
    logic [SHARE_COUNT_W+1:0] releases;
    logic [SHARE_COUNT_W+1:0] held;

    always_comb begin
      releases = '0;
      held     = (SHARE_COUNT_W + 2)'(live[release_tag[j].tag[PREG_INDEX_W-1:0]]);
      for (int i = 0; i < FREE_WIDTH; i++) begin
        releases += (SHARE_COUNT_W + 2)'(release_tag[i].valid &&
                                         release_tag[i].tag == release_tag[j].tag);
      end
      for (int r = 0; r < RENAME_LOADS; r++) begin
        held += (SHARE_COUNT_W + 2)'(bypass_valid[r] && bypass_tag[r] == release_tag[j].tag);
      end
    end

    a_release_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_tag[j].valid |-> releases <= held && !freed_q[release_tag[j].tag[PREG_INDEX_W-1:0]]);

    a_free_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_tag[j].valid |-> live[free_tag[j].tag[PREG_INDEX_W-1:0]] == '0 && !freed_q[free_tag[j].tag[PREG_INDEX_W-1:0]]);

    for (genvar i = j + 1; i < FREE_WIDTH; i++) begin : g_distinct
      a_free_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        free_tag[j].valid && free_tag[i].valid |-> free_tag[j].tag != free_tag[i].tag);
    end
  end

  // A retiring bypass load commits a reference that rename counted and no
  // earlier retire committed. Extract sources are the release entries past the
  // op slots.
  for (genvar j = 0; j < COMMIT_LOAD_LANES; j++) begin : g_commit
    logic [  SHARE_COUNT_W:0] commits;
    logic [SHARE_COUNT_W-1:0] outstanding;

    always_comb begin
      outstanding = renamed_q[retire_bypass[j].tag[PREG_INDEX_W-1:0]] - committed_q[retire_bypass[j].tag[PREG_INDEX_W-1:0]];
      commits = '0;
      for (int i = 0; i < COMMIT_LOAD_LANES; i++) begin
        commits += (SHARE_COUNT_W + 1)'(retire_bypass[i].valid &&
                                        retire_bypass[i].tag == retire_bypass[j].tag);
      end
      for (int i = RENAME_WIDTH; i < FREE_WIDTH; i++) begin
        commits += (SHARE_COUNT_W + 1)'(release_tag[i].valid &&
                                        release_tag[i].tag == retire_bypass[j].tag);
      end
    end

    a_commit_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_bypass[j].valid |-> commits <= {1'b0, outstanding} &&
      live[retire_bypass[j].tag[PREG_INDEX_W-1:0]] != '0 && !freed_q[retire_bypass[j].tag[PREG_INDEX_W-1:0]]);
  end

  // The zero test and the count updates of obl_share_group leave allocations out
  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_alloc
    for (genvar j = 0; j < FREE_WIDTH; j++) begin : g_freed
      a_alloc_not_released :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid[k] && release_tag[j].valid |-> alloc_tag[k] != release_tag[j].tag);
    end
    for (genvar j = 0; j < COMMIT_LOAD_LANES; j++) begin : g_committed
      a_alloc_not_committed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid[k] && retire_bypass[j].valid |-> alloc_tag[k] != retire_bypass[j].tag);
    end
  end

  // No rename group meets a squash or flush
  a_no_group_in_recovery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    restore || flush |-> bypass_valid == '0 && alloc_valid == '0);

  // Every tag names a register of the file, so the counters can be indexed by
  // its low bits
  for (genvar r = 0; r < RENAME_LOADS; r++) begin : g_bypass_range
    a_bypass_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_valid[r] |-> bypass_tag[r] < PREG_W'(PREG_COUNT));
  end

  for (genvar k = 0; k < RENAME_WIDTH; k++) begin : g_alloc_range
    a_alloc_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid[k] |-> alloc_tag[k] < PREG_W'(PREG_COUNT));
  end

  for (genvar j = 0; j < FREE_WIDTH; j++) begin : g_release_range
    a_release_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_tag[j].valid |-> release_tag[j].tag < PREG_W'(PREG_COUNT));
  end

  for (genvar j = 0; j < COMMIT_LOAD_LANES; j++) begin : g_retire_range
    a_retire_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_bypass[j].valid |-> retire_bypass[j].tag < PREG_W'(PREG_COUNT));
  end

  // Orphans wait with no live reference
  a_pending_dead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_q & ~live_zero) == '0);

endmodule

bind obl_share_counters obl_share_counters_chk #(
    .PREG_COUNT(PREG_COUNT)
) u_share_counters_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bypass_valid (bypass_valid),
    .bypass_tag   (bypass_tag),
    .alloc_valid  (alloc_valid),
    .alloc_tag    (alloc_tag),
    .restore      (restore),
    .flush        (flush),
    .release_tag  (release_tag),
    .retire_bypass(retire_bypass),
    .free_tag     (free_tag),
    .renamed_q    (renamed_q),
    .released_q   (released_q),
    .committed_q  (committed_q),
    .pending_q    (pending_q)
);
