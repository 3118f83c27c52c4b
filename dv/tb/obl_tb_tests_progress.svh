// Progress of the oldest load against a remote writer that races each of its L1 reads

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
