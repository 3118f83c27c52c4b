// Sharing counters of one group of physical registers
//
// Holds renamed, released and committed for GROUP_SIZE registers and their
// renamed value in every checkpoint. The parent decodes each tag into a member
// one-hot shared by all groups and a group select, and it counts repeated tags
// of a lane family once, on the last lane of each tag. A register then takes
// its event count as an OR over the lanes instead of adding one bit per lane.
// Hierarchical synthesis maps each group on its own, and these small runs take
// far less time than one run over all 384 registers.

module obl_share_group
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned CKPT_COUNT   = obl_pkg::CKPT_COUNT,
    parameter int unsigned GROUP_SIZE   = 32,
    parameter int unsigned COMMIT_LANES = COMMIT_LOAD_LANES + FREE_WIDTH - RENAME_WIDTH
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      flush,
    input  logic                                                      restore,
    input  logic             [$clog2(CKPT_COUNT)-1:0]                 restore_ckpt,
    input  logic             [        CKPT_COUNT-1:0]                 ckpt_save,
    input  logic             [      RENAME_WIDTH-1:0]                 alloc_select,
    input  logic             [      RENAME_WIDTH-1:0][GROUP_SIZE-1:0] alloc_member,
    input  logic             [      RENAME_LOADS-1:0]                 bypass_select,
    input  logic             [      RENAME_LOADS-1:0][GROUP_SIZE-1:0] bypass_member,
    input  obl_share_count_t [      RENAME_LOADS-1:0]                 restore_count,
    input  logic             [      RENAME_LOADS-1:0][GROUP_SIZE-1:0] restore_member,
    input  obl_share_count_t [        FREE_WIDTH-1:0]                 release_count,
    input  logic             [        FREE_WIDTH-1:0][GROUP_SIZE-1:0] release_member,
    input  obl_share_count_t [      COMMIT_LANES-1:0]                 commit_count,
    input  logic             [      COMMIT_LANES-1:0][GROUP_SIZE-1:0] commit_member,
    input  logic             [      RENAME_LOADS-1:0][GROUP_SIZE-1:0] query_member,
    output obl_share_count_t [        GROUP_SIZE-1:0]                 renamed_q,
    output obl_share_count_t [        GROUP_SIZE-1:0]                 released_q,
    output obl_share_count_t [        GROUP_SIZE-1:0]                 committed_q,
    output obl_share_count_t [      RENAME_LOADS-1:0]                 query_live,
    output logic             [        FREE_WIDTH-1:0]                 release_zero,
    output logic             [        GROUP_SIZE-1:0]                 orphan
);

  obl_share_count_t [CKPT_COUNT-1:0][GROUP_SIZE-1:0] ckpt_renamed_q;
  obl_share_count_t [GROUP_SIZE-1:0]                 renamed_d;
  obl_share_count_t [GROUP_SIZE-1:0]                 released_d;
  obl_share_count_t [GROUP_SIZE-1:0]                 committed_d;
  obl_share_count_t [GROUP_SIZE-1:0]                 live;
  logic             [GROUP_SIZE-1:0]                 zero_next;

  function automatic obl_share_count_t count_ones(logic [RENAME_LOADS-1:0] bits);
    obl_share_count_t count;
    count = '0;
    for (int i = 0; i < RENAME_LOADS; i++) begin
      count += obl_share_count_t'(bits[i]);
    end
    return count;
  endfunction

  // Live counts for the RN2 decision. They come from the registers alone and
  // are kept out of the block below, whose inputs arrive late. A query member
  // one-hot picks its register, and the parent picks the group.
  always_comb begin
    for (int g = 0; g < GROUP_SIZE; g++) begin
      live[g] = obl_share_count_t'(1) + renamed_q[g] - released_q[g];
    end
    query_live = '0;
    for (int r = 0; r < RENAME_LOADS; r++) begin
      for (int g = 0; g < GROUP_SIZE; g++) begin
        query_live[r] |= query_member[r][g] ? live[g] : '0;
      end
    end
  end

  // Next counts. A new mapping starts with live count 1 by copying renamed
  // into released and committed.
  always_comb begin
    for (int g = 0; g < GROUP_SIZE; g++) begin
      logic                                alloc_hit;
      logic             [RENAME_LOADS-1:0] bypass_hit;
      obl_share_count_t                    renamed_add;
      obl_share_count_t                    restore_add;
      obl_share_count_t                    released_add;
      obl_share_count_t                    committed_add;
      obl_share_count_t                    restored;
      obl_share_count_t                    released_sum;
      obl_share_count_t                    committed_sum;
      obl_share_count_t                    renamed_base;

      // Lane events. Only the last lane of a tag carries a count, so at most
      // one lane of a family is nonzero for this register.
      alloc_hit = 1'b0;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        alloc_hit |= alloc_select[k] && alloc_member[k][g];
      end
      for (int r = 0; r < RENAME_LOADS; r++) begin
        bypass_hit[r] = bypass_select[r] && bypass_member[r][g];
      end
      renamed_add = count_ones(bypass_hit);
      restore_add = '0;
      for (int r = 0; r < RENAME_LOADS; r++) begin
        restore_add |= restore_member[r][g] ? restore_count[r] : '0;
      end
      released_add = '0;
      for (int j = 0; j < FREE_WIDTH; j++) begin
        released_add |= release_member[j][g] ? release_count[j] : '0;
      end
      committed_add = '0;
      for (int j = 0; j < COMMIT_LANES; j++) begin
        committed_add |= commit_member[j][g] ? commit_count[j] : '0;
      end

      // An allocated register is never released or committed in the same
      // cycle, so its new counts take renamed alone. A squash or flush cycle
      // has no rename group, so the renamed base needs no allocation either.
      restored = ckpt_renamed_q[restore_ckpt][g] + restore_add;
      released_sum = released_q[g] + released_add;
      committed_sum = committed_q[g] + committed_add;
      released_d[g] = alloc_hit ? renamed_q[g] : released_sum;
      committed_d[g] = alloc_hit ? renamed_q[g] : committed_sum;
      if (flush) begin
        renamed_base = committed_sum;
      end else if (restore) begin
        renamed_base = restored;
      end else begin
        renamed_base = renamed_q[g];
      end
      renamed_d[g] = renamed_base + renamed_add;

      // Zero test without this cycle's bypasses and allocations, which come
      // late from the RN2 decision. A bypass reaches the free decision through
      // a tag compare instead. The live count after the cycle is
      // 1 + renamed_base - released_sum, so it is zero when renamed_base + 1
      // equals released_sum. A freed register has live count 0 and one not
      // mapped since reset has live count 1 with all counters at 0, so the old
      // counters of an allocated register never make it an orphan.
      zero_next[g] = renamed_base + obl_share_count_t'(1) == released_sum;
      orphan[g] = (flush || restore) && live[g] != '0 && zero_next[g] && released_add == '0;
    end
  end

  // Zero test of each release lane's register
  always_comb begin
    release_zero = '0;
    for (int j = 0; j < FREE_WIDTH; j++) begin
      for (int g = 0; g < GROUP_SIZE; g++) begin
        release_zero[j] |= release_member[j][g] && zero_next[g];
      end
    end
  end

  // The counters load every cycle. With no event the next counts equal the
  // current ones, and an enable would only add a mux to every counter bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renamed_q   <= '0;
      released_q  <= '0;
      committed_q <= '0;
    end else begin
      renamed_q   <= renamed_d;
      released_q  <= released_d;
      committed_q <= committed_d;
    end
  end

  // Checkpoint rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ckpt_renamed_q <= '0;
    end else begin
      for (int c = 0; c < CKPT_COUNT; c++) begin
        if (ckpt_save[c]) begin
          ckpt_renamed_q[c] <= renamed_q;
        end
      end
    end
  end

endmodule
