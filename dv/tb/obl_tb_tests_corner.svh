// Corner cases: atomics, split accesses, SSN wrap, litmus tests and the random mix of them

class obl_tb_test_corner extends obl_tb_test;
  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  function logic [63:0] value_of(obl_tb_dyn d);
    return env.prf.read(d.value_tag());
  endfunction
endclass

// Every RV64A operation in both sizes, LR and SC pairs that succeed and fail, aq and rl, and an
// interrupt raised at a walking offset around each op
class obl_tb_test_atomics extends obl_tb_test_corner;
  localparam int ROUNDS = 4;

  int     irq_offset;
  longint irq_at = -1;
  int     irq_near;
  int     irq_after_perform;
  int     watched_count;
  bit     irq_on_perform;
  int     marked_sc_failed;
  bit     evicted[int unsigned];
  int     performed[obl_tb_kind_e];
  int     amo_ops[9][2];
  int     sc_ok;
  int     sc_fail;
  obl_tb_dyn watched;

  function new();
    super.new("atomics");
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int a = 0; a < 9; a++)
        for (int s = 0; s < 2; s++) begin
          longint unsigned va;
          obl_size_e size;
          size = s == 0 ? OBL_SIZE_W : OBL_SIZE_D;
          va = addr(round % 3, a + 9 * s, round % 2, size == OBL_SIZE_W ? 4 * (a % 2) : 0);
          if (round == 0) set_granule(va & ~64'h7, 64'hFFFF_FFFF_8000_0000 ^ (64'(a) << 40) ^ 64'(s * 7));
          op = alu(20, va, 1 + a % 3);
          op.group_start = 1;
          void'(alu(21, round[0] ? 64'h7FFF_FFFF_0000_0001 + 64'(a) : 64'hFFFF_FFFF_FFFF_FF00 - 64'(a), 1));
          void'(atomic(TB_AMO, 22, 20, 21, size, obl_amo_op_e'(a), round[1], round[0]));

          // A younger load of the same bytes and a store behind it
          void'(load(23, va, size));
          void'(alu(24, 64'h0123_4567_89AB_CDEF ^ 64'(round), 1));
          void'(store(24, addr(round % 3, a + 9 * s, 3)));
        end

      // LR then SC on one line, the last one of each round after a remote write of the line
      for (int k = 0; k < 6; k++) begin
        longint unsigned va;
        va = addr(1, 30 + k, 1);
        op = alu(20, va, 1);
        op.group_start = 1;
        void'(alu(21, 64'hA5A5_0000_0000_0000 | 64'(round * 16 + k), 1));

        // Review case S5: a store just ahead of the LR, whose drain is held for a while
        op = store(21, addr(2, 60 + k, 2));
        op.mark = MARK_STORE;
        op = atomic(TB_LR, 22, 20, 0, k[0] ? OBL_SIZE_W : OBL_SIZE_D, OBL_AMO_SWAP, k[1], k[1]);
        op.mark = k == 5 ? MARK_FIRST : 0;
        for (int i = 0; i < 3; i++) void'(alu(25 + i, 64'(i), 4));
        op = atomic(TB_SC, 23, 20, 21, k[0] ? OBL_SIZE_W : OBL_SIZE_D, OBL_AMO_SWAP, 0, k[2]);
        op.mark = MARK_SECOND;
        op.tag = k;
        void'(load(24, va, k[0] ? OBL_SIZE_W : OBL_SIZE_D));
      end

      // SC with no reservation, and an SC to another line than the LR
      op = alu(20, addr(2, 40 + round, 0), 1);
      op.group_start = 1;
      void'(atomic(TB_SC, 23, 20, 21));
      void'(alu(26, addr(2, 50 + round, 0), 1));
      void'(atomic(TB_LR, 22, 20));
      void'(atomic(TB_SC, 23, 26, 21));
    end
    barrier();
  endfunction

  // The line of a marked LR is written remotely once the LR has performed, so its SC must fail.
  // Every fourth watched op gets its interrupt 1 to 3 cycles after it performs, because how long
  // an op waits for its perform after C1 depends on the sizes.
  virtual function void on_sample(longint c);
    obl_tb_dyn d;
    d = env.core.atomic_in_pipe;
    if (d != null && d.op.mark == MARK_FIRST && d.performed && d.perform_cycle == c)
      void'(env.l1.push_write(d.paddr & ~56'h7, 8'h0F, 64'h5A5A_5A5A));
    if (irq_on_perform && d != null && d == watched && d.performed && d.perform_cycle == c) begin
      irq_at = c + 1 + (watched_count / 4) % 3;
      irq_on_perform = 0;
    end
  endfunction

  // Interrupt raised 2 to 12 cycles after an atomic enters C1, so it lands before, during and
  // after the L1 request at C5
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) if (group[i].op.mark == MARK_STORE) env.l1.hold_drains(c + 10 + group[i].op.seq % 6);

    // Every fifth atomic finds its line evicted, so its request misses and is repeated
    foreach (group[i]) if (group[i].is_atomic() && group[i].op.seq % 5 == 0 && !evicted.exists(group[i].op.seq)) begin
      evicted[group[i].op.seq] = 1;
      void'(env.l1.push_eviction(64'(group[i].paddr) >> 6));
    end
    foreach (group[i]) if (group[i].is_atomic() && irq_at < 0 && !irq_on_perform && !group[i].op.wrong_path) begin
      watched = group[i];
      watched_count++;
      if (watched_count % 4 == 0) irq_on_perform = 1;
      else begin
        irq_offset = (irq_offset + 1) % 11;
        irq_at = c + 2 + irq_offset;
      end
    end
  endfunction

  virtual function void on_cycle(longint c);
    if (irq_on_perform && (watched.killed || watched.retired)) irq_on_perform = 0;
    if (c == irq_at) begin
      env.irq = 1;
      irq_near++;
      if (watched != null && watched.performed && !watched.retired) irq_after_perform++;
      irq_at = -1;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (!d.is_atomic() || !d.performed) return;
    performed[d.op.kind]++;
    if (d.op.kind == TB_AMO) amo_ops[d.op.amo_op][d.op.size == OBL_SIZE_D]++;
    if (d.op.kind == TB_SC) begin
      if (d.sc_failed) sc_fail++;
      else sc_ok++;
      if (d.op.mark == MARK_SECOND && d.op.tag == 5 && d.sc_failed) marked_sc_failed++;
    end
  endfunction

  virtual function void final_check();
    for (int a = 0; a < 9; a++)
      for (int s = 0; s < 2; s++)
        if (amo_ops[a][s] == 0)
          tb_error($sformatf("no %s.%s performed and retired", obl_amo_op_e'(a), s ? "d" : "w"));
    need("AMOs performed", performed[TB_AMO], 9 * 2 * ROUNDS / 2);
    need("LRs performed", performed[TB_LR], 6 * ROUNDS);
    need("successful SCs", sc_ok, 3 * ROUNDS);
    need("failed SCs", sc_fail, 2 * ROUNDS);
    need("interrupts raised around an atomic", irq_near, 20);
    need("interrupts raised while a performed atomic was in the commit pipeline", irq_after_perform, 5);
    need("SCs failed by a remote write of the reserved line", marked_sc_failed, ROUNDS - 1);
    need("atomic requests that missed L1 and were repeated", env.l1.atomic_misses, 10);
  endfunction
endclass

// Stores and loads that cross a granule, a line and a page, alone and as a store and load pair
// in one commit group. The page after page 0 is normal, after page 1 it faults and after page 2
// it raises an access fault. The DTLB forgets the page after page 0 every few crossings, so the
// high half misses on its own.
class obl_tb_test_misaligned_split extends obl_tb_test_corner;
  localparam int ROUNDS = 12;

  int stores_retired[3];
  int loads_retired[3];
  int faults[obl_exc_cause_e];
  int high_misses;
  bit initialized[longint unsigned];

  function new();
    super.new("misaligned_split");
  endfunction

  function longint unsigned cross_addr(int page, int where, int k, int n);
    int offset;
    offset = 8 - n + 1 + k % (n - 1);
    case (where)
      0: return addr(page, 3 + k % 8, 2 + k % 3, offset);
      1: return addr(page, 8 + k % 8, 7, offset);
      default: return cfg.page_base(page) + 64'h1000 - 64'(8 - offset);
    endcase
  endfunction

  virtual function void build();
    obl_tb_op op;
    void'(env.tlb.add_page(cfg.page_vpn[0] + 1, PPN_W'(64'h3A11), PAGE_NORMAL));
    void'(env.tlb.add_page(cfg.page_vpn[1] + 1, PPN_W'(64'h3B22), PAGE_FAULT));
    void'(env.tlb.add_page(cfg.page_vpn[2] + 1, PPN_W'(64'h3C33), PAGE_ACCESS));
    for (int k = 0; k < ROUNDS; k++)
      for (int where = 0; where < 3; where++)
        for (int n = 1; n <= 3; n++) begin
          longint unsigned va;
          obl_size_e size;
          int page;
          size = obl_size_e'(n);
          page = (where == 2) ? k % 3 : k % 2;
          va = cross_addr(page, where, k, 1 << n);
          if (!initialized.exists(va & ~64'h7)) begin
            initialized[va & ~64'h7] = 1;
            set_granule(va & ~64'h7, 64'h8877_6655_4433_2211 * 64'(k + 1));
          end

          // Store alone, then loads of the same bytes and of each side
          op = alu(7, 64'hF1E2_D3C4_B5A6_9788 ^ (64'(k) << 8) ^ 64'(where * 3 + n), 1);
          op.group_start = 1;
          op = store(7, va, size);
          op.tag = where;
          op = alu(8, 64'(k), 6);
          op = load(9, va, size, k[0]);
          op.tag = where;
          void'(load(10, va & ~64'h7));
          if (where < 2) void'(load(11, (va & ~64'h7) + 8, OBL_SIZE_W, 1));

          // Store and split load of the same bytes in one commit group, the load read early
          op = alu(12, ~(64'h1357_9BDF_0246_8ACE + 64'(k * 16 + where)), 1);
          op.group_start = 1;
          void'(fence());
          op = store(12, va, size);
          op.group_start = 1;
          op.tag = where;
          op = load(13, va, size, !k[0]);
          op.tag = where;
          void'(alu(14, 64'(k), 1));
        end
    barrier();
  endfunction

  // A split store whose low half is in page 0 loses the translation of its high half as it enters C1
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) if (group[i].split && group[i].op.tag == 2 && cfg.page_of(group[i].vaddr) == 0 &&
                           group[i].op.seq % 5 == 0) begin
      env.tlb.resident.delete(cfg.page_vpn[0] + 1);
      high_misses++;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (!d.op.is_mem() || !d.split) return;
    if (d.is_store()) stores_retired[d.op.tag]++;
    else loads_retired[d.op.tag]++;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (f.cause == OBL_FLUSH_EXCEPTION) faults[f.exc_cause]++;
  endfunction

  virtual function void final_check();
    need("split stores across a granule retired", stores_retired[0], 40);
    need("split stores across a line retired", stores_retired[1], 40);
    need("split stores across a page retired", stores_retired[2], 10);
    need("split loads across a granule retired", loads_retired[0], 40);
    need("split loads across a line retired", loads_retired[1], 40);
    need("split loads across a page retired", loads_retired[2], 10);
    need("store page faults in the high page", faults[OBL_EXC_STORE_PAGE], 4);
    need("store access faults in the high page", faults[OBL_EXC_STORE_ACCESS], 4);
    need("load page faults in the high page", faults[OBL_EXC_LOAD_PAGE], 4);
    need("split stores whose high page left the DTLB", high_misses, 2);
    need("split-load high-half passes in the load pipes", env.sched.split_passes, 40);
    if (env.mem.drained_stores == 0) tb_error("no store drained");
  endfunction
endclass

// More than 2^17 stores, so SSN_commit wraps twice, with loads to the same granules in flight all
// the way. Each pass is one group: store a, a trained load of a, store b, and a load that reads b
// or a granule last written in the first passes. Store a of pass k has SSN 2k + 1, so store a of
// pass WRAP_PASS[w] is 0xFFFF and store b is 0, and a few passes around each wrap add loads:
// - a load of a behind store b, which bypasses from store 0xFFFF once SSN_rename has wrapped;
// - a load of a with its own PC, which a wrong bypass in the first passes made delay-only, so it
//   parks until its store drains while SSN_drained wraps;
// - a load of b with its own PC per wrap that trains and then, in pass ALIAS[w], reads the
//   granule that store b of pass ALIAS[w] - 2^15 wrote. That store has the same 16-bit SSN as
//   store b of the pass, so only the SSBF sweep stops the bypass check from passing.
class obl_tb_test_ssn_wrap extends obl_tb_test_bypass_base;
  localparam int PASSES = 67000;
  localparam int WRAPS = 2;
  localparam int COLD_PASSES = 64;
  localparam int DELAY_PASS = 200;
  localparam int ALIAS_FIRST = 101;
  localparam int ALIAS_TRAIN = 300;
  localparam int ACROSS_TRAIN = 200;
  localparam int HOLD_WINDOW = 24;
  localparam int NEAR = 16;
  localparam int MARK_ACROSS = 31;
  localparam int MARK_HELD = 32;
  localparam int MARK_ALIAS = 33;

  longint wrap_cycles[$];
  longint half_cycles[$];
  obl_ssn_t last_commit;
  int     loads_across_wrap[WRAPS];
  int     loads_across_half[WRAPS];
  int     bypass_at_zero[WRAPS + 1];
  int     bypass_near_wrap[WRAPS + 1];
  int     bypass_across[WRAPS + 1];
  int     parked_near_wrap[WRAPS + 1];
  int     parked_across[WRAPS + 1];
  int     alias_caught[WRAPS];
  int     alias_retired[WRAPS];
  int     delay_caught;
  int     cold_late[WRAPS + 1];
  longint cold_seq[int unsigned];

  function new();
    super.new("ssn_wrap");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.reexec_all = 0;
    cfg.max_cycles = 6000000;
  endfunction

  // Pass k stores SSN 2k + 1 and 2k + 2
  function int wrap_pass(int w);
    return 32768 * (w + 1) - 1;
  endfunction

  function int alias_pass(int w);
    return ALIAS_FIRST + 32768 * (w + 1);
  endfunction

  function longint unsigned alias_granule(int w);
    return addr(2, 5 + w, 3 + w);
  endfunction

  // The wrap a pass lies next to, 1 or 2, and 0 for none
  function int wrap_of(int k);
    return (k + 1 + 16384) / 32768;
  endfunction

  function bit near_wrap(int k, int window);
    for (int w = 0; w < WRAPS; w++) if (k >= wrap_pass(w) - window && k <= wrap_pass(w) + window) return 1;
    return 0;
  endfunction

  function logic [63:0] b_data(int k);
    return 64'hA000_0000_0000_0000 ^ (64'(k) << 16);
  endfunction

  function obl_tb_op pass_load(int dest, longint unsigned va, int k);
    obl_tb_op op;
    op = pin(load(dest, va));
    op.tag = k;
    return op;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned a;
      longint unsigned b;
      longint unsigned c;
      a = addr(0, k % 4, 0);
      b = addr(0, 4 + k % 4, 1);
      if (k == ALIAS_FIRST) b = alias_granule(0);
      for (int w = 0; w < WRAPS; w++) if (k == alias_pass(w)) b = alias_granule(w + 1);
      c = (k % 4 == 0) ? addr(1, k / 4 % 16, 5) : b;
      if (k < COLD_PASSES) b = addr(1, k % 16, 5);
      start_pass();
      op = pin(alu(10, 64'h5000_0000_0000_0000 + 64'(k), 1));
      op.group_start = 1;
      void'(pin(store(10, a)));
      void'(pass_load(11, a, k));
      void'(pin(alu(12, b_data(k), 1)));
      void'(pin(store(12, b)));
      op = pass_load(13, c, k);

      // Cold loads get a PC of their own, so the predictor, trained on the loads of b, leaves them normal
      if (k % 4 == 0) op.fixed_pc = 64'h3_0000;
      if (k % 4 == 0 && k >= COLD_PASSES) cold_seq[op.seq] = k;

      // Distance 1, across the wrap point in pass WRAP_PASS[w]
      if (k < ACROSS_TRAIN || near_wrap(k, ACROSS_TRAIN)) begin
        op = pass_load(14, a, k);
        op.mark = MARK_ACROSS;
      end

      // Trained to bypass, then made delay-only in DELAY_PASS by a load of a granule no store writes
      if (k <= DELAY_PASS || near_wrap(k, HOLD_WINDOW)) begin
        op = pass_load(15, k == DELAY_PASS ? addr(2, 4, 2) : a, k);
        op.fixed_pc = 64'h3_1000;
        op.mark = MARK_HELD;
      end

      // One PC per wrap, trained on b and then aliased
      for (int w = 0; w < WRAPS; w++)
        if (k <= alias_pass(w) && k > alias_pass(w) - ALIAS_TRAIN) begin
          op = pass_load(16, k == alias_pass(w) ? alias_granule(w) : b, k);
          op.fixed_pc = 64'h3_2000 + 64'(w) * 64'h100;
          op.mark = MARK_ALIAS;
        end
    end
  endfunction

  // A load counts as in flight across a wrap point when it was issued before SSN_commit crossed it
  // and retired after
  virtual function void on_sample(longint c);
    obl_ssn_t now;
    now = env.core.ssn_commit;
    if (now < last_commit && last_commit - now > 16'h8000) wrap_cycles.push_back(c);
    if (last_commit < 16'h8000 && now >= 16'h8000) half_cycles.push_back(c);
    last_commit = now;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || f.cause != OBL_FLUSH_MISSPEC) return;
    if (d.op.mark == MARK_HELD && d.op.tag == DELAY_PASS) delay_caught++;
    for (int w = 0; w < WRAPS; w++)
      if (d.op.mark == MARK_ALIAS && d.op.tag == alias_pass(w) && retired_bypasses(d)) alias_caught[w]++;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int k;
    int w;
    int lap;
    bit near;
    logic [63:0] value;
    if (!d.is_load()) return;
    foreach (wrap_cycles[i])
      if (i < WRAPS && d.first_issue >= 0 && d.first_issue < wrap_cycles[i] && c > wrap_cycles[i]) loads_across_wrap[i]++;
    foreach (half_cycles[i])
      if (i < WRAPS && d.first_issue >= 0 && d.first_issue < half_cycles[i] && c > half_cycles[i]) loads_across_half[i]++;
    k = d.op.tag;
    w = k < 0 ? 0 : wrap_of(k);
    if (w > WRAPS) w = 0;
    near = d.payload.pred_ssn > 16'hFFFF - NEAR || d.payload.pred_ssn < NEAR;

    // A predicted store numbered above the load's own SSN lies before the wrap
    if (retired_bypasses(d)) begin
      if (d.payload.pred_ssn == 0) bypass_at_zero[w]++;
      if (near) bypass_near_wrap[w]++;
      if (d.payload.pred_ssn > d.exp_ssn) bypass_across[w]++;
    end
    if (d.op.mark == MARK_HELD && d.outcome == OBL_OUTCOME_DELAYED && d.park_cycle >= 0) begin
      if (near) parked_near_wrap[w]++;
      if (d.payload.pred_ssn > d.exp_ssn) parked_across[w]++;
    end

    // The aliased granule holds b of the pass 2^15 before
    for (int i = 0; i < WRAPS; i++)
      if (d.op.mark == MARK_ALIAS && k == alias_pass(i)) begin
        alias_retired[i]++;
        value = env.prf.read(d.value_tag());
        if (value != b_data(alias_pass(i) - 32768))
          tb_error($sformatf("%s in pass %0d returned %016h, the granule holds %016h from pass %0d", d.describe(), k,
                             value, b_data(alias_pass(i) - 32768), alias_pass(i) - 32768));
      end

    // A cache-reading load of a granule whose last store is more than 2^15 stores older. The
    // sweep has raised that SSBF entry, so the load must not re-execute.
    if (cold_seq.exists(d.op.seq) && cold_seq[d.op.seq] * 2 > 32768 + 2 * COLD_PASSES + 512 &&
        d.outcome inside {OBL_OUTCOME_NORMAL, OBL_OUTCOME_DELAYED}) begin
      lap = int'((cold_seq[d.op.seq] + 1) / 32768);
      cold_late[lap > WRAPS ? WRAPS : lap]++;
      if (env.l1.read_between(d.granule, d.entry_cycle + 4, c))
        tb_error($sformatf("%s re-executed, but its granule was last written more than 2^15 stores before (SSN_commit %0d, ref_ssn %0d)",
                           d.describe(), env.core.ssn_commit, d.ref_ssn));
    end
  endfunction

  virtual function void final_check();
    need("stores retired", env.sb.total_stores, 2 * 65536 + 2000);
    need("SSN_commit wraps", wrap_cycles.size(), WRAPS);
    need("wrong bypasses that made the held load delay-only", delay_caught, 1);
    for (int w = 0; w < WRAPS; w++) begin
      string at;
      at = $sformatf("wrap %0d", w + 1);
      need({"loads in flight across ", at}, loads_across_wrap[w], 10);
      need($sformatf("loads in flight across SSN_commit 0x8000, lap %0d", w + 1), loads_across_half[w], 10);
      need({"bypassing loads within 16 of ", at}, bypass_near_wrap[w + 1], 8);
      need({"bypassing loads with pred_ssn 0 at ", at}, bypass_at_zero[w + 1], 1);
      need({"loads that bypassed across ", at}, bypass_across[w + 1], 1);
      need({"delayed loads parked within 16 of ", at}, parked_near_wrap[w + 1], 8);
      need({"delayed loads parked across ", at}, parked_across[w + 1], 1);
      need({"aliased bypasses caught as misspeculations after ", at}, alias_caught[w], 1);
      need({"aliased loads retired after ", at}, alias_retired[w], 1);
      need($sformatf("cache-reading loads of granules last written more than 2^15 stores earlier, lap %0d", w + 1),
           cold_late[w + 1], 100);
    end
  endfunction
endclass

// Store buffering against a second core modelled by remote writes. This core runs sd x; (fence
// rw,rw); ld y. The second core writes y and then reads x, as one sequentially consistent core.
// Its write is sent at a walking delay, half the time once this core has read y early while the
// drain of x is held. With the fence, this core's 0 and the second core's 0 together are forbidden.
class obl_tb_test_litmus_sb extends obl_tb_test_corner;
  localparam int ITERATIONS = 300;

  longint unsigned x_pa[int];
  longint unsigned y_pa[int];
  bit              fenced[int];
  bit              after_read[int];
  obl_tb_l1_event  write_of[int];
  longint          push_at[int];
  int              outcome[2][2][2];
  int              current = -1;
  longint          release_at = -1;
  bit              read_early[int];

  function new();
    super.new("litmus_sb");
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int it = 0; it < ITERATIONS; it++) begin
      longint unsigned x;
      longint unsigned y;
      x = addr(1, it % 64, it / 64 % 4);
      y = addr(2, it % 64, 4 + it / 64 % 4);
      set_granule(x, 0);
      set_granule(y, 0);
      x_pa[it] = env.tlb.translate(x);
      y_pa[it] = env.tlb.translate(y);
      fenced[it] = it % 2 == 0;
      after_read[it] = (it / 2) % 2 == 0;
      barrier();
      op = alu(7, 64'h1, 1);
      op.group_start = 1;
      op = store(7, x);
      op.mark = MARK_STORE;
      op.tag = it;
      if (fenced[it]) void'(fence());
      op = load(9, y);
      op.mark = MARK_LOAD;
      op.tag = it;
      for (int i = 0; i < 3; i++) void'(alu(20 + i, 64'(i), 10));
    end
    barrier();
  endfunction

  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) begin
      int it;
      it = group[i].op.tag;
      if (group[i].op.mark != MARK_STORE || push_at.exists(it)) continue;
      if (after_read[it] && current < 0) begin
        current = it;
        env.l1.drain_hold = 1;
        release_at = c + 12 + it % 9;
        if (read_early.exists(it)) push_at[it] = c + 1;
      end else begin
        push_at[it] = c + (it / 4) % 14;
      end
    end
  endfunction

  // The load may read y before its store enters C1, and then the write goes out at once
  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_LOAD) return;
    read_early[d.op.tag] = 1;
    if (d.op.tag == current && !push_at.exists(current)) push_at[current] = c + 1;
  endfunction

  virtual function void on_cycle(longint c);
    foreach (push_at[it]) if (push_at[it] == c && !write_of.exists(it))
      write_of[it] = env.l1.push_write(y_pa[it], 8'hFF, 64'h1);
    if (c == release_at) begin
      env.l1.drain_hold = 0;
      release_at = -1;
      current = -1;
    end
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (current >= 0 && !push_at.exists(current)) begin
      env.l1.drain_hold = 0;
      release_at = -1;
      current = -1;
    end
  endfunction

  // The second core reads x right after its write of y has landed
  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    int r0;
    int r1;
    if (d.op.mark != MARK_LOAD) return;
    it = d.op.tag;
    if (!write_of.exists(it) || write_of[it].taken_cycle < 0) return;
    r0 = value_of(d) != 0;
    r1 = env.mem.read(x_pa[it], write_of[it].taken_cycle + 1) != 0;
    outcome[fenced[it]][r0][r1]++;
    if (fenced[it] && r0 == 0 && r1 == 0)
      tb_error($sformatf("litmus_sb: %s returned y = 0 behind fence rw,rw, while the second core wrote y in cycle %0d and then read x = 0",
                         d.describe(), write_of[it].taken_cycle));
  endfunction

  virtual function bit busy();
    foreach (write_of[it]) if (write_of[it].taken_cycle < 0) return 1;
    return 0;
  endfunction

  virtual function void final_check();
    int total[2];
    for (int f = 0; f < 2; f++) begin
      total[f] = 0;
      for (int a = 0; a < 2; a++) for (int b = 0; b < 2; b++) total[f] += outcome[f][a][b];
      tb_info($sformatf("litmus_sb %s: (0,0) %0d, (0,1) %0d, (1,0) %0d, (1,1) %0d", f ? "fenced" : "unfenced",
                        outcome[f][0][0], outcome[f][0][1], outcome[f][1][0], outcome[f][1][1]));
    end
    need("fenced iterations checked", total[1], 100);
    need("unfenced iterations checked", total[0], 100);
    need("fenced iterations where the second core read x = 0", outcome[1][0][0] + outcome[1][1][0], 20);
  endfunction
endclass

// Message passing in both directions, with and without fences. As the reader, this core runs
// ld flag; (fence r,r); ld data while the second core writes data and then flag, and the data
// load reads early. As the writer, it runs sd data; (fence w,w); sd flag while the second core
// reads flag and then data in every cycle. Flag 1 with the old data is forbidden with fences.
class obl_tb_test_litmus_mp extends obl_tb_test_corner;
  localparam int ITERATIONS = 160;

  longint unsigned data_pa[int];
  longint unsigned flag_pa[int];
  bit              fenced[int];
  bit              reader[int];
  longint          push_at[int];
  obl_tb_l1_event  flag_write[int];
  int              flag_value[int];
  int              read_outcome[2][2][2];
  int              write_outcome[2][2][2];
  int              watch = -1;
  longint          watch_until = -1;

  function new();
    super.new("litmus_mp");
  endfunction

  // Port 1 drains only in some cycles, so data and flag often become visible in different cycles
  virtual function void configure();
    super.configure();
    cfg.pct_drain_ready = 60;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int it = 0; it < ITERATIONS; it++) begin
      longint unsigned data_va;
      longint unsigned flag_va;
      int page;
      data_va = addr(1, it % 64, it / 64 % 4);
      flag_va = addr(2, it % 64, 4 + it / 64 % 4);
      set_granule(data_va, 0);
      set_granule(flag_va, 0);
      data_pa[it] = env.tlb.translate(data_va);
      flag_pa[it] = env.tlb.translate(flag_va);
      fenced[it] = it % 2 == 0;
      reader[it] = (it / 2) % 2 == 0;
      barrier();
      if (reader[it]) begin
        // The flag load waits for a slow base, the data load reads at once
        page = cfg.page_of(flag_va);
        op = alu(11, cfg.base_value(page), 16 + it % 8);
        op.group_start = 1;
        op = add(TB_LOAD);
        op.dest = 12;
        op.base = 11;
        op.imm = 12'(flag_va - cfg.base_value(page));
        op.mark = MARK_FIRST;
        op.tag = it;
        if (fenced[it]) void'(fence(4'b0010, 4'b0010));
        op = load(13, data_va);
        op.mark = MARK_SECOND;
        op.tag = it;
      end else begin
        op = alu(7, 64'h1, 1);
        op.group_start = 1;
        op = store(7, data_va);
        op.mark = MARK_STORE;
        op.tag = it;
        if (fenced[it]) void'(fence(4'b0001, 4'b0001));
        op = store(7, flag_va);
        op.tag = it;
        void'(alu(20, 64'(it), 1));
      end
    end
    barrier();
  endfunction

  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark == MARK_SECOND && !push_at.exists(d.op.tag)) push_at[d.op.tag] = c + 1 + d.op.tag % 5;
  endfunction

  // The second core reads flag and data of a writer iteration in every cycle until both are set
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) if (group[i].op.mark == MARK_STORE && watch < 0) begin
      watch = group[i].op.tag;
      watch_until = c + 200;
      if (watch % 8 == 1) env.l1.hold_drains(c + 9 + watch % 5);
    end
  endfunction

  virtual function void on_cycle(longint c);
    foreach (push_at[it]) if (push_at[it] == c && !flag_write.exists(it)) begin
      void'(env.l1.push_write(data_pa[it], 8'hFF, 64'h1));
      flag_write[it] = env.l1.push_write(flag_pa[it], 8'hFF, 64'h1);
    end
  endfunction

  virtual function void on_sample(longint c);
    int f;
    int d;
    if (watch < 0) return;
    f = env.mem.read(flag_pa[watch], c) != 0;
    d = env.mem.read(data_pa[watch], c + 1) != 0;
    write_outcome[fenced[watch]][f][d]++;
    if (fenced[watch] && f == 1 && d == 0)
      tb_error($sformatf("litmus_mp: the second core read flag = 1 in cycle %0d and then data = 0, behind fence w,w", c));
    if ((f == 1 && d == 1) || c >= watch_until) watch = -1;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    int r_flag;
    int r_data;
    it = d.op.tag;
    if (d.op.mark == MARK_FIRST) flag_value[it] = value_of(d) != 0;
    if (d.op.mark != MARK_SECOND || !flag_write.exists(it)) return;
    r_data = value_of(d) != 0;
    r_flag = flag_value.exists(it) ? flag_value[it] : -1;
    if (r_flag < 0) return;
    read_outcome[fenced[it]][r_flag][r_data]++;
    if (fenced[it] && r_flag == 1 && r_data == 0)
      tb_error($sformatf("litmus_mp: %s returned data = 0 behind fence r,r after the flag load returned 1", d.describe()));
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d != null && d.op.mark == MARK_FIRST) flag_value.delete(d.op.tag);
  endfunction

  virtual function bit busy();
    foreach (flag_write[it]) if (flag_write[it].taken_cycle < 0) return 1;
    return watch >= 0;
  endfunction

  virtual function void final_check();
    for (int f = 0; f < 2; f++) begin
      tb_info($sformatf("litmus_mp reader %s: (flag,data) (0,0) %0d, (0,1) %0d, (1,0) %0d, (1,1) %0d",
                        f ? "fenced" : "unfenced", read_outcome[f][0][0], read_outcome[f][0][1],
                        read_outcome[f][1][0], read_outcome[f][1][1]));
      tb_info($sformatf("litmus_mp writer %s: cycles with (flag,data) (0,0) %0d, (0,1) %0d, (1,0) %0d, (1,1) %0d",
                        f ? "fenced" : "unfenced", write_outcome[f][0][0], write_outcome[f][0][1],
                        write_outcome[f][1][0], write_outcome[f][1][1]));
    end
    need("fenced reader iterations where the flag load returned 1", read_outcome[1][1][0] + read_outcome[1][1][1], 10);
    need("reader iterations checked", read_outcome[0][0][0] + read_outcome[0][0][1] + read_outcome[0][1][0] +
         read_outcome[0][1][1] + read_outcome[1][0][0] + read_outcome[1][0][1] + read_outcome[1][1][0] +
         read_outcome[1][1][1], ITERATIONS / 2 - 10);
    need("fenced writer cycles with data set and flag clear", write_outcome[1][0][1], 5);
  endfunction
endclass

// The random mix with LR, SC and AMO, accesses split across granules, lines and pages, faults,
// squashes, interrupts and a reset under traffic. Each pass of the loop body keeps the body's PCs
// and planted pairs, and redraws part of its ops and its rates from the seed.
class obl_tb_corner_pass;
  int redraw_pct;
  int atomic_pct;
  int split_pct;
  int fence_pct;
  int mispredict_pct;
  int ext_write_pm;
  int evict_pm;
endclass

class obl_tb_test_random_corner extends obl_tb_test_random;
  longint reset_at[$];
  int     resets_done;
  int     split_retired[2];
  int     misaligned_atomics;
  int     fences_retired;
  int     redrawn;
  int     pass_now = -1;
  obl_tb_corner_pass passes[$];

  function new();
    super.new("random_corner");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.num_ops = 8000;
    cfg.loop_body = 480;
    cfg.pct_atomic = 5;
    cfg.pct_split = 8;
    cfg.pct_misaligned = 10;
    cfg.pct_inner_misaligned = 10;
    cfg.max_cycles = 1000000;
  endfunction

  function obl_tb_corner_pass draw_pass(obl_tb_rand r);
    obl_tb_corner_pass pass;
    pass = new();
    pass.redraw_pct = r.range(10, 60);
    pass.atomic_pct = r.range(0, 12);
    pass.split_pct = r.range(0, 24);
    pass.fence_pct = r.range(0, 5);
    pass.mispredict_pct = r.range(5, 45);
    pass.ext_write_pm = r.range(0, 12);
    pass.evict_pm = r.range(0, 12);
    return pass;
  endfunction

  // An LR, SC or AMO depends on the set-up op before it, so such a chain is kept whole
  function bit fixed_slot(int unsigned seq, int body);
    obl_tb_op op;
    op = env.core.prog[seq];
    return seq % 16 == 5 || seq % 16 == 6 || op.addr_setup || op.is_atomic() || op.kind == TB_EXC;
  endfunction

  // Ops drawn in place of a copied one take its PC, so the predictor sees the body's PCs with
  // other ops behind them
  function void place(obl_tb_op op, int unsigned seq, int body);
    op.seq = seq;
    op.pc_fixed = 1;
    op.fixed_pc = 64'h1_0000 + 64'(seq % body) * 4;
    op.fixed_history = 16'(seq % body) * 16'h9E37;
    env.core.prog[seq] = op;
  endfunction

  function void redraw(int pass_index, int unsigned first, int unsigned last, int body);
    obl_tb_corner_pass pass;
    obl_tb_op op;
    obl_tb_op chain[$];
    int saved_atomic;
    int saved_split;
    int saved_fence;
    bit fits;
    pass = passes[pass_index];
    saved_atomic = cfg.pct_atomic;
    saved_split = cfg.pct_split;
    saved_fence = cfg.pct_fence;
    cfg.pct_atomic = pass.atomic_pct;
    cfg.pct_split = pass.split_pct;
    cfg.pct_fence = pass.fence_pct;
    for (int unsigned seq = first; seq <= last; seq++) begin
      if (fixed_slot(seq, body) || !env.rnd.chance(pass.redraw_pct)) continue;
      op = env.core.gen_op(env.rnd, seq, 0);
      chain = env.core.gen_queue;
      env.core.gen_queue.delete();

      // A new chain needs free slots behind it in this pass
      fits = seq + chain.size() <= last;
      for (int k = 1; fits && k <= chain.size(); k++) if (fixed_slot(seq + k, body)) fits = 0;
      if (!fits) continue;
      place(op, seq, body);
      foreach (chain[k]) place(chain[k], seq + k + 1, body);
      redrawn += 1 + chain.size();
      seq += chain.size();
    end
    for (int unsigned seq = first; seq <= last; seq++)
      if (env.core.prog[seq].kind == TB_BRANCH) env.core.prog[seq].mispredict = env.rnd.chance(pass.mispredict_pct);
    cfg.pct_atomic = saved_atomic;
    cfg.pct_split = saved_split;
    cfg.pct_fence = saved_fence;
  endfunction

  virtual function void build();
    int body;
    int unsigned last;
    obl_tb_op pending[$];
    reset_at.push_back(3000 + env.rnd.range(0, 1500));

    // The whole program up front, then every pass after the first is redrawn in part
    body = cfg.loop_body;
    pending = env.core.gen_queue;
    for (int unsigned seq = 0; seq < cfg.num_ops; seq++) void'(env.core.get_op(seq));
    env.core.gen_queue = pending;
    passes.push_back(null);
    for (int k = 1; k * body < cfg.num_ops; k++) begin
      passes.push_back(draw_pass(env.rnd));
      last = (k + 1) * body - 1;
      if (last >= cfg.num_ops) last = cfg.num_ops - 1;
      redraw(k, k * body, last, body);
    end
    tb_info($sformatf("random_corner: %0d passes of %0d ops, %0d ops redrawn after the first pass",
                      passes.size(), body, redrawn));
  endfunction

  // Report rates follow the pass that is entering the commit pipeline
  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    int k;
    k = group[0].op.seq / cfg.loop_body;
    if (k == pass_now || k >= passes.size()) return;
    pass_now = k;
    if (passes[k] == null) return;
    cfg.ext_write_pm = passes[k].ext_write_pm;
    cfg.evict_pm = passes[k].evict_pm;
  endfunction

  virtual function void on_cycle(longint c);
    if (reset_at.size() > 0 && c == reset_at[0]) begin
      void'(reset_at.pop_front());
      env.request_reset(env.rnd.range(2, 6));
      resets_done++;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.op.is_mem() && d.split) split_retired[d.is_store()]++;
    if (d.op.kind == TB_FENCE) fences_retired++;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d != null && d.is_atomic() && f.cause == OBL_FLUSH_EXCEPTION &&
        f.exc_cause inside {OBL_EXC_LOAD_MISALIGNED, OBL_EXC_STORE_MISALIGNED})
      misaligned_atomics++;
  endfunction

  virtual function bit busy();
    return reset_at.size() > 0;
  endfunction

  virtual function void final_check();
    tb_info($sformatf("random_corner seed %0d ran: LR %0d, SC %0d (%0d failed), AMO %0d, split loads %0d, split stores %0d, fences %0d, squashes %0d, invalidation reports %0d, eviction reports %0d",
                      cfg.seed, env.core.atomics_performed[TB_LR], env.core.atomics_performed[TB_SC],
                      env.core.sc_failures, env.core.atomics_performed[TB_AMO], split_retired[0],
                      split_retired[1], fences_retired, env.sb.squashes, env.l1.ext_writes,
                      env.l1.evictions));
    need("resets in traffic", resets_done, 1);
    need("LRs performed", env.core.atomics_performed[TB_LR], 10);
    need("SCs performed", env.core.atomics_performed[TB_SC], 10);
    need("AMOs performed", env.core.atomics_performed[TB_AMO], 10);
    need("failed SCs", env.core.sc_failures, 3);
    need("misaligned atomics raising address-misaligned", misaligned_atomics, 1);
    need("split loads retired", split_retired[0], 20);
    need("split stores retired", split_retired[1], 20);
    need("fences retired", fences_retired, 1);
    need("squashes", env.sb.squashes, 5);
    need("exception flushes", env.sb.total_flush_cause[OBL_FLUSH_EXCEPTION], 3);
    need("interrupt flushes", env.sb.total_flush_cause[OBL_FLUSH_INTERRUPT], 1);
    need("external writes", env.l1.ext_writes, 5);
    need("eviction reports", env.l1.evictions, 1);
    need("loads retired", env.sb.total_loads, 800);
  endfunction
endclass
