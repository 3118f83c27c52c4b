// Coherence stamp table under set pressure

// One stamp set as the specification defines it: tagged ways, a round-robin pointer and a floor
class obl_tb_stamp_set;
  bit                     used[STAMP_WAYS];
  logic [STAMP_TAG_W-1:0] tag[STAMP_WAYS];
  obl_evt_t               stamp[STAMP_WAYS];
  obl_evt_t               floor = '0;
  int                     pointer;
  int                     replaced;
  int                     floor_raised;

  // PA[55:11] folded into the tag, bit i into bit i mod STAMP_TAG_W
  static function logic [STAMP_TAG_W-1:0] tag_of(longint unsigned line);
    logic [STAMP_TAG_W-1:0] folded;
    longint unsigned upper;
    folded = '0;
    upper = line >> 5;
    for (int i = 0; i < PA_W - 11; i++) if (upper[i]) folded[i%STAMP_TAG_W] ^= 1'b1;
    return folded;
  endfunction

  function void report(longint unsigned line, obl_evt_t count);
    logic [STAMP_TAG_W-1:0] t;
    t = tag_of(line);
    for (int w = 0; w < STAMP_WAYS; w++)
      if (used[w] && tag[w] == t) begin
        stamp[w] = count;
        return;
      end
    if (used[pointer]) begin
      replaced++;
      if (obl_ssn_newer(stamp[pointer], floor)) begin
        floor = stamp[pointer];
        floor_raised++;
      end
    end
    used[pointer] = 1;
    tag[pointer] = t;
    stamp[pointer] = count;
    pointer = (pointer + 1) % STAMP_WAYS;
  endfunction

  function bit holds(longint unsigned line);
    foreach (used[w]) if (used[w] && tag[w] == tag_of(line)) return 1;
    return 0;
  endfunction

  function obl_evt_t stamp_of(longint unsigned line);
    foreach (used[w]) if (used[w] && tag[w] == tag_of(line)) return stamp[w];
    return floor;
  endfunction
endclass

// Reports of many lines of one stamp set, and loads of that set that read L1 before a report of
// their line and reach C4 after it. Each iteration is added once the previous one has retired and
// its reports were taken, so a load's read comes after every earlier report. The number of other
// lines reported after the load's own line decides whether its way is still there at C4 or was
// replaced, which leaves the set's floor as the only record of the report.
class obl_tb_test_stamp_set_pressure extends obl_tb_test;
  typedef enum int {
    ROUND_WRITE_FLOOR,
    ROUND_SAME_FLOOR,
    ROUND_WRITE_OWN,
    ROUND_EVICT_FLOOR,
    ROUND_PRESSURE_ONLY,
    ROUND_WRITE_FLOOR_AGAIN,
    ROUND_KINDS
  } round_e;

  localparam int SET_INDEX = 13;
  localparam int PRESSURE_LINES = 24;
  localparam int MARK_SLOW = 41;
  localparam int MARK_OWN = 42;
  localparam int MARK_NEIGHBOUR = 43;

  int              iterations = 72;
  int              built;
  longint unsigned load_lines[$];
  longint unsigned pressure_lines[$];
  int              pressure_next;

  // Reports in the order they were pushed, the report of each iteration's own line, and the
  // event count after each taken report
  obl_tb_l1_event  reports[$];
  obl_evt_t        report_count[$];
  int              reports_seen;
  obl_tb_l1_event  own_report[int];
  logic [63:0]     new_value[int];
  bit              value_changes[int];
  longint          ld1_at[longint unsigned];
  longint unsigned pa_of_seq[int unsigned];
  bit              pushed[int];

  int              own_in_window;
  int              own_floor_only;
  int              pressure_floor;
  int              must_reexec;
  int              reexec_retired;
  int              reexec_flushed;
  int              changed_new;
  int              model_checked;

  function new();
    super.new("stamp_set_pressure");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.normal_pages = 6;
    cfg.fault_pages = 0;
    cfg.refill_after_inval = 1;
  endfunction

  function longint unsigned line_of(longint unsigned va);
    return 64'(env.tlb.translate(va)) >> 6;
  endfunction

  // Lines of the set in the test pages (line SET_INDEX and SET_INDEX + 32 of each page), and
  // lines outside them for the pressure, all with tags of their own
  function void pick_lines();
    bit taken[logic [STAMP_TAG_W-1:0]];
    for (int page = 0; page < cfg.normal_pages; page++)
      for (int half = 0; half < 2; half++) begin
        longint unsigned line;
        line = line_of(cfg.page_base(page) + 64'((SET_INDEX + 32 * half) * 64));
        if (taken.exists(obl_tb_stamp_set::tag_of(line))) continue;
        taken[obl_tb_stamp_set::tag_of(line)] = 1;
        load_lines.push_back(line);
      end
    for (int k = 0; pressure_lines.size() < PRESSURE_LINES; k++) begin
      longint unsigned line;
      line = ((64'h9000 + 64'(k)) << 6) | 64'(SET_INDEX);
      if (taken.exists(obl_tb_stamp_set::tag_of(line))) continue;
      taken[obl_tb_stamp_set::tag_of(line)] = 1;
      pressure_lines.push_back(line);
    end
    if (load_lines.size() < 6) $fatal(1, "only %0d load lines with tags of their own", load_lines.size());
  endfunction

  function longint unsigned va_of(longint unsigned line, int granule);
    for (int page = 0; page < cfg.normal_pages; page++)
      for (int half = 0; half < 2; half++) begin
        longint unsigned va;
        va = cfg.page_base(page) + 64'((SET_INDEX + 32 * half) * 64);
        if (line_of(va) == line) return va + 64'(granule * 8);
      end
    $fatal(1, "line %0h is not a load line", line);
    return 0;
  endfunction

  function round_e kind_of(int it);
    return round_e'(it % ROUND_KINDS);
  endfunction

  // Other lines reported after the load's own line
  function int pressure_count(int it);
    case (kind_of(it))
      ROUND_WRITE_FLOOR, ROUND_SAME_FLOOR: return STAMP_WAYS;
      ROUND_WRITE_OWN: return 1 + it % 2;
      ROUND_EVICT_FLOOR: return 2 * STAMP_WAYS + 1;
      ROUND_PRESSURE_ONLY: return STAMP_WAYS + 1;
      default: return 2 * STAMP_WAYS + 2 + it % 3;
    endcase
  endfunction

  // Slow base, older load of the line, the load that reads early, a load of another line of the set
  function void build_round(int it);
    obl_tb_op op;
    longint unsigned own_line;
    longint unsigned other_line;
    longint unsigned own_va;
    longint unsigned other_va;
    int page;
    own_line = load_lines[it % load_lines.size()];
    other_line = load_lines[(it + load_lines.size() / 2) % load_lines.size()];
    own_va = va_of(own_line, it % 8);
    other_va = va_of(other_line, (it + 3) % 8);
    page = cfg.page_of(own_va);
    new_value[it] = granule_now(own_va);
    value_changes[it] = kind_of(it) inside {ROUND_WRITE_FLOOR, ROUND_WRITE_OWN, ROUND_WRITE_FLOOR_AGAIN};
    if (value_changes[it]) new_value[it] = {16'h5A00 | 16'(it), 48'(env.rnd.next())};

    op = alu(11, cfg.base_value(page), 24 + it % 8);
    op.group_start = 1;
    op = add(TB_LOAD);
    op.dest = 12;
    op.base = 11;
    op.imm = 12'(own_va - cfg.base_value(page));
    op.mark = MARK_SLOW;
    op.tag = it;

    // The fence puts the older load in a commit group of its own, so that its commit-port reads
    // come before the C5 of the loads behind it
    void'(fence());
    op = load(13, own_va);
    op.mark = MARK_OWN;
    op.tag = it;
    pa_of_seq[op.seq] = 64'(env.tlb.translate(own_va));
    op = load(14, other_va, OBL_SIZE_W, it % 2);
    op.mark = MARK_NEIGHBOUR;
    op.tag = it;
    pa_of_seq[op.seq] = 64'(env.tlb.translate(other_va));
    void'(alu(20, 64'(it), 1));
    built++;
  endfunction

  virtual function void build();
    pick_lines();
    foreach (load_lines[i]) for (int g = 0; g < 8; g++)
      set_granule(va_of(load_lines[i], g), {16'hC0DE, 16'(i), 16'(g), 16'h0});
    build_round(0);
  endfunction

  function void push_reports(int it, longint unsigned own_pa);
    obl_tb_l1_event ev;
    case (kind_of(it))
      ROUND_EVICT_FLOOR: ev = env.l1.push_eviction(own_pa >> 6);
      ROUND_PRESSURE_ONLY: ev = null;
      default: ev = env.l1.push_write(own_pa & ~64'h7, 8'hFF, new_value[it]);
    endcase
    if (ev != null) begin
      own_report[it] = ev;
      reports.push_back(ev);
    end
    for (int i = 0; i < pressure_count(it); i++) begin
      longint unsigned line;
      line = pressure_lines[pressure_next];
      pressure_next = (pressure_next + 1) % pressure_lines.size();
      if (i % 2 == 0) ev = env.l1.push_eviction(line);
      else ev = env.l1.push_write((line << 6) + 64'(8 * (i % 8)), 8'hFF, {32'hB0B0_0000, 32'(i)});
      reports.push_back(ev);
    end
  endfunction

  // The reports go out once the early load has read L1
  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_OWN && d.op.mark != MARK_NEIGHBOUR) return;
    ld1_at[d.id] = c - 2;
    if (d.op.mark == MARK_OWN && !pushed.exists(d.op.tag)) begin
      pushed[d.op.tag] = 1;
      push_reports(d.op.tag, pa_of_seq[d.op.seq]);
    end
  endfunction

  virtual function void on_sample(longint c);
    while (reports_seen < reports.size() && reports[reports_seen].taken_cycle >= 0) begin
      report_count.push_back(env.l1.evt_count);
      reports_seen++;
    end
  endfunction

  virtual function void on_cycle(longint c);
    if (built < iterations && env.core.fetch_done() && env.core.rob.size() == 0 &&
        env.l1.events.size() == 0 && env.l1.current == null && reports_seen == reports.size())
      build_round(built);
  endfunction

  // The set as the engine holds it at the start of cycle c. The model follows the specification's
  // 32 sets, which every line here shares, so it is only used at that size.
  function obl_tb_stamp_set set_before(longint c);
    obl_tb_stamp_set s;
    s = new();
    for (int i = 0; i < reports_seen && reports[i].taken_cycle < c; i++)
      if (reports[i].line % 32 == SET_INDEX) s.report(reports[i].line, report_count[i]);
    return s;
  endfunction

  function bit reported_between(longint unsigned line, longint first, longint last);
    for (int i = 0; i < reports_seen; i++)
      if (reports[i].line == line && reports[i].taken_cycle >= first && reports[i].taken_cycle <= last) return 1;
    return 0;
  endfunction

  // A load whose line was reported from its LD1 on and before its C4 must re-execute, because a
  // line's stamp is never older than the count of its last report. At 32 sets the model also
  // names the loads that the floor alone sends to re-execution.
  function bit must_reexecute(obl_tb_dyn d, output bit own, output bit floor_only);
    longint unsigned line;
    longint c4;
    obl_tb_stamp_set s;
    bit by_model;
    line = pa_of_seq[d.op.seq] >> 6;
    c4 = d.entry_cycle + 3;
    own = reported_between(line, ld1_at[d.id], c4 - 1);
    floor_only = 0;
    by_model = 0;
    if (STAMP_SETS == 32) begin
      s = set_before(c4);
      by_model = obl_ssn_newer(s.stamp_of(line), d.ref_evt);
      floor_only = by_model && !s.holds(line);
      model_checked++;
    end
    return own || by_model;
  endfunction

  function void count_pressure(obl_tb_dyn d, bit own, bit floor_only);
    if (own) own_in_window++;
    if (own && floor_only) own_floor_only++;
    if (!own && floor_only) pressure_floor++;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    bit own;
    bit floor_only;
    if (d == null || !(d.op.mark inside {MARK_OWN, MARK_NEIGHBOUR}) || !ld1_at.exists(d.id)) return;
    if (!(f.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC})) return;
    if (must_reexecute(d, own, floor_only)) begin
      must_reexec++;
      count_pressure(d, own, floor_only);
    end
    reexec_flushed++;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int it;
    bit own;
    bit floor_only;
    logic [63:0] value;
    it = d.op.tag;
    if (!(d.op.mark inside {MARK_OWN, MARK_NEIGHBOUR}) || !ld1_at.exists(d.id)) return;

    if (must_reexecute(d, own, floor_only)) begin
      must_reexec++;
      count_pressure(d, own, floor_only);
      if (env.l1.read_between(GRANULE_ADDR_W'(pa_of_seq[d.op.seq] >> 3), d.entry_cycle + 4, c)) reexec_retired++;
      else begin
        string why;
        if (own) why = "its line was reported in between";
        else why = "the set's floor was raised in between";
        tb_error($sformatf("%s read L1 in cycle %0d and kept its value without a commit-port read, but its stamp is newer than ref_evt %0d at its C4 in cycle %0d (%s)",
                           d.describe(), ld1_at[d.id], d.ref_evt, d.entry_cycle + 3, why));
      end
    end

    // A changed value taken before the C4 of a load that read earlier must be seen
    if (d.op.mark != MARK_OWN || !own_report.exists(it) || !value_changes[it]) return;
    if (own_report[it].taken_cycle < 0 || own_report[it].taken_cycle >= d.entry_cycle + 3) return;
    value = env.prf.read(d.value_tag());
    changed_new++;
    if (value != new_value[it])
      tb_error($sformatf("%s returned %016h, the remote write of %016h was taken in cycle %0d, before its C4 in cycle %0d",
                         d.describe(), value, new_value[it], own_report[it].taken_cycle, d.entry_cycle + 3));
  endfunction

  virtual function bit busy();
    return built < iterations || reports_seen < reports.size();
  endfunction

  virtual function void final_check();
    obl_tb_csr_req stamp_read;
    stamp_read = env.cause_reads[1];
    need("loads whose line was reported between their read and their C4", own_in_window, 40);
    need("loads sent to re-execution that kept their value", reexec_retired, 20);
    need("loads flushed by their re-execution", reexec_flushed, 15);
    need("loads that had to return the changed value", changed_new, 10);
    if (STAMP_SETS == 32) begin
      need("of them with their way replaced before C4, left to the floor", own_floor_only, 25);
      need("loads of lines not reported that the raised floor sends to re-execution", pressure_floor, 10);
    end else begin
      tb_info($sformatf("stamp table of %0d sets: the model of the 32 specified sets is not used", STAMP_SETS));
    end

    // Every re-execution of this program is for the stamp, since it has no store and takes
    // far fewer than 2^13 reports
    if (stamp_read == null || !stamp_read.answered || env.reexec_read == null || !env.reexec_read.answered) begin
      tb_error("REEXEC_STAMP or LOADS_REEXEC was not read");
      return;
    end
    for (int i = 0; i < 4; i++)
      if (i != 1 && env.cause_reads[i].rdata != 0)
        tb_error($sformatf("re-execution cause counter %02h reads %0d in a program without stores",
                           CSR_CAUSE_SSBF + 8 * i, env.cause_reads[i].rdata));
    if (stamp_read.rdata == 0) tb_error("REEXEC_STAMP reads 0, no load was sent to re-execution by its stamp");
    if (stamp_read.rdata < 64'(reexec_retired + reexec_flushed))
      tb_error($sformatf("REEXEC_STAMP reads %0d, but %0d loads re-executed", stamp_read.rdata,
                         reexec_retired + reexec_flushed));
    if (stamp_read.rdata != env.reexec_read.rdata)
      tb_error($sformatf("REEXEC_STAMP reads %0d and LOADS_REEXEC %0d", stamp_read.rdata, env.reexec_read.rdata));
    tb_info($sformatf("REEXEC_STAMP %0d, %0d loads that had to re-execute, %0d reports, %0d checked against the set model",
                      stamp_read.rdata, must_reexec, reports_seen, model_checked));
  endfunction
endclass
