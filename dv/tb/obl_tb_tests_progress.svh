// Progress of the oldest op against a remote writer and against an L1 that takes lines back

// Each round renames, behind a fence, a target load of a granule that no other op touches, an ALU
// op and a load of another line. Whenever the target reads its granule in LD1 and hits, the L1
// model presents an invalidation report of the line in the next cycle. The remote write of the
// whole granule is performed at the edge where the report is taken, so reads see it from the
// cycle after, and the line leaves L1 with the report. The stamp then sends the load to
// re-execution, which refills the line and reads the new value, so the load is flushed for the
// mismatch, or for the miss when it is not the oldest op. The refetched load is performed at
// commit and never reads L1 in the load pipe, so it retires after that one flush. +WRITER_STOP=n
// stops the writer after n writes per round, and +CROSS=1 moves each target across a granule,
// with the writer on its low granule.
class obl_tb_test_oldest_load_progress extends obl_tb_test;
  localparam int ROUNDS = 4;
  localparam int MARK_TARGET = 51;
  localparam int MARK_OTHER = 52;

  // A round of flush and refetch takes well under 100 cycles here: the flush, up to 24 cycles of
  // rename hold for training, rename, the load pipe, a fill of up to 30 cycles at re-execution
  // and C1 to C8. The refetched load then waits in C4 for an empty pipeline and SB and reads the
  // commit port, after another fill at most. So one flush fits inside 400 cycles, and the cycle
  // bound also catches a load that stops without being flushed.
  localparam int FLUSH_BOUND = 1;
  localparam int CYCLE_BOUND = 400;

  int              writer_stop = -1;
  int              crossing;
  int              built;
  longint unsigned target_va[ROUNDS];
  longint unsigned target_pa[ROUNDS];
  obl_size_e       target_size[ROUNDS];
  bit              writer_on[ROUNDS];
  bit              gave_up[ROUNDS];
  int              writes[ROUNDS];
  int              flushes[ROUNDS];
  int              misspec_flushes[ROUNDS];
  longint          first_read[ROUNDS];
  longint          retire_at[ROUNDS];

  // LD1 cycle of each target instance and the remote write its read started, by instance id
  longint          read_at[longint unsigned];
  obl_tb_l1_event  write_of[longint unsigned];
  int              raced;
  int              retired_rounds;

  function new();
    super.new("oldest_load_progress");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    void'($value$plusargs("WRITER_STOP=%d", writer_stop));
    void'($value$plusargs("CROSS=%d", crossing));
  endfunction

  // Offset in the granule that puts a load of this size across the next granule
  function int cross_offset(obl_size_e size);
    case (size)
      OBL_SIZE_D: return 4;
      OBL_SIZE_W: return 6;
      default: return 7;
    endcase
  endfunction

  // The target's value as memory holds it now, over both granules when it crosses
  function logic [63:0] value_now(int r);
    logic [63:0] low;
    logic [63:0] high;
    low = granule_now(target_va[r]);
    high = granule_now((target_va[r] & ~64'h7) + 64'd8);
    return obl_tb_extend(64'({high, low} >> (8 * int'(target_va[r][2:0]))), 0, 1 << target_size[r], r == 3, 0);
  endfunction

  // Odd rounds put an ALU op ahead of the target, so its first pass is not the first op of its group
  function void build_round(int r);
    obl_tb_op op;
    longint unsigned other_va;
    target_size[r] = r == 1 ? OBL_SIZE_W : (r == 3 ? OBL_SIZE_H : OBL_SIZE_D);
    target_va[r] = addr(1, 8 + 4 * r, (r * 3) % 8, crossing != 0 ? cross_offset(target_size[r]) : 0);
    target_pa[r] = 64'(env.tlb.translate(target_va[r]));
    other_va = addr(2, 40 + r, (r + 5) % 8);
    set_granule(target_va[r], {32'h7A7A_0000 | 32'(r), 32'h0123_4567});
    writer_on[r] = writer_stop != 0;
    first_read[r] = -1;
    retire_at[r] = -1;

    barrier();
    if (r % 2 == 1) begin
      op = alu(11, 64'(r), 1);
      op.group_start = 1;
    end
    op = load(12, target_va[r], target_size[r], r == 3);
    op.mark = MARK_TARGET;
    op.tag = r;
    if (r % 2 == 0) op.group_start = 1;
    void'(alu(13, 64'(r), 1));
    op = load(14, other_va);
    op.mark = MARK_OTHER;
    op.tag = r;
    built++;
  endfunction

  virtual function void build();
    build_round(0);
  endfunction

  function obl_tb_dyn live_target(int r);
    foreach (env.core.rob[i])
      if (env.core.rob[i].op.mark == MARK_TARGET && env.core.rob[i].op.tag == r && !env.core.rob[i].killed)
        return env.core.rob[i];
    return null;
  endfunction

  function void stop_round(int r, longint c, string why);
    tb_error($sformatf("round %0d: target load %s has not retired after %0d flushes and %0d cycles from its first L1 read, %s (bound %0d flushes or %0d cycles), remote writer stopped",
                       r, target_size[r].name(), flushes[r], c - first_read[r], why, FLUSH_BOUND, CYCLE_BOUND));
    gave_up[r] = 1;
    writer_on[r] = 0;
  endfunction

  // Remote writer
  function void race(int r, longint c);
    obl_tb_dyn d;
    logic [63:0] value;
    d = live_target(r);
    if (first_read[r] < 0) first_read[r] = c;
    if (d != null && !read_at.exists(d.id)) read_at[d.id] = c;
    if (!writer_on[r]) return;
    if (writer_stop >= 0 && writes[r] >= writer_stop) begin
      writer_on[r] = 0;
      tb_info($sformatf("round %0d: remote writer stopped after %0d writes", r, writes[r]));
      return;
    end
    // Every byte changes with each write, so a target that reads part of the granule sees it
    writes[r]++;
    value = {32'hA5A5_0000 | 32'(r), 32'h5EED_0000} ^ {8{8'(writes[r])}};
    if (d != null) write_of[d.id] = env.l1.push_write(target_pa[r] & ~64'h7, 8'hFF, value);
    else void'(env.l1.push_write(target_pa[r] & ~64'h7, 8'hFF, value));
  endfunction

  virtual function void on_sample(longint c);
    obl_l1_load_req_t req;
    longint unsigned pa;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      req = vif.lsu_l1_load_req_ld1[p];
      if (!req.valid || !env.l1.load_next[p].hit) continue;
      pa = 64'(env.tlb.translate(req.vaddr));
      for (int r = 0; r < built; r++) if (pa >> 3 == target_pa[r] >> 3) race(r, c);
    end
  endfunction

  virtual function void on_cycle(longint c);
    if (built < ROUNDS && env.core.fetch_done() && env.core.rob.size() == 0 && env.l1.events.size() == 0 &&
        env.l1.current == null)
      build_round(built);
    for (int r = 0; r < built; r++)
      if (first_read[r] >= 0 && retire_at[r] < 0 && !gave_up[r] && c - first_read[r] > CYCLE_BOUND)
        stop_round(r, c, "past the cycle bound");
  endfunction

  // A misspeculation of the target needs a remote write taken between its L1 read and its C4
  function void check_race(obl_tb_dyn d, bit misspec);
    longint c4;
    longint taken;
    if (!d.entered) return;
    c4 = d.entry_cycle + 3;
    taken = write_of.exists(d.id) ? write_of[d.id].taken_cycle : -1;
    if (taken >= 0 && read_at.exists(d.id) && taken >= read_at[d.id] && taken < c4) raced++;
    else if (write_of.exists(d.id))
      tb_error($sformatf("the remote write started by %s was taken in cycle %0d, not between its L1 read and its C4 in cycle %0d",
                         d.describe(), taken, c4));
    else if (misspec)
      tb_error($sformatf("%s misspeculated with no remote write between its L1 read and its C4", d.describe()));
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    int r;
    if (d == null || d.op.mark != MARK_TARGET) return;
    r = d.op.tag;
    flushes[r]++;
    if (f.cause == OBL_FLUSH_MISSPEC) misspec_flushes[r]++;
    check_race(d, f.cause == OBL_FLUSH_MISSPEC);
    if (flushes[r] > FLUSH_BOUND && !gave_up[r]) stop_round(r, c, "past the flush bound");
  endfunction

  // Once the writer has stopped, the granule holds the last remote write until the load retires.
  // A load refetched after a flush reads no L1 in the load pipe, so it starts no remote write,
  // and it must be performed at commit with the value the granule holds then.
  virtual function void on_retire(obl_tb_dyn d, longint c);
    int r;
    logic [63:0] value;
    logic [63:0] expected;
    if (d.op.mark != MARK_TARGET) return;
    r = d.op.tag;
    check_race(d, 0);
    value = env.prf.read(d.value_tag());
    expected = value_now(r);
    if ((!writer_on[r] || d.is_deferred()) && value != expected)
      tb_error($sformatf("%s returned %016h %s, the granule holds %016h", d.describe(), value,
                         d.is_deferred() ? "at commit" : "after the remote writer stopped", expected));
    if (flushes[r] > 0 && !d.is_deferred())
      tb_error($sformatf("%s retired after %0d flushes without being performed at commit", d.describe(), flushes[r]));
    retire_at[r] = c;
    retired_rounds++;
    tb_info($sformatf("round %0d: target load %s%s retired in cycle %0d, %0d cycles from its first L1 read, after %0d flushes (%0d misspeculations) and %0d remote writes%s",
                      r, target_size[r].name(), crossing != 0 ? " across a granule" : "", c, c - first_read[r], flushes[r],
                      misspec_flushes[r], writes[r], d.is_deferred() ? ", performed at commit" : ""));
  endfunction

  virtual function bit busy();
    return built < ROUNDS;
  endfunction

  virtual function void final_check();
    need("target loads retired", retired_rounds, ROUNDS);
    if (writer_stop != 0) need("remote writes taken between a target's L1 read and its C4", raced, ROUNDS);
    foreach (gave_up[r])
      if (!gave_up[r] && retire_at[r] >= 0 && flushes[r] > writes[r])
        tb_error($sformatf("round %0d: %0d flushes of the target load for %0d remote writes", r, flushes[r], writes[r]));
  endfunction
endclass

// The L1 model runs in take-back mode: a line filled for a commit-port miss becomes readable in the
// cycle after a read of it missed, and once its hold ends it is evicted or invalidated with a
// remote write of new data, by turns. Each round, behind fences, has an AMO and an LR whose lines
// are evicted as they enter C1, an SC on the LR's line, which was taken back after the LR, an
// oldest load whose line is evicted once it has completed, so the stamp sends it to a
// re-execution that misses, and a split load whose check finds one half evicted. Last comes a
// load across two lines whose low granule another core writes, and whose high line is evicted,
// once it has completed. Its check misses on both halves and mismatches, and the refetched load
// is performed at commit while both of its lines are taken back by turns.
class obl_tb_test_oldest_op_take_back extends obl_tb_test;
  localparam int ROUNDS = 6;
  localparam int MARK_EVICT = 71;
  localparam int MARK_SPLIT = 72;
  localparam int MARK_REFETCH = 73;

  // One fill takes at most 30 cycles here, plus up to 4 while it waits for a read that misses. The
  // slowest op is the load across two lines: its check with two fills, the flush and refetch, which
  // takes well under 100 cycles (see oldest_load_progress), and its reads at commit with two more
  // fills. That adds up to about 250 cycles from its first C1 entry, and the bound leaves room.
  localparam int CYCLE_BOUND = 400;

  longint unsigned target_va[int];
  longint          first_entry[int];
  bit              retired[int];
  bit              over_bound[int];
  bit              disturbed[obl_tb_dyn];
  int              line_misses[longint unsigned];
  int              low_misses_at_entry[obl_tb_dyn];
  int              high_misses_at_entry[obl_tb_dyn];
  int              low_taken_at_entry[obl_tb_dyn];
  int              high_taken_at_entry[obl_tb_dyn];
  int              atomic_missed[obl_tb_kind_e];
  int              sc_failures;
  int              oldest_missed;
  int              split_missed;
  int              refetch_flushes;
  int              refetch_retired;
  int              refetch_taken_back;
  longint          slowest;
  int              slowest_seq = -1;

  function new();
    super.new("oldest_op_take_back");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.l1_take_back = 1;
  endfunction

  function longint unsigned line_va(int page, int line, int granule, int offset = 0);
    return cfg.page_base(page) + 64'(64 * line + 8 * granule + offset);
  endfunction

  function longint unsigned low_line(int seq);
    return 64'(env.tlb.translate(target_va[seq])) >> 6;
  endfunction

  function longint unsigned high_line(int seq);
    return 64'(env.tlb.translate((target_va[seq] & ~64'h7) + 64'd8)) >> 6;
  endfunction

  function int misses_of(longint unsigned line);
    return line_misses.exists(line) ? line_misses[line] : 0;
  endfunction

  function int taken_back_of(longint unsigned line);
    return env.l1.taken_back.exists(line) ? env.l1.taken_back[line] : 0;
  endfunction

  function obl_tb_op target(obl_tb_op op, longint unsigned va, int mark);
    op.mark = mark;
    target_va[op.seq] = va;
    return op;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int r = 0; r < ROUNDS; r++) begin
      int page;
      int first;
      obl_size_e size;
      obl_size_e atomic_size;
      int offset;
      longint unsigned va;
      page = r % 3;
      first = 1 + 10 * (r / 3);
      size = r % 3 == 0 ? OBL_SIZE_D : (r % 3 == 1 ? OBL_SIZE_W : OBL_SIZE_H);
      offset = r % 3 == 0 ? 4 : (r % 3 == 1 ? 6 : 7);
      atomic_size = r[0] ? OBL_SIZE_W : OBL_SIZE_D;

      // AMO, then LR and SC on another line
      barrier();
      va = line_va(page, first, r % 8);
      set_granule(va, 64'h0A0A_0000_0000_0000 | 64'(r));
      op = alu(20, va, 1);
      op.group_start = 1;
      void'(alu(21, 64'h0F0F_0000_0000_0011 * 64'(r + 1), 1));
      void'(target(atomic(TB_AMO, 22, 20, 21, atomic_size, obl_amo_op_e'((2 * r + 1) % 9)), va, MARK_EVICT));
      va = line_va(page, first + 1, (r + 3) % 8);
      set_granule(va, 64'h1B1B_0000_0000_0000 | 64'(r));
      op = alu(23, va, 1);
      op.group_start = 1;
      void'(target(atomic(TB_LR, 24, 23, 0, atomic_size), va, MARK_EVICT));
      void'(alu(25, 64'(r), 2));
      void'(target(atomic(TB_SC, 26, 23, 21, atomic_size), va, 0));

      // Oldest load whose re-execution misses
      barrier();
      va = line_va(page, first + 2, (r + 5) % 8);
      set_granule(va, 64'h2C2C_0000_0000_0000 | 64'(r));
      op = target(load(27, va), va, MARK_EVICT);
      op.group_start = 1;
      void'(alu(28, 64'(r), 1));

      // Split load whose check misses on one half, the low half in even rounds
      barrier();
      va = line_va(page, first + 3, 7, offset);
      set_granule(va, 64'h3D3D_0000_0000_0000 | 64'(r));
      set_granule(va + 64'd8, 64'h3E3E_0000_0000_0000 | 64'(r));
      op = target(load(29, va, size, r[1]), va, MARK_SPLIT);
      op.group_start = 1;
      op.tag = r % 2;
      void'(alu(30, 64'(r), 1));

      // Load across two lines, refetched after a mismatch and performed at commit
      barrier();
      va = line_va(page, first + 5, 7, offset);
      set_granule(va, 64'h4F4F_0000_0000_0000 | 64'(r));
      set_granule(va + 64'd8, 64'h5A5A_0000_0000_0000 | 64'(r));
      op = target(load(31, va, size, !r[1]), va, MARK_REFETCH);
      op.group_start = 1;
      void'(alu(32, 64'(r), 1));
    end
    barrier();
  endfunction

  // Atomics lose their line as they enter C1
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) begin
      obl_tb_dyn d;
      int seq;
      d = group[i];
      seq = d.op.seq;
      if (!first_entry.exists(seq)) first_entry[seq] = c;
      if (!target_va.exists(seq)) continue;
      low_misses_at_entry[d] = misses_of(low_line(seq));
      high_misses_at_entry[d] = misses_of(high_line(seq));
      low_taken_at_entry[d] = taken_back_of(low_line(seq));
      high_taken_at_entry[d] = taken_back_of(high_line(seq));
      if (d.is_atomic() && d.op.mark == MARK_EVICT && !disturbed.exists(d)) begin
        disturbed[d] = 1;
        void'(env.l1.push_eviction(low_line(seq)));
      end
    end
  endfunction

  // Loads lose a line, or see a remote write, once their value from the load pipe is complete. A
  // flush discards the younger loads that completed early, so every instance is disturbed.
  virtual function void on_complete(obl_tb_dyn d, longint c);
    int seq;
    seq = d.op.seq;
    if (!d.is_load() || !target_va.exists(seq) || d.fault_seen || d.deferred || disturbed.exists(d)) return;
    disturbed[d] = 1;
    case (d.op.mark)
      MARK_EVICT: void'(env.l1.push_eviction(low_line(seq)));
      MARK_SPLIT: void'(env.l1.push_eviction(d.op.tag == 0 ? low_line(seq) : high_line(seq)));
      MARK_REFETCH: begin
        void'(env.l1.push_write(64'(env.tlb.translate(target_va[seq] & ~64'h7)), 8'hFF,
                                ~granule_now(target_va[seq])));
        void'(env.l1.push_eviction(high_line(seq)));
      end
      default: ;
    endcase
  endfunction

  virtual function void on_sample(longint c);
    obl_l1_commit_req_t creq;
    longint unsigned line;
    creq = vif.lsu_l1_commit_req_c5;
    if (!creq.valid || env.l1.commit_next.hit) return;
    line = 64'(creq.paddr) >> 6;
    if (!line_misses.exists(line)) line_misses[line] = 0;
    line_misses[line]++;
  endfunction

  virtual function void on_cycle(longint c);
    foreach (first_entry[seq])
      if (!retired.exists(seq) && !over_bound.exists(seq) && c - first_entry[seq] > CYCLE_BOUND) begin
        over_bound[seq] = 1;
        tb_error($sformatf("op %0d (%s) has not retired %0d cycles after it first entered C1 in cycle %0d, bound %0d",
                           seq, env.core.prog[seq].kind.name(), c - first_entry[seq], first_entry[seq], CYCLE_BOUND));
      end
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || !target_va.exists(d.op.seq)) return;
    if (d.op.mark == MARK_REFETCH && f.cause == OBL_FLUSH_MISSPEC && !d.is_deferred()) refetch_flushes++;
    else
      tb_error($sformatf("%s flushed with cause %0d, only the first pass of the load across two lines may be flushed, for its mismatch",
                         d.describe(), f.cause));
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int seq;
    bit low_missed;
    bit high_missed;
    seq = d.op.seq;
    retired[seq] = 1;
    if (first_entry.exists(seq) && c - first_entry[seq] > slowest) begin
      slowest = c - first_entry[seq];
      slowest_seq = seq;
    end
    if (!target_va.exists(seq) || !low_misses_at_entry.exists(d)) return;
    low_missed = misses_of(low_line(seq)) > low_misses_at_entry[d];
    high_missed = misses_of(high_line(seq)) > high_misses_at_entry[d];
    if (d.is_atomic()) begin
      if (low_missed) atomic_missed[d.op.kind]++;
      if (d.op.kind == TB_SC && d.sc_failed) sc_failures++;
      return;
    end
    case (d.op.mark)
      MARK_EVICT: if (low_missed) oldest_missed++;
      MARK_SPLIT: if (d.op.tag == 0 ? low_missed : high_missed) split_missed++;
      MARK_REFETCH: if (d.is_deferred()) begin
        refetch_retired++;
        if (low_missed && high_missed && taken_back_of(low_line(seq)) > low_taken_at_entry[d] &&
            taken_back_of(high_line(seq)) > high_taken_at_entry[d])
          refetch_taken_back++;
      end
      default: ;
    endcase
  endfunction

  // Lines still due to be taken back keep the run going, so the final register reads see every report
  virtual function bit busy();
    return env.l1.take_back.num() > 0 || env.l1.commit_fill.num() > 0;
  endfunction

  virtual function void final_check();
    need("AMOs retired after a commit-port miss", atomic_missed[TB_AMO], ROUNDS);
    need("LRs retired after a commit-port miss", atomic_missed[TB_LR], ROUNDS);
    need("SCs retired after a commit-port miss", atomic_missed[TB_SC], ROUNDS);
    need("oldest loads retired after their re-execution missed", oldest_missed, ROUNDS);
    need("split loads retired after their check missed on the evicted half", split_missed, ROUNDS);
    need("loads across two lines flushed for a mismatch", refetch_flushes, ROUNDS);
    need("loads across two lines retired at commit", refetch_retired, ROUNDS);
    need("of them, with both lines missed and taken back during their reads", refetch_taken_back, ROUNDS);
    need("lines taken back", env.l1.take_backs, 5 * ROUNDS);

    // A read of both granules comes back to the low one three cycles later, the last cycle of its hold
    need("holds ended by an answer to a read in their second cycle", env.l1.hold_answered_in[1], ROUNDS);
    need("holds ended by an answer to a read in their third cycle", env.l1.hold_answered_in[2], ROUNDS);
    tb_info($sformatf("oldest_op_take_back: %0d holds, %0d ended by an answer to a read in their first, second and third cycles (%0d, %0d, %0d), %0d lines taken back (%0d later than the hold allowed, the port was busy), %0d SCs failed, slowest op %0d took %0d cycles from its first C1 entry",
                      env.l1.holds, env.l1.holds_answered, env.l1.hold_answered_in[0], env.l1.hold_answered_in[1],
                      env.l1.hold_answered_in[2], env.l1.take_backs, env.l1.take_backs_late, sc_failures, slowest_seq,
                      slowest));
  endfunction
endclass
