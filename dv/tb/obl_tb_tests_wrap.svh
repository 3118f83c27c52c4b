// Long waits across the event-count wrap, split stores and the store address log, SC choices of the L1

// A load reads x early and waits behind a held op while more than 2^15 reports of other lines go
// by. The remote write of x lands after the sign of the 16-bit difference from the load's
// ref_evt has flipped. An older load of x that issues once the head is released reads the new
// value, so the reference model rejects a younger load that keeps the old one.
class obl_tb_test_evt_wrap_wait extends obl_tb_test;
  localparam longint WRITE_AFTER = 64'd40960;
  localparam int BACKGROUND_LINES = 512;
  localparam int STALL_LIMIT = 2000;

  bit              remote_write;
  longint unsigned x_va;
  logic [63:0]     old_value = 64'h1357_9BDF_2468_ACE0;
  logic [63:0]     new_value = 64'hC0DE_0000_5EED_0001;
  obl_tb_dyn       young;
  obl_tb_l1_event  write;
  int              state;
  longint          read_reports;
  longint          write_reports = -1;
  longint          c4_reports = -1;
  longint          last_taken_cycle;
  longint          last_total;
  longint          release_cycle = -1;
  bit              older_new;
  bit              young_retired;

  function new(string name, bit remote_write);
    super.new(name);
    this.remote_write = remote_write;
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.max_cycles = 200000;
  endfunction

  function longint reports_taken();
    return longint'(env.l1.evictions) + longint'(env.l1.ext_writes);
  endfunction

  virtual function void build();
    obl_tb_op op;
    longint unsigned x_line;
    longint unsigned line;
    int page;

    x_va = addr(1, 9, 3);
    page = cfg.page_of(x_va);
    set_granule(x_va, old_value);

    // Background lines on pages no op uses, none in the stamp set of x
    x_line = 64'(env.tlb.translate(x_va)) >> 6;
    line = 64'h7_0000 << 6;
    while (env.l1.background_lines.size() < BACKGROUND_LINES) begin
      if (line % STAMP_SETS != x_line % STAMP_SETS) env.l1.background_lines.push_back(line);
      line++;
    end

    barrier();
    op = alu(11, cfg.base_value(page), 1000000);
    op.group_start = 1;
    op.mark = MARK_HEAD;
    op = add(TB_LOAD);
    op.dest = 12;
    op.base = 11;
    op.imm = 12'(x_va - cfg.base_value(page));
    op.mark = MARK_FIRST;
    op = load(13, x_va);
    op.mark = MARK_SECOND;
    void'(alu(20, 64'd1, 1));
    barrier();
  endfunction

  function obl_tb_dyn find(int mark);
    foreach (env.core.rob[i])
      if (env.core.rob[i].op.mark == mark && !env.core.rob[i].killed) return env.core.rob[i];
    return null;
  endfunction

  function void release_head(longint c);
    obl_tb_dyn head;
    env.l1.background_reports = 0;
    head = find(MARK_HEAD);
    if (head == null) tb_error("the held op is not in the window");
    else head.exec_cycle = c + 1;
    release_cycle = c;
    state = 3;
  endfunction

  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_SECOND || state != 0) return;
    young = d;
    read_reports = reports_taken();
    last_total = read_reports;
    last_taken_cycle = c;
    env.l1.background_reports = 1;
    state = 1;
    tb_info($sformatf("%s read x in LD1 with ref_evt %0d, background reports start", d.describe(), d.ref_evt));
  endfunction

  virtual function void on_cycle(longint c);
    longint total;
    if (state == 0 || state == 3) return;
    total = reports_taken();
    if (total != last_total) begin
      last_total = total;
      last_taken_cycle = c;
    end else if (c - last_taken_cycle > STALL_LIMIT) begin
      tb_error($sformatf("no event report taken for %0d cycles, %0d reports after the load's read",
                         STALL_LIMIT, total - read_reports));
      release_head(c);
      return;
    end

    if (state == 1 && total - read_reports >= WRITE_AFTER) begin
      if (remote_write) begin
        write = env.l1.push_write(env.tlb.translate(x_va), 8'hFF, new_value);
        state = 2;
      end else begin
        write_reports = total - read_reports;
        release_head(c);
      end
    end else if (state == 2 && write.taken_cycle >= 0) begin
      write_reports = total - read_reports;
      release_head(c);
    end
  endfunction

  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i])
      if (group[i].op.mark == MARK_SECOND && c4_reports < 0) c4_reports = reports_taken() - read_reports;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    logic [63:0] value;
    logic [63:0] expected;
    string boundary;
    expected = remote_write ? new_value : old_value;
    boundary = "the release";
    if (remote_write) boundary = "the remote write of x";
    value = env.prf.read(d.value_tag());
    if (d.op.mark == MARK_FIRST) begin
      older_new = value == new_value;
      if (value != expected)
        tb_error($sformatf("%s issued after the held op and returned %016h, expected %016h", d.describe(), value,
                           expected));
    end
    if (d.op.mark != MARK_SECOND) return;
    young_retired = 1;
    tb_info($sformatf("%s retires with %016h: %0d reports between its L1 read and %s, %0d before its C1",
                      d.describe(), value, write_reports, boundary, c4_reports));
    if (young != null && d != young)
      tb_info($sformatf("the load was refetched after it read x in cycle %0d", young.first_issue));
    if (value != expected)
      tb_error($sformatf("%s returned %016h, expected %016h", d.describe(), value, expected));
  endfunction

  virtual function bit busy();
    return state == 1 || state == 2 || (write != null && write.taken_cycle < 0);
  endfunction

  virtual function void final_check();
    if (!young_retired) tb_error("the younger load of x never retired");
    if (young == null || young.first_issue > release_cycle)
      tb_error("the younger load did not read x before the held op was released");
    if (write_reports <= 64'd32768)
      tb_error($sformatf("only %0d reports went by between the load's read and the write or release, the case needs more than 32768",
                         write_reports));
    if (remote_write && !older_new) tb_error("the older load of x did not return the remote value");
  endfunction
endclass

// Split stores across a granule (granule 3 to 4) and across a line (granule 7 to the next line),
// each followed by a load of its low or its high granule. The base register holds the unaligned
// address and the immediates are aligned, so after training rename bypasses from the split store.
// Variants 4 and 5 reach the store's bytes through an aligned base, so the bypass that rename
// picks from the immediates is wrong and only the split flag in the log stops it.
class obl_tb_test_split_store_log extends obl_tb_test_bypass_base;
  localparam int VARIANTS = 6;
  localparam int PASSES = 48;
  localparam int WARM = 16;

  int     body_variant;
  int     pass_of_seq[int unsigned];
  int     variant_of_seq[int unsigned];
  int     misspec[VARIANTS][PASSES];
  int     outcomes[VARIANTS][4];
  int     warm_outcomes[VARIANTS][4];
  int     bypass_retired[VARIANTS];
  obl_tb_csr_req reads[VARIANTS][5];
  int     released;
  int     variant_done;

  function new();
    super.new("split_store_log");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.reexec_all = 0;
  endfunction

  function bit crosses_line(int v);
    return v == 2 || v == 3 || v == 5;
  endfunction

  function bit loads_high(int v);
    return v == 1 || v == 3 || v == 4;
  endfunction

  function bit wrong_bypass(int v);
    return v >= 4;
  endfunction

  // Cold misspeculation, plus the one wrong bypass that makes the entry delay-only
  function int misspec_allowed(int v);
    return wrong_bypass(v) ? 2 : 1;
  endfunction

  function string describe_variant(int v);
    string across;
    string granule;
    string base;
    across = "granule";
    granule = "low";
    base = "";
    if (crosses_line(v)) across = "line";
    if (loads_high(v)) granule = "high";
    if (wrong_bypass(v)) base = " through an aligned base";
    return $sformatf("variant %0d (split across a %s, load of the %s granule%s)", v, across, granule, base);
  endfunction

  function obl_tb_op pin_variant(obl_tb_op op);
    void'(pin(op));
    op.fixed_pc = 64'h3_0000 + 64'(body_variant) * 64'h100 + 64'(body_index - 1) * 4;
    return op;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int v = 0; v < VARIANTS; v++) begin
      longint unsigned store_va;
      longint unsigned load_va;
      store_va = addr(0, 2 + 3 * v, crosses_line(v) ? 7 : 3, 4);
      load_va = loads_high(v) ? store_va + 4 : store_va;
      if (v == 5) load_va = store_va - 4;
      set_granule(store_va & ~64'h7, 64'h0F0E_0D0C_0B0A_0908 ^ (64'(v) << 56));
      set_granule((store_va & ~64'h7) + 8, 64'h1716_1514_1312_1110 ^ (64'(v) << 56));

      // Each variant waits at its head until the counters of the one before have been read
      barrier();
      op = alu(17, 64'(v), 1000000);
      op.group_start = 1;
      op.mark = MARK_HEAD;
      op.tag = v;

      body_variant = v;
      for (int k = 0; k < PASSES; k++) begin
        start_pass();
        op = pin_variant(alu(14, 64'(k), 14));
        op.group_start = 1;
        void'(pin_variant(alu(15, store_va, 1)));
        void'(pin_variant(alu(16, load_va, 1)));
        void'(pin_variant(alu(10, 64'hA1B2_C3D4_E5F6_0718 ^ (64'(k) << 8) ^ 64'(v), 1)));
        op = pin_variant(add(TB_STORE));
        op.data = 10;
        op.base = 15;
        op.imm = 0;
        op.size = OBL_SIZE_D;
        op = pin_variant(add(TB_LOAD));
        op.dest = 12;
        op.size = wrong_bypass(v) && v == 5 ? OBL_SIZE_D : OBL_SIZE_W;
        op.is_unsigned = 1;
        if (wrong_bypass(v)) begin
          op.base = 16;
          op.imm = 0;
        end else begin
          op.base = 15;
          op.imm = loads_high(v) ? 12'd4 : 12'd0;
        end
        op.mark = MARK_LOAD;
        pass_of_seq[op.seq] = k;
        variant_of_seq[op.seq] = v;
        void'(pin_variant(alu(13, 64'(k), 1)));
      end
    end
    barrier();
  endfunction

  function void push_reads(int v);
    reads[v][0] = env.csr.push(0, CSR_MISSPEC);
    reads[v][1] = env.csr.push(0, CSR_BYPASS_DIRECT);
    reads[v][2] = env.csr.push(0, CSR_BYPASS_EXTRACT);
    reads[v][3] = env.csr.push(0, CSR_DELAYED);
    reads[v][4] = env.csr.push(0, CSR_CAUSE_BYPASS);
  endfunction

  function logic [63:0] delta(int v, int i);
    return v == 0 ? reads[v][i].rdata : reads[v][i].rdata - reads[v-1][i].rdata;
  endfunction

  // Variant 0 starts at once, a later one after the reads behind the variant before it
  virtual function void on_cycle(longint c);
    if (released >= VARIANTS) return;
    if (released > 0 && (reads[released-1][4] == null || !reads[released-1][4].answered)) return;
    foreach (env.core.rob[i]) begin
      obl_tb_dyn d;
      d = env.core.rob[i];
      if (d.op.mark == MARK_HEAD && d.op.tag == released && !d.killed && d.rn2_seen) begin
        d.exec_cycle = c + 1;
        released++;
        return;
      end
    end
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || d.op.mark != MARK_LOAD || f.cause != OBL_FLUSH_MISSPEC) return;
    misspec[variant_of_seq[d.op.seq]][pass_of_seq[d.op.seq]]++;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int v;
    int k;
    if (d.op.mark != MARK_LOAD) return;
    v = variant_of_seq[d.op.seq];
    k = pass_of_seq[d.op.seq];
    outcomes[v][d.outcome]++;
    if (k >= PASSES - WARM) warm_outcomes[v][d.outcome]++;
    if (d.is_direct() || d.is_extract()) bypass_retired[v]++;
    if (k == PASSES - 1) begin
      push_reads(v);
      variant_done = v + 1;
    end
  endfunction

  virtual function bit busy();
    return variant_done < VARIANTS;
  endfunction

  virtual function void final_check();
    for (int v = 0; v < VARIANTS; v++) begin
      int total;
      int late;
      int last;
      string what;
      total = 0;
      late = 0;
      last = -1;
      for (int k = 0; k < PASSES; k++) begin
        total += misspec[v][k];
        if (k >= PASSES - WARM) late += misspec[v][k];
        if (misspec[v][k] > 0) last = k;
      end
      what = describe_variant(v);
      if (reads[v][4] == null || !reads[v][4].answered) begin
        tb_error($sformatf("%s: counters not read", what));
        continue;
      end
      tb_info($sformatf("%s: MISSPEC +%0d (last in pass %0d), BYPASS_DIRECT +%0d, BYPASS_EXTRACT +%0d, DELAYED +%0d, REEXEC_BYPASS +%0d; retired normal %0d, delayed %0d, direct %0d, extract %0d; last %0d passes: normal %0d, delayed %0d, bypass %0d",
                        what, delta(v, 0), last, delta(v, 1), delta(v, 2), delta(v, 3), delta(v, 4),
                        outcomes[v][OBL_OUTCOME_NORMAL], outcomes[v][OBL_OUTCOME_DELAYED],
                        outcomes[v][OBL_OUTCOME_DIRECT], outcomes[v][OBL_OUTCOME_EXTRACT], WARM,
                        warm_outcomes[v][OBL_OUTCOME_NORMAL], warm_outcomes[v][OBL_OUTCOME_DELAYED],
                        warm_outcomes[v][OBL_OUTCOME_DIRECT] + warm_outcomes[v][OBL_OUTCOME_EXTRACT]));

      // The register and the flushes seen at the port agree
      if (delta(v, 0) != 64'(total))
        tb_error($sformatf("%s: MISSPEC rose by %0d, %0d misspeculation flushes of its loads were seen", what,
                           delta(v, 0), total));

      // Trained: the cold misspeculation, at most one wrong bypass, then none
      if (delta(v, 0) > 64'(misspec_allowed(v)))
        tb_error($sformatf("%s: MISSPEC rose by %0d over %0d passes, training allows %0d", what, delta(v, 0),
                           PASSES, misspec_allowed(v)));
      if (late > 0)
        tb_error($sformatf("%s: %0d misspeculations in the last %0d passes, the predictor did not learn the dependence",
                           what, late, WARM));
      if (warm_outcomes[v][OBL_OUTCOME_NORMAL] > 0)
        tb_error($sformatf("%s: %0d loads of the last %0d passes renamed normal", what,
                           warm_outcomes[v][OBL_OUTCOME_NORMAL], WARM));

      // Correct bypasses from a split store are re-executed, a wrong one happens once
      if (!wrong_bypass(v)) begin
        if (warm_outcomes[v][OBL_OUTCOME_EXTRACT] == 0)
          tb_error($sformatf("%s: no extract bypass in the last %0d passes, the entry never became confident", what,
                             WARM));
        if (delta(v, 4) < 64'(bypass_retired[v]))
          tb_error($sformatf("%s: %0d bypassing loads retired and REEXEC_BYPASS rose by %0d, a check passed on a split store",
                             what, bypass_retired[v], delta(v, 4)));
      end else begin
        if (delta(v, 1) + delta(v, 2) == 0)
          tb_error($sformatf("%s: rename never bypassed, the wrong bypass was not reached", what));
        if (warm_outcomes[v][OBL_OUTCOME_DELAYED] != WARM)
          tb_error($sformatf("%s: %0d of the last %0d loads delayed, the entry is delay-only after a wrong bypass",
                             what, warm_outcomes[v][OBL_OUTCOME_DELAYED], WARM));
      end
    end
  endfunction
endclass

// LR, a store and SC. The store goes to the reserved line, to another line or is left out, and
// the L1 fails a quarter of the SCs that hold their reservation and clears the reservation on half
// of the drain writes to its line. A failed SC writes no SSBF entry, so a load of its granule that
// read L1 before it must not re-execute.
class obl_tb_test_sc_reservation extends obl_tb_test;
  localparam int ROUNDS = 48;

  int        sc_ok[3];
  int        sc_failed[3];
  obl_tb_dyn last_sc;
  int        early_behind_failed;

  function new();
    super.new("sc_reservation");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  virtual function void build();
    obl_tb_op op;
    if (!$test$plusargs("SC_SPURIOUS_PCT")) env.l1.sc_spurious_pct = 25;
    if (!$test$plusargs("DRAIN_CLEARS_PCT")) env.l1.drain_clear_pct = 50;
    for (int k = 0; k < ROUNDS; k++) begin
      longint unsigned va;
      va = addr(0, 4 + k % 6, k % 8);
      op = alu(20, va, 1);
      op.group_start = 1;
      op = alu(21, 64'h5EC0_0000_0000_0000 | 64'(k), 1);
      op = atomic(TB_LR, 22, 20, 0, k[3] ? OBL_SIZE_W : OBL_SIZE_D);
      // The store to another line also takes another granule offset. A reduced SSBF drops the
      // page bits from its index, and a shared entry would send the load to re-execution.
      case (k % 3)
        1: void'(store(21, addr(0, 4 + k % 6, (k + 3) % 8)));
        2: void'(store(21, addr(1, 4 + k % 6, (k + 5) % 8)));
        default: ;
      endcase
      op = atomic(TB_SC, 23, 20, 21, k[3] ? OBL_SIZE_W : OBL_SIZE_D);
      op.mark = MARK_SECOND;
      op.tag = k % 3;
      op = load(24, va, k[3] ? OBL_SIZE_W : OBL_SIZE_D);
      op.mark = MARK_LOAD;
    end
    barrier();
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.op.mark == MARK_LOAD && last_sc != null && last_sc.sc_failed && d.issues == 1 &&
        d.first_issue + 1 < last_sc.perform_cycle) begin
      early_behind_failed++;
      if (env.l1.read_between(d.granule, d.entry_cycle + 4, c))
        tb_error($sformatf("%s read L1 before the failed SC %s and was re-executed, so the SC wrote the SSBF",
                           d.describe(), last_sc.describe()));
    end
    if (d.op.mark != MARK_SECOND || !d.performed) return;
    last_sc = d;
    if (d.sc_failed) sc_failed[d.op.tag]++;
    else sc_ok[d.op.tag]++;
  endfunction

  virtual function void final_check();
    tb_info($sformatf("SC after LR: no store %0d ok %0d failed, store to the line %0d ok %0d failed, store elsewhere %0d ok %0d failed; %0d spurious failures",
                      sc_ok[0], sc_failed[0], sc_ok[1], sc_failed[1], sc_ok[2], sc_failed[2],
                      env.l1.sc_spurious));
    for (int i = 0; i < 3; i++) begin
      need($sformatf("successful SCs, case %0d", i), sc_ok[i], 3);
      need($sformatf("failed SCs, case %0d", i), sc_failed[i], 1);
    end
    need("spurious SC failures", env.l1.sc_spurious, 3);
    need("drain writes to the reserved line", env.sb.sc_drains_to_line, ROUNDS / 3);
    need("reservations cleared by a drain write", env.sb.sc_drain_clears, 3);
    need("SCs that succeeded after a drain write to their line", env.sb.sc_succeeded_after_drain, 3);
    need("loads behind a failed SC that read L1 before it, none re-executed", early_behind_failed, 5);
  endfunction
endclass
