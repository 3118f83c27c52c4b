// Sharing counter proof harness: every live tag's counts match the references
// the core holds
//
// The harness is the core and rename around the counters. It keeps, for each
// of a few tags, the live count (the mapping plus its bypass references, less
// the releases), the references whose load has not retired, and the same
// count as it stood at each of two branch checkpoints. Rename, bypass, alloc,
// release, retire, checkpoint save and restore and full flush are free inputs,
// limited only by what the interface allows the core to do.

module obl_share_counters_formal
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned TAGS  = 4,
    parameter int unsigned CKPTS = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic             [     RENAME_LOADS-1:0] bypass_valid,
    input  obl_preg_t        [     RENAME_LOADS-1:0] bypass_tag,
    input  obl_slot_t        [     RENAME_LOADS-1:0] bypass_slot,
    input  logic             [     RENAME_WIDTH-1:0] alloc_valid,
    input  obl_preg_t        [     RENAME_WIDTH-1:0] alloc_tag,
    input  logic             [       CKPT_COUNT-1:0] ckpt_save,
    input  obl_slot_t        [       CKPT_COUNT-1:0] ckpt_slot,
    input  logic                                     restore,
    input  obl_ckpt_t                                restore_ckpt,
    input  logic                                     flush,
    input  obl_free_t        [       FREE_WIDTH-1:0] release_tag,
    input  obl_free_t        [COMMIT_LOAD_LANES-1:0] retire_bypass,
    input  obl_preg_t        [     RENAME_LOADS-1:0] query_tag,
    input  logic             [             TAGS-1:0] producer_retire,
    input  logic             [            CKPTS-1:0] ckpt_resolve,
    output obl_share_count_t [     RENAME_LOADS-1:0] query_live,
    output obl_free_t        [       FREE_WIDTH-1:0] free_tag
);

  // Model counts are one bit wider than the counters, so a count that leaves
  // 0 to 7 shows instead of wrapping.
  typedef logic [SHARE_COUNT_W:0] model_count_t;

  // Unit under proof
  obl_share_counters #(
      .PREG_COUNT (TAGS),
      .SHARE_GROUP(TAGS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bypass_valid (bypass_valid),
      .bypass_tag   (bypass_tag),
      .bypass_slot  (bypass_slot),
      .alloc_valid  (alloc_valid),
      .alloc_tag    (alloc_tag),
      .ckpt_save    (ckpt_save),
      .ckpt_slot    (ckpt_slot),
      .restore      (restore),
      .restore_ckpt (restore_ckpt),
      .flush        (flush),
      .release_tag  (release_tag),
      .retire_bypass(retire_bypass),
      .query_tag    (query_tag),
      .query_live   (query_live),
      .free_tag     (free_tag)
  );

  // Model state per tag
  logic         [ TAGS-1:0]           mapped_q;
  logic         [ TAGS-1:0]           retired_q;
  model_count_t [ TAGS-1:0]           live_q;
  model_count_t [ TAGS-1:0]           unretired_q;
  logic         [CKPTS-1:0]           ckpt_valid_q;
  logic                               ckpt0_older_q;
  logic         [CKPTS-1:0][TAGS-1:0] young_q;
  model_count_t [CKPTS-1:0][TAGS-1:0] ckpt_unretired_q;

  // Events of this cycle per tag
  logic         [ TAGS-1:0]           alloc_now;
  obl_slot_t    [ TAGS-1:0]           alloc_slot;
  logic         [ TAGS-1:0]           alloc_twice;
  model_count_t [ TAGS-1:0]           bypass_count;
  model_count_t [CKPTS-1:0][TAGS-1:0] bypass_before;
  model_count_t [ TAGS-1:0]           commit_count;
  model_count_t [ TAGS-1:0]           release_count;
  logic         [ TAGS-1:0]           freed_now;
  logic         [ TAGS-1:0]           retired_now;
  logic                               group;

  assign group = |bypass_valid || |alloc_valid || |ckpt_save;

  always_comb begin
    alloc_now     = '0;
    alloc_slot    = '0;
    alloc_twice   = '0;
    bypass_count  = '0;
    bypass_before = '0;
    commit_count  = '0;
    release_count = '0;
    freed_now     = '0;
    for (int t = 0; t < TAGS; t++) begin
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (alloc_valid[k] && alloc_tag[k] == obl_preg_t'(t)) begin
          alloc_twice[t] = alloc_now[t];
          alloc_now[t]   = 1'b1;
          alloc_slot[t]  = obl_slot_t'(k);
        end
      end
      for (int r = 0; r < RENAME_LOADS; r++) begin
        if (bypass_valid[r] && bypass_tag[r] == obl_preg_t'(t)) begin
          bypass_count[t]++;
          for (int c = 0; c < CKPTS; c++) begin
            if (bypass_slot[r] < ckpt_slot[c]) begin
              bypass_before[c][t]++;
            end
          end
        end
      end
      for (int j = 0; j < COMMIT_LOAD_LANES; j++) begin
        if (retire_bypass[j].valid && retire_bypass[j].tag == obl_preg_t'(t)) begin
          commit_count[t]++;
        end
      end
      for (int j = 0; j < FREE_WIDTH; j++) begin
        if (release_tag[j].valid && release_tag[j].tag == obl_preg_t'(t)) begin
          release_count[t]++;
          // Extract sources commit as they release
          if (j >= RENAME_WIDTH) begin
            commit_count[t]++;
          end
        end
        if (free_tag[j].valid && free_tag[j].tag == obl_preg_t'(t)) begin
          freed_now[t] = 1'b1;
        end
      end
      retired_now[t] = retired_q[t] || producer_retire[t];
    end
  end

  // Checkpoint order. Of two valid checkpoints, one was saved first.
  logic [CKPTS-1:0] ckpt_younger_than_restored;

  always_comb begin
    for (int c = 0; c < CKPTS; c++) begin
      ckpt_younger_than_restored[c] = 1'b0;
      if (ckpt_valid_q[c] && obl_ckpt_t'(c) != restore_ckpt) begin
        ckpt_younger_than_restored[c] = (c == 1) == ckpt0_older_q;
      end
    end
  end

  // Model update. Retiring ops are older than every open branch, so their
  // commits and releases apply first, then the squash, flush or rename group.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mapped_q         <= '0;
      retired_q        <= '0;
      live_q           <= '0;
      unretired_q      <= '0;
      ckpt_valid_q     <= '0;
      ckpt0_older_q    <= 1'b0;
      young_q          <= '0;
      ckpt_unretired_q <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        model_count_t live_after;
        model_count_t unretired_after;
        model_count_t [CKPTS-1:0] ckpt_after;
        live_after = live_q[t] - release_count[t];
        unretired_after = unretired_q[t] - commit_count[t];
        for (int c = 0; c < CKPTS; c++) begin
          ckpt_after[c] = ckpt_unretired_q[c][t] - commit_count[t];
        end

        retired_q[t] <= retired_now[t];
        live_q[t]    <= live_after;
        unretired_q[t]    <= unretired_after;
        for (int c = 0; c < CKPTS; c++) begin
          ckpt_unretired_q[c][t] <= ckpt_after[c];
        end
        if (freed_now[t]) begin
          mapped_q[t] <= 1'b0;
        end

        if (flush) begin
          // Everything not retired is discarded
          live_q[t] <= live_after - unretired_after;
          unretired_q[t] <= '0;
          if (!retired_now[t]) begin
            mapped_q[t] <= 1'b0;
          end
          for (int c = 0; c < CKPTS; c++) begin
            young_q[c][t] <= 1'b0;
          end
        end else if (restore) begin
          live_q[t] <= live_after - unretired_after + ckpt_after[restore_ckpt];
          unretired_q[t] <= ckpt_after[restore_ckpt];
          if (young_q[restore_ckpt][t]) begin
            mapped_q[t] <= 1'b0;
          end
          for (int c = 0; c < CKPTS; c++) begin
            if (obl_ckpt_t'(c) == restore_ckpt || ckpt_younger_than_restored[c]) begin
              young_q[c][t] <= 1'b0;
            end
          end
        end else if (alloc_now[t]) begin
          mapped_q[t]  <= 1'b1;
          retired_q[t] <= 1'b0;
          live_q[t]    <= model_count_t'(1) + bypass_count[t];
          unretired_q[t]    <= bypass_count[t];
          for (int c = 0; c < CKPTS; c++) begin
            if (ckpt_save[c]) begin
              young_q[c][t]          <= ckpt_slot[c] < alloc_slot[t];
              ckpt_unretired_q[c][t] <= bypass_before[c][t];
            end else begin
              young_q[c][t] <= ckpt_valid_q[c];
            end
          end
        end else begin
          live_q[t] <= live_after + bypass_count[t];
          unretired_q[t] <= unretired_after + bypass_count[t];
          for (int c = 0; c < CKPTS; c++) begin
            if (ckpt_save[c]) begin
              young_q[c][t]          <= 1'b0;
              ckpt_unretired_q[c][t] <= unretired_after + bypass_before[c][t];
            end
          end
        end

        // A branch that resolves no longer squashes the mappings behind it
        for (int c = 0; c < CKPTS; c++) begin
          if (ckpt_resolve[c] && !flush && !restore) begin
            young_q[c][t] <= 1'b0;
          end
        end
      end

      if (flush) begin
        ckpt_valid_q <= '0;
      end else if (restore) begin
        for (int c = 0; c < CKPTS; c++) begin
          if (obl_ckpt_t'(c) == restore_ckpt || ckpt_younger_than_restored[c]) begin
            ckpt_valid_q[c] <= 1'b0;
          end
        end
      end else begin
        for (int c = 0; c < CKPTS; c++) begin
          if (ckpt_save[c]) begin
            ckpt_valid_q[c] <= 1'b1;
          end else if (ckpt_resolve[c]) begin
            ckpt_valid_q[c] <= 1'b0;
          end
        end
        // A checkpoint saved while the other is open is the younger one
        if (ckpt_save[0] && ckpt_save[1]) begin
          ckpt0_older_q <= ckpt_slot[0] < ckpt_slot[1];
        end else if (ckpt_save[0]) begin
          ckpt0_older_q <= !ckpt_valid_q[1] || ckpt_resolve[1];
        end else if (ckpt_save[1]) begin
          ckpt0_older_q <= ckpt_valid_q[0] && !ckpt_resolve[0];
        end
      end
    end
  end

  // Environment rules
  logic env_ok;

  function automatic logic tag_ok(obl_preg_t tag);
    return tag < obl_preg_t'(TAGS);
  endfunction

  always_comb begin
    env_ok = 1'b1;

    // Tags and checkpoints in range
    for (int r = 0; r < RENAME_LOADS; r++) begin
      env_ok &= tag_ok(query_tag[r]);
      if (bypass_valid[r]) begin
        env_ok &= tag_ok(bypass_tag[r]) && bypass_slot[r] < obl_slot_t'(RENAME_WIDTH);
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      if (alloc_valid[k]) env_ok &= tag_ok(alloc_tag[k]);
    end
    for (int j = 0; j < FREE_WIDTH; j++) begin
      if (release_tag[j].valid) env_ok &= tag_ok(release_tag[j].tag);
    end
    for (int j = 0; j < COMMIT_LOAD_LANES; j++) begin
      if (retire_bypass[j].valid) env_ok &= tag_ok(retire_bypass[j].tag);
    end
    env_ok &= ckpt_save[CKPT_COUNT-1:CKPTS] == '0;
    if (restore) begin
      env_ok &= restore_ckpt < obl_ckpt_t'(CKPTS) && ckpt_valid_q[restore_ckpt[0]];
    end

    // No rename group in a squash or flush cycle, and no branch resolves then
    if (restore || flush) begin
      env_ok &= !group && ckpt_resolve == '0;
    end

    // Group shape: one op per slot, a branch on a slot of its own, a free
    // checkpoint per branch, and the producer ahead of its bypassing load
    for (int c = 0; c < CKPTS; c++) begin
      if (ckpt_save[c]) begin
        env_ok &= !ckpt_valid_q[c] && !ckpt_resolve[c] && ckpt_slot[c] < obl_slot_t'(RENAME_WIDTH);
        for (int r = 0; r < RENAME_LOADS; r++) begin
          if (bypass_valid[r]) env_ok &= bypass_slot[r] != ckpt_slot[c];
        end
      end
      if (ckpt_resolve[c]) env_ok &= ckpt_valid_q[c];
    end
    if (ckpt_save[0] && ckpt_save[1]) env_ok &= ckpt_slot[0] != ckpt_slot[1];
    for (int r = 0; r < RENAME_LOADS; r++) begin
      for (int q = r + 1; q < RENAME_LOADS; q++) begin
        if (bypass_valid[r] && bypass_valid[q]) env_ok &= bypass_slot[r] != bypass_slot[q];
      end
    end

    for (int t = 0; t < TAGS; t++) begin
      // Allocation takes a tag from the free list
      if (alloc_now[t]) begin
        env_ok &= !mapped_q[t] && !alloc_twice[t];
      end

      // A bypass shares a live tag and stays within 7 references
      if (bypass_count[t] != '0) begin
        if (alloc_now[t]) begin
          for (int r = 0; r < RENAME_LOADS; r++) begin
            if (bypass_valid[r] && bypass_tag[r] == obl_preg_t'(t)) begin
              env_ok &= bypass_slot[r] > alloc_slot[t];
            end
          end
        end else begin
          env_ok &= mapped_q[t] && live_q[t] != '0 &&
              live_q[t] + bypass_count[t] <= model_count_t'(SHARE_LIVE_MAX);
        end
      end

      // Retire is in order, behind the producer and ahead of every open branch
      if (producer_retire[t]) begin
        env_ok &= mapped_q[t];
        for (int c = 0; c < CKPTS; c++) begin
          env_ok &= !(ckpt_valid_q[c] && young_q[c][t]);
        end
      end
      if (commit_count[t] != '0) begin
        env_ok &= mapped_q[t] && retired_now[t] && commit_count[t] <= unretired_q[t];
        for (int c = 0; c < CKPTS; c++) begin
          if (ckpt_valid_q[c]) env_ok &= commit_count[t] <= ckpt_unretired_q[c][t];
        end
      end

      // A release drops a mapping or a retired reference still held
      if (release_count[t] != '0) begin
        env_ok &= mapped_q[t] && retired_now[t] &&
            release_count[t] <= live_q[t] - (unretired_q[t] - commit_count[t]);
      end
    end
  end

  m_environment :
  assume property (@(posedge clk_i) !rst_ni || env_ok);

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // Counts against the model
  obl_share_count_t [CKPTS-1:0][TAGS-1:0] ckpt_row;
  logic             [ TAGS-1:0]           count_ok;
  logic             [ TAGS-1:0]           free_ok;
  logic             [ TAGS-1:0]           state_ok;
  logic             [ TAGS-1:0]           model_ok;

  // Renamed count a restore of each checkpoint would give
  always_comb begin
    for (int c = 0; c < CKPTS; c++) begin
      for (int t = 0; t < TAGS; t++) begin
        ckpt_row[c][t] = u_dut.g_group[0].u_group.ckpt_renamed_q[c][t];
        for (int r = 0; r < RENAME_LOADS; r++) begin
          if (u_dut.ckpt_bypass_q[c][r].valid &&
              u_dut.ckpt_bypass_q[c][r].tag == obl_preg_t'(t)) begin
            ckpt_row[c][t]++;
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      obl_share_count_t renamed;
      obl_share_count_t released;
      obl_share_count_t committed;
      logic             dead;
      renamed = u_dut.renamed_q[t];
      released = u_dut.released_q[t];
      committed = u_dut.committed_q[t];
      dead = mapped_q[t] && live_q[t] == '0;

      // Live and unretired counts of every mapped tag
      count_ok[t] = !mapped_q[t] ||
          (obl_share_count_t'(1) + renamed - released == obl_share_count_t'(live_q[t]) &&
           renamed - committed == obl_share_count_t'(unretired_q[t]));

      // A tag is returned when, and only when, its last reference is gone: in
      // the cycle after the release that removed it, or from the pending
      // vector after a squash or flush removed it.
      free_ok[t] = (!freed_now[t] || dead) && (!dead || (freed_now[t] != u_dut.pending_q[t])) &&
          (dead || !u_dut.pending_q[t]);

      // Inductive strengthening
      // A tag on the free list rests at live count 0 or 1 with nothing
      // unretired, a mapping whose producer has not retired has had no
      // release, and each open checkpoint row gives the model's count.
      state_ok[t] = 1'b1;
      if (!mapped_q[t]) begin
        state_ok[t] = renamed == committed &&
            (released == committed || released == committed + obl_share_count_t'(1));
      end else if (!retired_q[t]) begin
        state_ok[t] = released == committed;
      end
      for (int c = 0; c < CKPTS; c++) begin
        if (ckpt_valid_q[c]) begin
          if (!mapped_q[t] || young_q[c][t]) begin
            state_ok[t] &= ckpt_row[c][t] == committed;
          end else begin
            state_ok[t] &= ckpt_row[c][t] - committed == obl_share_count_t'(ckpt_unretired_q[c][t]);
          end
        end
      end

      model_ok[t] = live_q[t] <= model_count_t'(SHARE_LIVE_MAX) && unretired_q[t] <= live_q[t];
      if (!retired_q[t]) begin
        model_ok[t] &= live_q[t] - unretired_q[t] == model_count_t'(1);
      end
      for (int c = 0; c < CKPTS; c++) begin
        if (young_q[c][t]) begin
          model_ok[t] &= ckpt_valid_q[c] && !retired_q[t];
        end else if (ckpt_valid_q[c]) begin
          model_ok[t] &= ckpt_unretired_q[c][t] <= unretired_q[t];
        end
      end
      // Of two open checkpoints, the older one holds no more references, and
      // a mapping the younger one squashes is squashed by the older one too
      if (ckpt_valid_q == '1) begin
        if (ckpt0_older_q) begin
          model_ok[t] &= (!young_q[1][t] || young_q[0][t]) &&
              (young_q[0][t] || young_q[1][t] || ckpt_unretired_q[0][t] <= ckpt_unretired_q[1][t]);
        end else begin
          model_ok[t] &= (!young_q[0][t] || young_q[1][t]) &&
              (young_q[0][t] || young_q[1][t] || ckpt_unretired_q[1][t] <= ckpt_unretired_q[0][t]);
        end
      end
      model_ok[t] |= !mapped_q[t];
    end
  end

`ifdef FORMAL
  a_counts :
  assert property (@(posedge clk_i) !rst_ni || &count_ok);

  a_free :
  assert property (@(posedge clk_i) !rst_ni || &free_ok);

  a_state :
  assert property (@(posedge clk_i) !rst_ni || &state_ok);

  a_model :
  assert property (@(posedge clk_i) !rst_ni || &model_ok);
`else
  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    a_counts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mapped_q[t] |->
      obl_share_count_t'(1) + u_dut.renamed_q[t] - u_dut.released_q[t] ==
      obl_share_count_t'(live_q[t]) &&
      u_dut.renamed_q[t] - u_dut.committed_q[t] == obl_share_count_t'(unretired_q[t]));

    a_free_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      freed_now[t] |-> mapped_q[t] && live_q[t] == '0);

    a_dead_returned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      mapped_q[t] && live_q[t] == '0 |-> freed_now[t] != u_dut.pending_q[t]);

    a_pending_dead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.pending_q[t] |-> mapped_q[t] && live_q[t] == '0);

    a_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok[t] && model_ok[t]);
  end
`endif

  // A squash frees a tag through the pending vector
  c_orphan :
  cover property (@(posedge clk_i) rst_ni && freed_now[0] && !$past(
      release_tag[0].valid
  ) && $past(
      u_dut.pending_q[0]
  ));

  // A restore brings back a bypass of the branch's own group
  c_restore_side :
  cover property (@(posedge clk_i) rst_ni && restore &&
                  u_dut.ckpt_bypass_q[restore_ckpt[0]][0].valid &&
                  mapped_q[1] && live_q[1] == model_count_t'(3));

endmodule
