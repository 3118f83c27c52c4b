// Random core and rename stimulus for the sharing counter proof harness, run under Verilator

module obl_share_counters_formal_sim;
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned TAGS = 4;
  localparam int unsigned CKPTS = 2;

  logic                                     clk_i;
  logic                                     rst_ni;
  logic             [     RENAME_LOADS-1:0] bypass_valid;
  obl_preg_t        [     RENAME_LOADS-1:0] bypass_tag;
  obl_slot_t        [     RENAME_LOADS-1:0] bypass_slot;
  logic             [     RENAME_WIDTH-1:0] alloc_valid;
  obl_preg_t        [     RENAME_WIDTH-1:0] alloc_tag;
  logic             [       CKPT_COUNT-1:0] ckpt_save;
  obl_slot_t        [       CKPT_COUNT-1:0] ckpt_slot;
  logic                                     restore;
  obl_ckpt_t                                restore_ckpt;
  logic                                     flush;
  obl_free_t        [       FREE_WIDTH-1:0] release_tag;
  obl_free_t        [COMMIT_LOAD_LANES-1:0] retire_bypass;
  obl_preg_t        [     RENAME_LOADS-1:0] query_tag;
  logic             [             TAGS-1:0] producer_retire;
  logic             [            CKPTS-1:0] ckpt_resolve;
  obl_share_count_t [     RENAME_LOADS-1:0] query_live;
  obl_free_t        [       FREE_WIDTH-1:0] free_tag;

  obl_share_counters_formal #(
      .TAGS (TAGS),
      .CKPTS(CKPTS)
  ) u_harness (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bypass_valid   (bypass_valid),
      .bypass_tag     (bypass_tag),
      .bypass_slot    (bypass_slot),
      .alloc_valid    (alloc_valid),
      .alloc_tag      (alloc_tag),
      .ckpt_save      (ckpt_save),
      .ckpt_slot      (ckpt_slot),
      .restore        (restore),
      .restore_ckpt   (restore_ckpt),
      .flush          (flush),
      .release_tag    (release_tag),
      .retire_bypass  (retire_bypass),
      .query_tag      (query_tag),
      .producer_retire(producer_retire),
      .ckpt_resolve   (ckpt_resolve),
      .query_live     (query_live),
      .free_tag       (free_tag)
  );

  initial begin
    clk_i = 1'b0;
    #2;
    forever #1 clk_i = ~clk_i;
  end

  // Events seen, so a pass shows the cases were reached
  int unsigned frees;
  int unsigned orphans;
  int unsigned restores;
  int unsigned flushes;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int j = 0; j < FREE_WIDTH; j++) begin
        if (free_tag[j].valid) frees++;
      end
      orphans += $countones(u_harness.u_dut.orphan);
      if (restore) restores++;
      if (flush) flushes++;
    end
  end

  function automatic int pick_tag(logic [TAGS-1:0] allowed);
    int start;
    start = $urandom_range(TAGS - 1);
    for (int i = 0; i < TAGS; i++) begin
      if (allowed[(start+i)%TAGS]) return (start + i) % TAGS;
    end
    return -1;
  endfunction

  initial begin
    int unsigned                    since_reset;
    int                             commit_left [TAGS];
    int                             release_left[TAGS];
    int                             bypass_room [TAGS];
    int                             alloc_slot  [TAGS];
    logic        [        TAGS-1:0] allowed;
    logic        [RENAME_WIDTH-1:0] slot_used;
    int                             tag;
    int                             slot;

    bypass_valid    = '0;
    bypass_tag      = '0;
    bypass_slot     = '0;
    alloc_valid     = '0;
    alloc_tag       = '0;
    ckpt_save       = '0;
    ckpt_slot       = '0;
    restore         = 1'b0;
    restore_ckpt    = '0;
    flush           = 1'b0;
    release_tag     = '0;
    retire_bypass   = '0;
    query_tag       = '0;
    producer_retire = '0;
    ckpt_resolve    = '0;
    since_reset     = 0;
    frees           = 0;
    orphans         = 0;
    restores        = 0;
    flushes         = 0;

    rst_ni          = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);

      since_reset++;
      rst_ni = !(since_reset > 500 && $urandom_range(499) == 0);
      if (!rst_ni) since_reset = 0;

      bypass_valid    = '0;
      alloc_valid     = '0;
      ckpt_save       = '0;
      restore         = 1'b0;
      flush           = 1'b0;
      release_tag     = '0;
      retire_bypass   = '0;
      producer_retire = '0;
      ckpt_resolve    = '0;
      for (int r = 0; r < RENAME_LOADS; r++) begin
        query_tag[r] = obl_preg_t'($urandom_range(TAGS - 1));
      end

      // Squash or flush
      if ($urandom_range(59) == 0) begin
        flush = 1'b1;
      end else if ($urandom_range(11) == 0 && u_harness.ckpt_valid_q != '0) begin
        restore      = 1'b1;
        restore_ckpt = obl_ckpt_t'(u_harness.ckpt_valid_q[0] ? 0 : 1);
        if (u_harness.ckpt_valid_q == '1 && $urandom_range(1) == 0) begin
          restore_ckpt = obl_ckpt_t'(1 - restore_ckpt);
        end
      end

      // Retire: producers, then committed references, then releases
      for (int t = 0; t < TAGS; t++) begin
        logic older_than_branches;
        older_than_branches = 1'b1;
        for (int c = 0; c < CKPTS; c++) begin
          if (u_harness.ckpt_valid_q[c] && u_harness.young_q[c][t]) older_than_branches = 1'b0;
        end
        if (u_harness.mapped_q[t] && !u_harness.retired_q[t] && older_than_branches &&
            $urandom_range(
                2
            ) == 0) begin
          producer_retire[t] = 1'b1;
        end
        commit_left[t] = 0;
        if (u_harness.mapped_q[t] && (u_harness.retired_q[t] || producer_retire[t])) begin
          commit_left[t] = int'(u_harness.unretired_q[t]);
          for (int c = 0; c < CKPTS; c++) begin
            if (u_harness.ckpt_valid_q[c] &&
                int'(u_harness.ckpt_unretired_q[c][t]) < commit_left[t]) begin
              commit_left[t] = int'(u_harness.ckpt_unretired_q[c][t]);
            end
          end
        end
      end
      for (int j = 0; j < COMMIT_LOAD_LANES; j++) begin
        for (int t = 0; t < TAGS; t++) allowed[t] = commit_left[t] > 0;
        tag = pick_tag(allowed);
        if (tag >= 0 && $urandom_range(2) == 0) begin
          retire_bypass[j] = '{valid: 1'b1, tag: obl_preg_t'(tag)};
          commit_left[tag]--;
        end
      end
      for (int t = 0; t < TAGS; t++) begin
        release_left[t] = 0;
        if (u_harness.mapped_q[t] && (u_harness.retired_q[t] || producer_retire[t])) begin
          release_left[t] = int'(u_harness.live_q[t]) - int'(u_harness.unretired_q[t]);
          for (int j = 0; j < COMMIT_LOAD_LANES; j++) begin
            if (retire_bypass[j].valid && retire_bypass[j].tag == obl_preg_t'(t)) begin
              release_left[t]++;
            end
          end
        end
      end
      for (int j = 0; j < FREE_WIDTH; j++) begin
        if ($urandom_range(3) != 0) continue;
        if (j >= RENAME_WIDTH) begin
          // An extract source commits and releases together
          for (int t = 0; t < TAGS; t++) allowed[t] = commit_left[t] > 0;
          tag = pick_tag(allowed);
          if (tag >= 0) begin
            release_tag[j] = '{valid: 1'b1, tag: obl_preg_t'(tag)};
            commit_left[tag]--;
          end
        end else begin
          for (int t = 0; t < TAGS; t++) allowed[t] = release_left[t] > 0;
          tag = pick_tag(allowed);
          if (tag >= 0) begin
            release_tag[j] = '{valid: 1'b1, tag: obl_preg_t'(tag)};
            release_left[tag]--;
          end
        end
      end

      // Rename group
      if (!flush && !restore && $urandom_range(1) == 0) begin
        slot_used = '0;
        for (int t = 0; t < TAGS; t++) begin
          alloc_slot[t]  = -1;
          bypass_room[t] = 0;
          if (u_harness.mapped_q[t] && u_harness.live_q[t] != '0) begin
            bypass_room[t] = SHARE_LIVE_MAX - int'(u_harness.live_q[t]);
          end
        end
        for (int k = 0; k < RENAME_WIDTH; k++) begin
          for (int t = 0; t < TAGS; t++) allowed[t] = !u_harness.mapped_q[t] && alloc_slot[t] < 0;
          tag = pick_tag(allowed);
          if (tag >= 0 && $urandom_range(3) == 0) begin
            alloc_valid[k]   = 1'b1;
            alloc_tag[k]     = obl_preg_t'(tag);
            alloc_slot[tag]  = k;
            bypass_room[tag] = SHARE_LIVE_MAX - 1;
          end
        end
        for (int r = 0; r < RENAME_LOADS; r++) begin
          slot = $urandom_range(RENAME_WIDTH - 1);
          if (slot_used[slot] || $urandom_range(1) == 0) continue;
          for (int t = 0; t < TAGS; t++) begin
            allowed[t] = bypass_room[t] > 0 &&
                (u_harness.mapped_q[t] || (alloc_slot[t] >= 0 && alloc_slot[t] < slot));
          end
          tag = pick_tag(allowed);
          if (tag >= 0) begin
            bypass_valid[r] = 1'b1;
            bypass_tag[r]   = obl_preg_t'(tag);
            bypass_slot[r]  = obl_slot_t'(slot);
            slot_used[slot] = 1'b1;
            bypass_room[tag]--;
          end
        end
        for (int c = 0; c < CKPTS; c++) begin
          slot = $urandom_range(RENAME_WIDTH - 1);
          if (!u_harness.ckpt_valid_q[c] && !slot_used[slot] && $urandom_range(2) == 0) begin
            ckpt_save[c]    = 1'b1;
            ckpt_slot[c]    = obl_slot_t'(slot);
            slot_used[slot] = 1'b1;
          end
        end
      end

      // Branches that resolve without a squash
      if (!flush && !restore) begin
        for (int c = 0; c < CKPTS; c++) begin
          if (u_harness.ckpt_valid_q[c] && !ckpt_save[c] && $urandom_range(15) == 0) begin
            ckpt_resolve[c] = 1'b1;
          end
        end
      end
    end

    $display("PASS sharing counters, %0d cycles, %0d frees, %0d orphans, %0d restores, %0d flushes",
             CYCLES, frees, orphans, restores, flushes);
    $finish;
  end

endmodule
