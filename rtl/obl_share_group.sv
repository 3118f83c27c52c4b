// Sharing counters of one group of physical registers
//
// Holds renamed, released and committed for GROUP_SIZE registers and their
// renamed value in every checkpoint. The parent decodes the tags once and
// hands each register its event bits. Hierarchical synthesis maps each group
// on its own, and these small runs take far less time than one run over all
// 384 registers.

module obl_share_group
  import obl_pkg::*;
  import obl_bypass_rename_pkg::*;
#(
    parameter int unsigned CKPT_COUNT = obl_pkg::CKPT_COUNT,
    parameter int unsigned GROUP_SIZE = 32
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                flush,
    input  logic                                                restore,
    input  obl_ckpt_t                                           restore_ckpt,
    input  logic             [CKPT_COUNT-1:0]                   ckpt_save,
    input  logic             [GROUP_SIZE-1:0]                   alloc_hit,
    input  logic             [GROUP_SIZE-1:0][RENAME_LOADS-1:0] bypass_hit,
    input  logic             [GROUP_SIZE-1:0][RENAME_LOADS-1:0] restore_hit,
    input  logic             [GROUP_SIZE-1:0][  FREE_WIDTH-1:0] release_hit,
    input  logic             [GROUP_SIZE-1:0][  FREE_WIDTH-1:0] commit_hit,
    output obl_share_count_t [GROUP_SIZE-1:0]                   renamed_q,
    output obl_share_count_t [GROUP_SIZE-1:0]                   released_q,
    output obl_share_count_t [GROUP_SIZE-1:0]                   committed_q,
    output logic             [GROUP_SIZE-1:0]                   zero_next,
    output logic             [GROUP_SIZE-1:0]                   orphan
);

  obl_share_count_t [CKPT_COUNT-1:0][GROUP_SIZE-1:0] ckpt_renamed_q;
  obl_share_count_t [GROUP_SIZE-1:0]                 renamed_d;
  obl_share_count_t [GROUP_SIZE-1:0]                 released_d;
  obl_share_count_t [GROUP_SIZE-1:0]                 committed_d;
  logic             [GROUP_SIZE-1:0]                 counters_en;

  function automatic obl_share_count_t count_ones(logic [FREE_WIDTH-1:0] bits);
    obl_share_count_t count;
    count = '0;
    for (int i = 0; i < FREE_WIDTH; i++) begin
      count += obl_share_count_t'(bits[i]);
    end
    return count;
  endfunction

  // Next counts. A new mapping starts with live count 1 by copying renamed
  // into released and committed.
  always_comb begin
    for (int g = 0; g < GROUP_SIZE; g++) begin
      obl_share_count_t renamed_add;
      obl_share_count_t released_add;
      obl_share_count_t committed_add;
      obl_share_count_t restored;
      obl_share_count_t renamed_base;
      obl_share_count_t held_base;
      obl_share_count_t live_now;
      obl_share_count_t live_next;

      renamed_add = count_ones(FREE_WIDTH'(bypass_hit[g]));
      released_add = count_ones(release_hit[g]);
      committed_add = count_ones(commit_hit[g]);
      restored = ckpt_renamed_q[restore_ckpt][g] + count_ones(FREE_WIDTH'(restore_hit[g]));

      released_d[g] = (alloc_hit[g] ? renamed_q[g] : released_q[g]) + released_add;
      committed_d[g] = (alloc_hit[g] ? renamed_q[g] : committed_q[g]) + committed_add;
      if (flush) begin
        renamed_base = committed_d[g];
      end else if (restore) begin
        renamed_base = restored;
      end else begin
        renamed_base = renamed_q[g];
      end
      renamed_d[g] = renamed_base + renamed_add;

      // Zero test without this cycle's bypasses and allocations, which come
      // late from the RN2 decision. A bypass reaches the free decision through
      // a tag compare instead. An allocated register is never released in the
      // same cycle, and its old counters never make it an orphan: a freed
      // register has live count 0 and one not mapped since reset has live
      // count 1 with all counters at 0.
      if (flush) begin
        held_base = committed_q[g] + committed_add;
      end else if (restore) begin
        held_base = restored;
      end else begin
        held_base = renamed_q[g];
      end
      live_now = obl_share_count_t'(1) + renamed_q[g] - released_q[g];
      live_next = obl_share_count_t'(1) + held_base - released_q[g] - released_add;
      zero_next[g] = live_next == '0;
      orphan[g] = (flush || restore) && live_now != '0 && zero_next[g] && released_add == '0;
      counters_en[g] = flush || restore || alloc_hit[g] || renamed_add != '0 ||
                       released_add != '0 || committed_add != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renamed_q   <= '0;
      released_q  <= '0;
      committed_q <= '0;
    end else begin
      for (int g = 0; g < GROUP_SIZE; g++) begin
        if (counters_en[g]) begin
          renamed_q[g]   <= renamed_d[g];
          released_q[g]  <= released_d[g];
          committed_q[g] <= committed_d[g];
        end
      end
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
