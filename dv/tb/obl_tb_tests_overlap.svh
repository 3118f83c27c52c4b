// Trained bypasses overtaken by a younger overlapping store, and many delayed loads on one store

// A load trained to bypass from sd S1 meets, in its probe pass, a younger store S2 that writes some
// of its bytes with other values. S2 is a narrower store inside the load's granule, or a misaligned
// store that crosses a line boundary into the granule from the line below or out of it into the
// line above. The bypass check must fail on S2 (forwarded from the load's own commit group or from
// C5 to C7, or read from the SSBF) and the re-execution must flush the load.
class obl_tb_overlap_episode;
  int              index;
  int              variant;
  longint unsigned granule_va;
  obl_size_e       load_size;
  int              load_offset;
  bit              load_unsigned;
  obl_size_e       store_size;
  int              store_offset;
  int              fillers;
  int              hold_delay;
  bit              load_own_group;
endclass

class obl_tb_test_bypass_younger_overlap extends obl_tb_test_bypass_base;
  localparam int VARIANT_INSIDE = 0;
  localparam int VARIANT_FROM_BELOW = 1;
  localparam int VARIANT_INTO_ABOVE = 2;
  localparam int VARIANTS = 3;
  localparam int TRAIN_PASSES = 6;
  localparam int EPISODES = 48;
  localparam int PASS_GAP = 6;
  localparam int MARK_YOUNGER_STORE = 51;
  localparam int MARK_OVERLAP_LOAD = 52;

  obl_tb_overlap_episode episodes[$];
  int     episode_of_seq[int unsigned];
  bit     probe_seq[int unsigned];
  int     s2_seq_of_load[int unsigned];
  longint s2_entry[int unsigned];
  int     passes_built;

  // Probe loads renamed as bypasses, by how far S2 was ahead of them at C1
  bit     probe_bypass[longint unsigned];
  int     probe_delta[longint unsigned];
  int     probes_bypassed;
  int     probes_flushed;
  int     probe_variant[VARIANTS];
  int     probe_direct;
  int     probe_extract;
  int     same_group;
  int     one_to_three_ahead;
  int     further_ahead;
  int     train_bypassed;

  function new();
    super.new("bypass_younger_overlap");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.reexec_all = 0;
    cfg.normal_pages = 3;
  endfunction

  function int size_bytes(obl_size_e size);
    return 1 << size;
  endfunction

  // Bytes of S2 inside the load's granule, as offsets first and last
  function void store_bytes_in_granule(obl_tb_overlap_episode e, output int first, output int last);
    int n;
    n = size_bytes(e.store_size);
    case (e.variant)
      VARIANT_FROM_BELOW: begin
        first = 0;
        last = e.store_offset + n - 9;
      end
      VARIANT_INTO_ABOVE: begin
        first = e.store_offset;
        last = 7;
      end
      default: begin
        first = e.store_offset;
        last = e.store_offset + n - 1;
      end
    endcase
  endfunction

  function bit overlaps(obl_tb_overlap_episode e);
    int first;
    int last;
    store_bytes_in_granule(e, first, last);
    return e.load_offset <= last && e.load_offset + size_bytes(e.load_size) - 1 >= first;
  endfunction

  function bit inside_page(longint unsigned va);
    return (va & 64'hFFF) >= 64'h48 && (va & 64'hFFF) < 64'hFB8;
  endfunction

  // Draw an episode until S2 writes at least one byte of the load
  function obl_tb_overlap_episode draw_episode(int index);
    obl_tb_overlap_episode e;
    int line;
    int page;
    e = new();
    e.index = index;
    e.variant = index % VARIANTS;
    e.fillers = (index / VARIANTS) % 4;
    e.fillers = e.fillers == 3 ? 5 : e.fillers;
    e.load_own_group = env.rnd.chance(30);

    // A slow producer of S2's data keeps the pass at the ROB head until the ops behind it are
    // ready, extract ops included, so the load tends to enter C1 with S2
    e.hold_delay = env.rnd.chance(60) ? 14 : 1;
    page = index % 2;
    do begin
      e.load_size = obl_size_e'(env.rnd.range(0, 3));
      e.load_offset = env.rnd.range(0, 7 >> e.load_size) << e.load_size;
      e.load_unsigned = env.rnd.chance(50);
      case (e.variant)
        VARIANT_INSIDE: begin
          e.store_size = obl_size_e'(env.rnd.range(0, 2));
          e.store_offset = env.rnd.range(0, 7 >> e.store_size) << e.store_size;
        end
        default: begin
          e.store_size = obl_size_e'(env.rnd.range(1, 3));
          e.store_offset = env.rnd.range(9 - size_bytes(e.store_size), 7);
        end
      endcase
    end while (!overlaps(e));

    // The line boundary lies between the granule and the one S2 starts or ends in. Both the
    // granule and its training twin keep a granule on either side inside the page.
    do begin
      line = env.rnd.range(1, 62);
      case (e.variant)
        VARIANT_FROM_BELOW: e.granule_va = addr(page, line, 0);
        VARIANT_INTO_ABOVE: e.granule_va = addr(page, line, 7);
        default:            e.granule_va = addr(page, line, env.rnd.range(0, 7));
      endcase
    end while (!inside_page(e.granule_va) || !inside_page(e.granule_va ^ 64'h100));
    return e;
  endfunction

  function obl_tb_op pin_at(obl_tb_overlap_episode e, obl_tb_op op);
    op.pc_fixed = 1;
    op.fixed_pc = 64'h3_0000 + 64'(e.index) * 64'h80 + 64'(body_index) * 4;
    op.fixed_history = 16'hC3A5 ^ 16'(e.index);
    body_index++;
    return op;
  endfunction

  // Training passes send S2 to the granule 256 bytes away, which no SSBF size aliases onto ours
  function void build_pass(obl_tb_overlap_episode e, bit probe);
    obl_tb_op op;
    obl_tb_op s2;
    longint unsigned s2_va;
    logic [63:0] s1_value;
    logic [63:0] s2_value;
    s1_value = env.rnd.next() & 64'h7F7F_7F7F_7F7F_7F7F;
    s2_value = env.rnd.next() | 64'h8080_8080_8080_8080;
    s2_va = probe ? e.granule_va : e.granule_va ^ 64'h100;
    case (e.variant)
      VARIANT_FROM_BELOW: s2_va = s2_va - 8 + 64'(e.store_offset);
      default:            s2_va = s2_va + 64'(e.store_offset);
    endcase

    start_pass();
    op = pin_at(e, alu(10, s1_value, 2));
    op.group_start = 1;
    void'(pin_at(e, alu(15, s2_va, 1)));
    void'(pin_at(e, alu(16, s2_value, e.hold_delay)));
    void'(pin_at(e, store(10, e.granule_va)));
    s2 = add(TB_STORE);
    s2.data = 16;
    s2.base = 15;
    s2.imm = '0;
    s2.size = e.store_size;
    s2.mark = MARK_YOUNGER_STORE;
    void'(pin_at(e, s2));
    for (int i = 0; i < e.fillers; i++) void'(pin_at(e, alu(17 + i, 64'(i), 1)));
    op = pin_at(e, load(11, e.granule_va + 64'(e.load_offset), e.load_size, e.load_unsigned));
    op.mark = MARK_OVERLAP_LOAD;
    op.group_start = e.load_own_group;
    episode_of_seq[op.seq] = e.index;
    s2_seq_of_load[op.seq] = s2.seq;
    if (probe) probe_seq[op.seq] = 1;
    void'(pin_at(e, alu(12, 64'(passes_built), 1)));
    passes_built++;
  endfunction

  function int total_passes();
    return EPISODES * (TRAIN_PASSES + 1);
  endfunction

  function void build_next();
    int episode;
    int pass;
    episode = passes_built / (TRAIN_PASSES + 1);
    pass = passes_built % (TRAIN_PASSES + 1);
    if (pass == 0) episodes.push_back(draw_episode(episode));
    build_pass(episodes[episode], pass == TRAIN_PASSES);
  endfunction

  virtual function void build();
    build_next();
  endfunction

  // One pass at a time, so that every pass sees the training of the one before it
  virtual function void on_cycle(longint c);
    if (passes_built >= total_passes()) return;
    if (rob_quiet_for(c, PASS_GAP)) build_next();
  endfunction

  virtual function bit busy();
    return passes_built < total_passes();
  endfunction

  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    foreach (group[i]) begin
      obl_tb_dyn d;
      d = group[i];
      if (d.op.wrong_path) continue;
      if (d.op.mark == MARK_YOUNGER_STORE) s2_entry[d.op.seq] = c;
      if (d.op.mark != MARK_OVERLAP_LOAD || !probe_seq.exists(d.op.seq) || !retired_bypasses(d)) continue;
      probe_bypass[d.id] = 1;
      probe_delta[d.id] = s2_entry.exists(s2_seq_of_load[d.op.seq]) ?
          int'(c - s2_entry[s2_seq_of_load[d.op.seq]]) : -1;
    end
  endfunction

  function void count_probe(obl_tb_dyn d);
    obl_tb_overlap_episode e;
    int delta;
    e = episodes[episode_of_seq[d.op.seq]];
    delta = probe_delta[d.id];
    probes_bypassed++;
    probe_variant[e.variant]++;
    if (d.is_direct()) probe_direct++;
    else probe_extract++;
    tb_info($sformatf("probe %s, S2 variant %0d size %0d offset %0d, %0d ops apart, C1 %0d cycles after S2",
                      d.describe(), e.variant, size_bytes(e.store_size), e.store_offset, e.fillers, delta));
    if (delta == 0) same_group++;
    else if (delta >= 1 && delta <= 3) one_to_three_ahead++;
    else further_ahead++;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || !probe_bypass.exists(d.id)) return;
    count_probe(d);
    if (f.cause == OBL_FLUSH_MISSPEC) probes_flushed++;
    else tb_error($sformatf("%s bypassed across an overlapping younger store and was flushed with cause %0d, not a misspeculation",
                            d.describe(), f.cause));
    probe_bypass.delete(d.id);
  endfunction

  // The value itself is checked against the reference model when the load retires
  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_OVERLAP_LOAD) return;
    if (!probe_seq.exists(d.op.seq)) begin
      if (retired_bypasses(d)) train_bypassed++;
      return;
    end
    if (probe_bypass.exists(d.id)) begin
      count_probe(d);
      tb_error($sformatf("%s retired as a bypass of store %0d although the younger store %0d overwrote its bytes",
                         d.describe(), d.payload.pred_ssn, d.exp_ssn));
      probe_bypass.delete(d.id);
    end
  endfunction

  virtual function void final_check();
    tb_info($sformatf("probe loads not renamed as a bypass: %0d of %0d episodes", EPISODES - probes_bypassed,
                      EPISODES));
    need("training loads retired as bypasses", train_bypassed, EPISODES);
    need("probe loads renamed as bypasses across an overlapping younger store", probes_bypassed, EPISODES * 3 / 4);
    need("probes with S2 narrower and inside the granule", probe_variant[VARIANT_INSIDE], 8);
    need("probes with S2 crossing the line boundary into the granule", probe_variant[VARIANT_FROM_BELOW], 8);
    need("probes with S2 crossing the line boundary out of the granule", probe_variant[VARIANT_INTO_ABOVE], 8);
    need("probe direct bypasses", probe_direct, 4);
    need("probe extract bypasses", probe_extract, 8);
    need("probes with S2 in the load's commit group", same_group, 8);
    need("probes with S2 one to three cycles ahead at C1", one_to_three_ahead, 4);
    tb_info($sformatf("probes with S2 more than three cycles ahead at C1: %0d", further_ahead));
    if (probes_flushed != probes_bypassed)
      tb_error($sformatf("%0d of %0d probe bypasses ended in a misspeculation flush", probes_flushed,
                         probes_bypassed));
    else tb_info($sformatf("every probe bypass ended in a misspeculation flush (%0d)", probes_flushed));
  endfunction
endclass

// Twelve loads at their own PCs read the granule of one sw S, each wider than S, so every trained
// one is renamed delayed on S. Drains are refused in long stretches, so S waits behind a full SB
// and its loads overflow the 8-entry delayed-load buffer, push each other out and replay.
class obl_tb_test_delayed_fanout extends obl_tb_test_bypass_base;
  localparam int PASSES = 48;
  localparam int FILL_STORES = 6;
  localparam int LOADS = 12;
  localparam int HOLD_PERIOD = 160;
  localparam int HOLD_CYCLES = 90;
  localparam int MARK_FAN_STORE = 61;
  localparam int MARK_FAN_LOAD = 62;

  obl_tb_dyn s_of_pass[int];
  int        waiting_on[longint unsigned];
  int        parked_on[longint unsigned];
  int        stores_with_full_fanout;
  int        stores_fanout_best;
  int        delayed_retired;
  int        full_cycles;
  int        backpressure_cycles;
  longint    first_parked[longint unsigned];

  function new();
    super.new("delayed_fanout");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.reexec_all = 0;
    cfg.group_min = 6;
    cfg.pct_drain_ready = 40;
  endfunction

  // Load shapes that cover a byte of S at offset 0 or 4 and a byte outside it
  function obl_tb_op fan_load(int index, longint unsigned granule_va);
    obl_tb_op op;
    case (index % 6)
      0: op = load(11 + index, granule_va, OBL_SIZE_D);
      1: op = load(11 + index, granule_va + 2, OBL_SIZE_W, 0);
      2: op = load(11 + index, granule_va + 3, OBL_SIZE_H, 0);
      3: op = load(11 + index, granule_va + 2, OBL_SIZE_W, 1);
      4: op = load(11 + index, granule_va + 3, OBL_SIZE_H, 1);
      default: op = load(TB_FP_BASE + index, granule_va, OBL_SIZE_D, 0, 1);
    endcase
    op.mark = MARK_FAN_LOAD;
    return op;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned granule_va;
      granule_va = addr(0, 3 + k % 8, k % 3);
      start_pass();
      op = pin(alu(10, (env.rnd.next() & 64'h7F7F_7F7F_7F7F_7F7F), 2));
      op.group_start = 1;
      void'(pin(alu(9, env.rnd.next(), 1)));
      for (int i = 0; i < FILL_STORES; i++) void'(pin(store(9, addr(1, 20 + (k + i) % 40, i % 8))));
      op = pin(store(10, granule_va + ((k % 2) ? 64'd4 : 64'd0), OBL_SIZE_W));
      op.mark = MARK_FAN_STORE;
      for (int i = 0; i < LOADS; i++) void'(pin(fan_load(i, granule_va)));
      void'(pin(alu(30, 64'(k), 1)));
    end
  endfunction

  // Drains are refused for most of every period, and S queues behind the fill stores
  virtual function void on_cycle(longint c);
    if (c % HOLD_PERIOD == 0) env.l1.hold_drains(c + HOLD_CYCLES);
  endfunction

  function obl_tb_dyn store_of(obl_tb_dyn d);
    obl_tb_dyn s;
    if (!env.core.store_of_ssn.exists(d.payload.pred_ssn)) return null;
    s = env.core.store_of_ssn[d.payload.pred_ssn];
    if (s.op.mark != MARK_FAN_STORE || s.op.wrong_path) return null;
    return s;
  endfunction

  virtual function void on_sample(longint c);
    int live;
    live = 0;
    foreach (env.sched.parked[i]) begin
      obl_tb_dyn d;
      obl_tb_dyn s;
      d = env.sched.parked[i];
      if (d.killed) continue;
      live++;
      if (d.park_cycle != c || d.op.mark != MARK_FAN_LOAD) continue;
      s = store_of(d);
      if (s == null) continue;
      if (!first_parked.exists(d.id)) begin
        first_parked[d.id] = c;
        parked_on[s.id]++;
        if (parked_on[s.id] > stores_fanout_best) stores_fanout_best = parked_on[s.id];
        if (parked_on[s.id] == DLB_ENTRIES) stores_with_full_fanout++;
      end
    end
    if (live >= DLB_ENTRIES) full_cycles++;
    if (live > 0 && vif.lsu_l1_drain[0].valid && !env.l1.drain_ready[0]) backpressure_cycles++;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    obl_tb_dyn s;
    if (d.op.mark != MARK_FAN_LOAD || d.outcome != OBL_OUTCOME_DELAYED) return;
    s = store_of(d);
    if (s == null) return;
    delayed_retired++;
    if (!s.drained || s.drain_cycle >= c)
      tb_error($sformatf("%s delayed on store %0d retired before that store drained", d.describe(),
                         d.payload.pred_ssn));
  endfunction

  virtual function void final_check();
    need("loads retired delayed on their pass's S", delayed_retired, PASSES * LOADS / 2);
    need("stores on which 8 or more of their loads parked", stores_with_full_fanout, PASSES / 4);
    tb_info($sformatf("most loads parked on one store: %0d", stores_fanout_best));
    need("cycles with the delayed-load buffer full", full_cycles, 100);
    need("parked loads pushed out", env.sched.push_outs, 10);
    need("replays because the delayed-load buffer was full", env.sb.replay_cause[OBL_REPLAY_DLB_FULL], 10);
    need("cycles with a drain refused while loads were parked", backpressure_cycles, 200);
  endfunction
endclass
