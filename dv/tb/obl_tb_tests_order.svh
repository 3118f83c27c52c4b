// Ordering against other cores, and reset with no traffic

// ld x; fence rw,rw; ld x with a remote write of x racing the fence, both loads read early.
// With evict_first the line of x is evicted and reported before the remote write.
class obl_tb_test_fence_race extends obl_tb_test;
  bit              evict_first;
  int              iterations = 48;
  obl_tb_dyn       first_of[int];
  obl_tb_dyn       second_of[int];
  obl_tb_dyn       fence_of[int];
  longint unsigned x_va[int];
  logic [63:0]     new_value[int];
  obl_tb_l1_event  write_of[int];
  obl_tb_l1_event  evict_of[int];
  longint          push_at[int];
  longint          first_entry[int];
  longint          read_at[bit [63:0]];
  int              both_early;
  int              in_window;
  int              must_be_new;
  int              old_allowed;

  function new(string name, bit evict_first);
    super.new(name);
    this.evict_first = evict_first;
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int it = 0; it < iterations; it++) begin
      longint unsigned x;
      x = addr(1 + it % 2, it % 64, (it / 2) % 8);
      x_va[it] = x;
      set_granule(x, 64'h0101_0101_0101_0101 * 64'(it + 1));
      new_value[it] = ~(64'h0101_0101_0101_0101 * 64'(it + 1));
      barrier();
      op = load(9, x);
      op.mark = MARK_FIRST;
      op.group_start = 1;
      op.tag = it;
      op = fence();
      op.mark = MARK_HEAD;
      op.tag = it;
      op = load(10, x);
      op.mark = MARK_SECOND;
      op.tag = it;
    end
    barrier();
  endfunction

  function void note(obl_tb_dyn d);
    case (d.op.mark)
      MARK_FIRST: first_of[d.op.tag] = d;
      MARK_SECOND: second_of[d.op.tag] = d;
      MARK_HEAD: fence_of[d.op.tag] = d;
      default: ;
    endcase
  endfunction

  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_FIRST && d.op.mark != MARK_SECOND) return;
    note(d);
    if (!read_at.exists({d.op.tag, d.op.mark})) read_at[{d.op.tag, d.op.mark}] = d.first_issue;
  endfunction

  virtual function void on_cycle(longint c);
    foreach (push_at[it]) if (push_at[it] == c && !write_of.exists(it)) begin
      longint unsigned pa;
      pa = env.tlb.translate(x_va[it]);
      if (evict_first) evict_of[it] = env.l1.push_eviction(pa >> 6);
      write_of[it] = env.l1.push_write(pa, 8'hFF, new_value[it]);
    end
  endfunction

  // The remote write is sent after a delay from the first load's C1 entry that walks across the fence
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) begin
      note(group[i]);
      if (group[i].op.mark == MARK_FIRST && !push_at.exists(group[i].op.tag)) begin
        push_at[group[i].op.tag] = c + 1 + group[i].op.tag % 12;
        first_entry[group[i].op.tag] = c;
      end
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    obl_tb_dyn first;
    logic [63:0] value;
    logic [63:0] first_value;
    longint w;
    if (d.op.mark != MARK_SECOND) return;
    it = d.op.tag;
    if (!write_of.exists(it) || !first_of.exists(it) || !first_of[it].retired) return;
    first = first_of[it];
    value = env.prf.read(d.value_tag());
    first_value = env.prf.read(first.value_tag());
    w = write_of[it].taken_cycle;
    if (read_at.exists({it, MARK_FIRST}) && read_at.exists({it, MARK_SECOND}) &&
        read_at[{it, MARK_FIRST}] + 1 < w && read_at[{it, MARK_SECOND}] + 1 < w)
      both_early++;
    if (w >= first_entry[it] + 3 && w < d.entry_cycle) in_window++;

    // Taken before the C4 check of the second load, the write must be seen
    if (w >= 0 && w < d.entry_cycle + 3) begin
      must_be_new++;
      if (value != new_value[it])
        tb_error($sformatf("%s: the remote write of x was taken in cycle %0d, before the load's C4 in cycle %0d, but it returned %016h, the new value is %016h",
                           d.describe(), w, d.entry_cycle + 3, value, new_value[it]));
    end else begin
      old_allowed++;
    end
    if (first_value == new_value[it] && value != new_value[it])
      tb_error($sformatf("%s returned %016h behind the older load across the fence that returned the new value %016h",
                         d.describe(), value, new_value[it]));
  endfunction

  virtual function bit busy();
    foreach (write_of[it]) if (write_of[it].taken_cycle < 0) return 1;
    return 0;
  endfunction

  virtual function void final_check();
    int evictions_first;
    evictions_first = 0;
    foreach (evict_of[it])
      if (evict_of[it].taken_cycle >= 0 && evict_of[it].taken_cycle < write_of[it].taken_cycle) evictions_first++;
    if (evict_first) need("eviction reports taken before the remote write", evictions_first, iterations);
    need("iterations with both loads read before the write was taken", both_early, 20);
    need("writes taken between the first load's C4 and the second load's C1", in_window, 8);
    need("second loads that had to return the new value", must_be_new, 20);
    tb_info($sformatf("%s: %0d second loads whose write came after their C4 (either value allowed)", name, old_allowed));
  endfunction
endclass

// sd x; fence rw,rw; ld y with empty store buffers. The load reads y early, another core writes y
// and then reads x. The load may enter C1 only after the store has drained.
class obl_tb_test_fence_store_in_pipe extends obl_tb_test;
  int              iterations = 40;
  obl_tb_dyn       store_of[int];
  obl_tb_dyn       fence_of[int];
  longint unsigned x_pa[int];
  longint unsigned y_pa[int];
  obl_tb_l1_event  write_of[int];
  longint          push_at[int];
  int              fence_behind_store;
  int              write_before_drain;
  int              forbidden_checked;
  int              order_checked;

  function new();
    super.new("fence_store_in_pipe");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int it = 0; it < iterations; it++) begin
      longint unsigned x;
      longint unsigned y;
      x = addr(1, it % 64, 2);
      y = addr(2, it % 64, 5);
      set_granule(x, 0);
      set_granule(y, 0);
      x_pa[it] = env.tlb.translate(x);
      y_pa[it] = env.tlb.translate(y);
      barrier();
      op = alu(7, 64'h1, 1);
      op.group_start = 1;
      op = store(7, x);
      op.mark = MARK_STORE;
      op.tag = it;
      op = fence();
      op.mark = MARK_HEAD;
      op.tag = it;
      op = load(9, y);
      op.mark = MARK_LOAD;
      op.tag = it;
    end
    barrier();
  endfunction

  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_LOAD || push_at.exists(d.op.tag)) return;
    push_at[d.op.tag] = c + 1 + (d.op.tag % 8);
  endfunction

  virtual function void on_cycle(longint c);
    foreach (push_at[it]) if (push_at[it] == c && !write_of.exists(it))
      write_of[it] = env.l1.push_write(y_pa[it], 8'hFF, 64'h1);
  endfunction

  // Odd iterations hold the drain for a while, so the store sits in the SB behind the fence
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) begin
      obl_tb_dyn d;
      d = group[i];
      case (d.op.mark)
        MARK_STORE: begin
          store_of[d.op.tag] = d;
          if (d.op.tag % 2 == 1) env.l1.hold_drains(c + 8 + d.op.tag % 7);
        end
        MARK_HEAD: fence_of[d.op.tag] = d;
        MARK_LOAD: begin
          obl_tb_dyn st;
          longint drain_cycle;
          if (!store_of.exists(d.op.tag)) continue;
          st = store_of[d.op.tag];
          order_checked++;
          if (!env.mem.drained_by(st, drain_cycle) || drain_cycle >= c)
            tb_error($sformatf("%s entered C1 in cycle %0d behind fence rw,rw, but the older store %s %s",
                               d.describe(), c, st.describe(),
                               drain_cycle >= 0 ? $sformatf("drained only in cycle %0d", drain_cycle) : "has not drained"));
        end
        default: ;
      endcase
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    longint w;
    logic [63:0] value;
    byte unsigned x_seen;
    if (d.op.mark != MARK_LOAD) return;
    it = d.op.tag;
    if (!write_of.exists(it) || !store_of.exists(it) || !fence_of.exists(it)) return;
    w = write_of[it].taken_cycle;
    if (w < 0) return;
    value = env.prf.read(d.value_tag());
    if (fence_of[it].entry_cycle < store_of[it].entry_cycle + 7) fence_behind_store++;
    if (!store_of[it].drained || w < store_of[it].drain_cycle) write_before_drain++;

    // The other core reads x right after its write of y landed
    x_seen = env.mem.read(x_pa[it], w + 1);
    if (x_seen == 0) begin
      forbidden_checked++;
      if (value != 1)
        tb_error($sformatf("%s returned y = %0h, while the other core wrote y in cycle %0d and then read x = 0",
                           d.describe(), value, w));
    end
    if (w < d.entry_cycle + 3 && value != 1)
      tb_error($sformatf("%s returned y = %0h, the write of y was taken in cycle %0d, before its C4 in cycle %0d",
                         d.describe(), value, w, d.entry_cycle + 3));
  endfunction

  virtual function bit busy();
    foreach (write_of[it]) if (write_of[it].taken_cycle < 0) return 1;
    return 0;
  endfunction

  virtual function void final_check();
    need("loads checked to enter C1 after the fenced store drained", order_checked, iterations);
    need("fences that entered C1 while the store was in C2 to C7", fence_behind_store, 20);
    need("remote writes of y taken before the store of x drained", write_before_drain, 15);
    need("iterations where the other core read x = 0", forbidden_checked, 15);
  endfunction
endclass

// A load reads x early, then another core's write of x is reported before the load commits.
// In two of three iterations an older load of x waits for a slow base register and reads after
// the write.
class obl_tb_test_invalidate_after_execute extends obl_tb_test;
  int              iterations = 48;
  obl_tb_dyn       older_of[int];
  obl_tb_dyn       young_of[int];
  longint unsigned x_va[int];
  logic [63:0]     new_value[int];
  obl_tb_l1_event  write_of[int];
  longint          push_at[int];
  longint          read_at[int];
  longint          ld1_at[int];
  int              between;
  int              before_c4;
  int              reexecuted;
  int              older_new;

  function new();
    super.new("invalidate_after_execute");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int it = 0; it < iterations; it++) begin
      longint unsigned x;
      int page;
      x = addr(1 + it % 2, (it * 3) % 64, it % 8);
      x_va[it] = x;
      page = cfg.page_of(x);
      set_granule(x, 64'h0202_0202_0202_0202 * 64'(it + 1));
      new_value[it] = 64'hF0F0_0000_0000_0000 | 64'(it);
      barrier();
      op = alu(11, cfg.base_value(page), 14 + it % 10);
      op.group_start = 1;
      if (it % 3 != 2) begin
        op = add(TB_LOAD);
        op.dest = 12;
        op.base = 11;
        op.imm = 12'(x - cfg.base_value(page));
        op.mark = MARK_FIRST;
        op.tag = it;
      end
      op = load(13, x);
      op.mark = MARK_SECOND;
      op.tag = it;
      void'(alu(20, 64'(it), 1));
    end
    barrier();
  endfunction

  // With an older load the write goes out before that load reads, otherwise near the C4 check
  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark == MARK_SECOND) ld1_at[d.op.tag] = c - 2;
    if (d.op.mark != MARK_SECOND || read_at.exists(d.op.tag)) return;
    read_at[d.op.tag] = d.first_issue;
    if (d.op.tag % 3 != 2) push_at[d.op.tag] = c + 1 + d.op.tag % 4;
  endfunction

  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i])
      if (group[i].op.mark == MARK_SECOND && group[i].op.tag % 3 == 2 && !push_at.exists(group[i].op.tag))
        push_at[group[i].op.tag] = c + 1 + (group[i].op.tag / 3) % 6;
  endfunction

  virtual function void on_cycle(longint c);
    foreach (push_at[it]) if (push_at[it] == c && !write_of.exists(it))
      write_of[it] = env.l1.push_write(env.tlb.translate(x_va[it]), 8'hFF, new_value[it]);
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    int it;
    longint w;
    if (d == null || d.op.mark != MARK_SECOND || !write_of.exists(d.op.tag)) return;
    it = d.op.tag;
    w = write_of[it].taken_cycle;
    if (w >= 0 && ld1_at.exists(it) && w >= ld1_at[it] && w < d.entry_cycle + 3 &&
        f.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC})
      reexecuted++;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    longint w;
    logic [63:0] value;
    it = d.op.tag;
    if (d.op.mark == MARK_FIRST) older_of[it] = d;
    if (d.op.mark != MARK_SECOND || !write_of.exists(it)) return;
    w = write_of[it].taken_cycle;
    if (w < 0) return;
    value = env.prf.read(d.value_tag());
    if (read_at.exists(it) && w > read_at[it] + 1 && w < c) between++;
    if (w < d.entry_cycle + 3) begin
      if (read_at.exists(it) && w > read_at[it] + 1) before_c4++;
      if (value != new_value[it])
        tb_error($sformatf("%s kept %016h, the write was taken in cycle %0d, before its C4 in cycle %0d",
                           d.describe(), value, w, d.entry_cycle + 3));

      // Taken in or after the LD1 of the read the load kept, so the stamp makes it re-execute. A
      // re-execution that returns another value flushes the load instead, which on_flush counts.
      if (ld1_at.exists(it) && w >= ld1_at[it]) begin
        if (env.l1.read_between(d.granule, d.entry_cycle + 4, c)) reexecuted++;
        else
          tb_error($sformatf("%s read x in cycle %0d and the remote write was taken in cycle %0d, before its C4, but it made no commit-port read",
                             d.describe(), ld1_at[it], w));
      end
    end
    if (older_of.exists(it) && env.prf.read(older_of[it].value_tag()) == new_value[it]) begin
      older_new++;
      if (value != new_value[it])
        tb_error($sformatf("%s returned %016h behind an older load of x that returned the new value %016h",
                           d.describe(), value, new_value[it]));
    end
  endfunction

  virtual function bit busy();
    foreach (write_of[it]) if (write_of[it].taken_cycle < 0) return 1;
    return 0;
  endfunction

  virtual function void final_check();
    need("remote writes taken between a load's read and its retire", between, 30);
    need("of them before the load's C4", before_c4, 20);
    need("loads re-executed (kept, or flushed on the new value) after a remote write between their read and their C4",
         reexecuted, 5);
    need("younger loads behind an older load that returned the new value", older_new, 15);
  endfunction
endclass

// Resets with no traffic: every register back to its reset value, then traffic again
class obl_tb_test_reset_idle extends obl_tb_test;
  int resets_done;
  int lengths[3] = '{1, 3, 9};
  int state;
  int rounds;

  function new();
    super.new("reset_idle");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  function void round_program(int round);
    obl_tb_op op;
    op = alu(7, 64'h0F0F_0000_0000_0000 + 64'(round), 1);
    op.group_start = 1;
    void'(store(7, addr(0, round, 0)));
    void'(load(8, addr(0, round, 0)));
    void'(store(7, addr(1, round, 3), OBL_SIZE_W));
    void'(load(9, addr(1, round, 3), OBL_SIZE_W, 1));
    barrier();
  endfunction

  virtual function void build();
    round_program(0);
  endfunction

  function bit idle();
    return env.core.fetch_done() && env.core.rob.size() == 0 && env.mem.pending.size() == 0 &&
           env.l1.current == null && env.l1.events.size() == 0 && env.csr.idle() && env.csr.waiting == null;
  endfunction

  // 0: traffic, 1: waiting for the first ready cycle, 2: register reads
  virtual function void on_cycle(longint c);
    case (state)
      0:
        if (resets_done < 3 && idle() && c > 30) begin
          env.request_reset(lengths[resets_done]);
          resets_done++;
          state = 1;
        end
      1:
        if (c == env.ready_cycle) begin
          if (c - env.release_cycle != RENAME_READY_AFTER_RELEASE)
            tb_error($sformatf("rename ready first high %0d cycles after the reset release, expected %0d",
                               c - env.release_cycle, RENAME_READY_AFTER_RELEASE));
          void'(env.csr.push(0, CSR_CTRL, 0, CSR_CHECK_EQ, 64'h6, "CTRL after reset"));
          void'(env.csr.push(0, CSR_STATUS, 0, CSR_CHECK_EQ, 0, "STATUS after reset"));
          for (int a = CSR_LOADS_RETIRED; a <= CSR_CAUSE_BYPASS; a += 8)
            void'(env.csr.push(0, 8'(a), 0, CSR_CHECK_EQ, 0, $sformatf("counter %02h after reset", a)));
          state = 2;
        end
      default:
        if (env.csr.idle() && env.csr.waiting == null && env.csr.sent == null) begin
          rounds++;
          round_program(rounds);
          state = 0;
        end
    endcase
  endfunction

  virtual function bit busy();
    return resets_done < 3 || state != 0;
  endfunction

  virtual function void final_check();
    need("resets with no traffic", resets_done, 3);
    need("rounds of traffic after a reset", rounds, 3);
  endfunction
endclass
