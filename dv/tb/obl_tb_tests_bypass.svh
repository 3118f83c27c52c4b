// Bypass outcomes at the top level: direct, extract and delayed loads after training

class obl_tb_test_bypass_base extends obl_tb_test;
  int     body_index;
  longint quiet_since = -1;

  function new(string name);
    super.new(name);
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.group_min = 1;
    cfg.max_cycles = 600000;
  endfunction

  // Each op of one pass through the body gets the PC of its position, so the predictor sees a loop
  function void start_pass();
    body_index = 0;
  endfunction

  function obl_tb_op pin(obl_tb_op op);
    op.pc_fixed = 1;
    op.fixed_pc = 64'h2_0000 + 64'(body_index) * 4;
    op.fixed_history = 16'h5A5A;
    body_index++;
    return op;
  endfunction

  // Set once every op is fetched and the ROB has stayed empty for gap cycles, so the next pass
  // sees the training of the one before it
  function bit rob_quiet_for(longint c, int gap);
    if (!env.core.fetch_done() || env.core.rob.size() != 0) begin
      quiet_since = -1;
      return 0;
    end
    if (quiet_since < 0) quiet_since = c;
    if (c - quiet_since < longint'(gap)) return 0;
    quiet_since = -1;
    return 1;
  endfunction

  function int retired_bypasses(obl_tb_dyn d);
    return d.is_direct() || d.is_extract();
  endfunction
endclass

// A correct 8-byte bypass: the load's consumer issues as soon as the store's data producer is done
class obl_tb_test_bypass_direct_zero_cycle extends obl_tb_test_bypass_base;
  localparam int PASSES = 80;

  int measured;
  int late;
  int worst;
  int held_by_pipes;
  int normal_measured;
  longint normal_extra;
  int offered_count[longint];
  bit offered_at[longint];

  function new();
    super.new("bypass_direct_zero_cycle");
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned va;
      va = addr(0, k % 8, 1);
      start_pass();
      op = pin(alu(10, cfg.base_value(0) + 64'(8 * (k % 16)), 14));
      op.group_start = 1;
      void'(pin(store(10, va)));
      void'(pin(load(11, va)));
      op = pin(add(TB_LOAD));
      op.dest = 12;
      op.base = 11;
      op.imm = 12'(k % 4 * 8);
      void'(pin(alu(13, 64'(k), 1)));
    end
  endfunction

  // The consumer is the load that uses register 11 as its base
  virtual function void on_issue(obl_tb_dyn d, int pipe, longint c);
    obl_tb_dyn producer;
    obl_tb_dyn bypassed;
    longint earliest;
    if (d.op.base != 11 || d.issues != 1 || d.op.wrong_path) return;
    producer = null;
    bypassed = null;
    foreach (env.core.rob[i]) begin
      obl_tb_dyn x;
      x = env.core.rob[i];
      if (x.id >= d.id) break;
      if (x.op.dest == 11 && x.is_load()) bypassed = x;
      if (x.op.dest == 10 && x.op.kind == TB_ALU) producer = x;
    end
    if (bypassed == null || producer == null || !producer.executed) return;
    earliest = producer.exec_cycle + 1;
    if (d.rn2_cycle + 1 > earliest) earliest = d.rn2_cycle + 1;
    if (bypassed.is_direct()) begin
      measured++;
      if (c > earliest && !skipped_between(d, earliest, c - 1)) held_by_pipes++;
      else if (c > earliest) begin
        late++;
        if (c - earliest > worst) worst = int'(c - earliest);
        tb_info($sformatf("%s issued in cycle %0d, its base was ready for cycle %0d", d.describe(), c, earliest));
      end
    end else if (bypassed.outcome == OBL_OUTCOME_NORMAL && bypassed.completed) begin
      normal_measured++;
      normal_extra += c - earliest;
    end
  endfunction

  // A consumer waits without a wake-up fault in a cycle in which it was offered to a pipe whose
  // ready was low, or every pipe was offered an older load
  virtual function void on_sample(longint c);
    for (int p = 0; p < LOAD_PIPES; p++)
      if (env.sched.offered[p] != null) begin
        offered_count[c]++;
        offered_at[offer_key(env.sched.offered[p], c)] = 1;
      end
  endfunction

  function longint offer_key(obl_tb_dyn d, longint c);
    return c * 64'd1048576 + longint'(d.id % 1048576);
  endfunction

  function bit skipped_between(obl_tb_dyn d, longint first, longint last);
    for (longint t = first; t <= last; t++)
      if (!offered_at.exists(offer_key(d, t)) && (!offered_count.exists(t) || offered_count[t] < LOAD_PIPES))
        return 1;
    return 0;
  endfunction

  virtual function void final_check();
    need("consumers of a direct bypass measured", measured, 20);
    tb_info($sformatf("consumers that waited for a free pipe: %0d", held_by_pipes));
    if (normal_measured > 0)
      tb_info($sformatf("consumers of a normal load: %0d, %0.1f cycles after the producer on average",
                        normal_measured, real'(normal_extra) / real'(normal_measured)));
    if (late > 0)
      tb_error($sformatf("%0d of %0d consumers of a direct bypass issued late, up to %0d cycles after the store's data producer",
                         late, measured, worst));
    else
      tb_info($sformatf("direct bypass adds 0 cycles in all %0d measured consumers", measured));
  endfunction
endclass

// Review R1 at the bypass level: narrow pairs must truncate and extend after the predictor trained
class obl_tb_test_r1_narrow_bypass extends obl_tb_test_bypass_base;
  localparam int PASSES = 60;

  int bypassed[3];
  int retired[3];

  function new();
    super.new("r1_narrow_bypass");
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned va;
      va = addr(0, 2 + k % 4, 0);
      start_pass();

      // Byte counter at 255 incremented to 0x100, stored with sb and read back with lbu
      op = pin(alu(10, 64'h100, 3));
      op.group_start = 1;
      void'(pin(store(10, va, OBL_SIZE_B)));
      op = pin(load(11, va, OBL_SIZE_B, 1));
      op.mark = 1;

      // sw with bit 31 set, read with lwu
      op = pin(alu(12, 64'h0000_0001_8000_0000 | 64'(k), 3));
      op.group_start = 1;
      void'(pin(store(12, va + 8, OBL_SIZE_W)));
      op = pin(load(13, va + 8, OBL_SIZE_W, 1));
      op.mark = 2;

      // sb 0x80, read with lb
      op = pin(alu(14, 64'h0000_0000_0000_0180, 3));
      op.group_start = 1;
      void'(pin(store(14, va + 16, OBL_SIZE_B)));
      op = pin(load(15, va + 16, OBL_SIZE_B, 0));
      op.mark = 3;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    logic [63:0] value;
    logic [63:0] expected;
    if (!d.is_load() || d.op.mark == 0) return;
    value = env.prf.read(d.value_tag());
    case (d.op.mark)
      1: expected = 64'h0;
      2: expected = {32'h0, 1'b1, value[30:0]};
      default: expected = 64'hFFFF_FFFF_FFFF_FF80;
    endcase
    if (value != expected)
      tb_error($sformatf("%s outcome %0d returned %016h, expected %016h", d.describe(), d.outcome, value,
                         expected));
    retired[d.op.mark - 1]++;
    if (retired_bypasses(d)) bypassed[d.op.mark - 1]++;
  endfunction

  virtual function void final_check();
    need("sb 0x100 then lbu, bypassed", bypassed[0], 10);
    need("sw bit 31 then lwu, bypassed", bypassed[1], 10);
    need("sb 0x80 then lb, bypassed", bypassed[2], 10);
  endfunction
endclass

// Review R3: the store's data register is overwritten and retired before the extract op issues
class obl_tb_test_r3_extract_overwrite extends obl_tb_test_bypass_base;
  localparam int PASSES = 60;

  int extracts;
  int overwritten_first;

  function new();
    super.new("r3_extract_overwrite");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.extract_after_retire = 1;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned va;
      va = addr(0, 6 + k % 4, 2);
      start_pass();
      op = pin(alu(10, 64'h1122_3344_5566_7700 + 64'(k), 2));
      op.group_start = 1;
      void'(pin(store(10, va)));
      void'(pin(alu(10, 64'hDEAD_0000 + 64'(k), 1)));
      op = pin(load(11, va + 4, OBL_SIZE_W, 1));
      op.mark = 1;
      void'(pin(alu(16, 64'(k), 1)));
    end
  endfunction

  // The overwrite of register 10 is the op just ahead of the load. An extract op waits until
  // every older op has retired, because the ROB retires the overwrite only with the group ahead.
  virtual function void on_issue(obl_tb_dyn d, int pipe, longint c);
    if (d.op.mark != 1 || !d.is_extract() || d.issues != 1) return;
    extracts++;
    if (env.core.next_retire_seq >= d.op.seq) overwritten_first++;
  endfunction

  virtual function void final_check();
    need("extract ops issued", extracts, 10);
    need("extract ops issued after the overwrite of their source retired", overwritten_first, 10);
  endfunction
endclass

// A wrong-path load bypasses from a wrong-path store, and the refetched load must not use it
class obl_tb_test_bypass_squashed_store extends obl_tb_test_bypass_base;
  localparam int PASSES = 80;

  int wrong_bypasses;
  int right_bypasses;

  function new();
    super.new("bypass_squashed_store");
  endfunction

  virtual function void build();
    obl_tb_op op;
    obl_tb_op wrong_alu;
    obl_tb_op wrong_store;
    obl_tb_op wrong_load;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned va;
      va = addr(0, 10, 3);
      start_pass();
      op = pin(add(TB_BRANCH));
      op.group_start = 1;
      op.delay = 12;
      op.mispredict = k >= 20 && k % 3 == 0;
      void'(pin(alu(10, 64'h0BAD_0000_0000_0000 | 64'(k), 2)));
      void'(pin(store(10, va)));
      void'(pin(load(11, va)));
      void'(pin(alu(12, 64'(k), 1)));
    end

    // The wrong path runs the same body with the same PCs and another value
    wrong_alu = new env.core.prog[1];
    wrong_alu.value = 64'hFFFF_EEEE_DDDD_CCCC;
    wrong_store = new env.core.prog[2];
    wrong_load = new env.core.prog[3];
    env.core.wrong_template.push_back(wrong_alu);
    env.core.wrong_template.push_back(wrong_store);
    env.core.wrong_template.push_back(wrong_load);
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.is_load() && retired_bypasses(d)) right_bypasses++;
  endfunction

  virtual function void on_sample(longint c);
    foreach (env.core.rob[i]) begin
      obl_tb_dyn d;
      d = env.core.rob[i];
      if (d.op.wrong_path && d.is_load() && d.rn2_cycle == c && retired_bypasses(d)) wrong_bypasses++;
    end
  endfunction

  virtual function void final_check();
    need("wrong-path loads bypassing from a store that is squashed later", wrong_bypasses, 5);
    need("refetched loads retired as bypasses", right_bypasses, 10);
  endfunction
endclass

// Narrow-store and wide-load pairs come out delayed and wait for the store to drain
class obl_tb_test_delayed_load extends obl_tb_test_bypass_base;
  localparam int PASSES = 60;

  int delayed_retired;

  function new();
    super.new("delayed_load");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.pct_drain_ready = 40;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned va;
      va = addr(0, 12 + k % 2, 4);
      start_pass();
      op = pin(alu(10, 64'h7766_5544_3322_1100 + 64'(k), 2));
      op.group_start = 1;
      void'(pin(store(10, va, OBL_SIZE_W)));
      void'(pin(load(11, va)));
      void'(pin(store(10, va + 16, OBL_SIZE_B)));
      void'(pin(load(12, va + 16, OBL_SIZE_H, 1)));
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.is_load() && d.outcome == OBL_OUTCOME_DELAYED) delayed_retired++;
  endfunction

  virtual function void final_check();
    need("delayed loads retired", delayed_retired, 20);
    need("delayed loads parked until their store drained", env.sched.parks, 5);
    need("parked loads that left the buffer", env.sched.unparks, 5);
  endfunction
endclass

// A trained load whose predicted store is an AMO or an SC in some passes. It must be renamed
// delayed, wait for the atomic to retire, and read the value the atomic left in memory.
class obl_tb_test_prediction_at_atomic extends obl_tb_test_bypass_base;
  localparam int TRAIN = 12;
  localparam int STORE_RUN = 4;
  localparam int PASSES = TRAIN + 36 * (STORE_RUN + 1);
  localparam int PASS_GAP = 10;

  obl_tb_kind_e kind_of_pass[int];
  int           pass_of_seq[int unsigned];
  obl_outcome_e last_store_pass_outcome = OBL_OUTCOME_NORMAL;
  int           confident_store_passes;
  int           delayed_at[obl_tb_kind_e];
  int           normal_at[obl_tb_kind_e];
  int           sc_ok;
  int           sc_failed;
  int           built;

  function new();
    super.new("prediction_at_atomic");
  endfunction

  // Passes after training repeat four stores and an atomic, with the atomic an AMO, an SC without
  // a reservation and an SC behind an LR of its line in turn. A failed SC leaves the distance one
  // pass longer, so its entry loses its confidence, and the four store passes after it train the
  // entry back to 3 before the next atomic.
  function obl_tb_kind_e pass_kind(int k);
    if (k < TRAIN || (k - TRAIN) % (STORE_RUN + 1) != STORE_RUN) return TB_STORE;
    case (((k - TRAIN) / (STORE_RUN + 1)) % 3)
      0: return TB_AMO;
      default: return TB_SC;
    endcase
  endfunction

  function bit pass_reserves(int k);
    return pass_kind(k) == TB_SC && ((k - TRAIN) / (STORE_RUN + 1)) % 3 == 2;
  endfunction

  function void build_pass(int k);
    obl_tb_op op;
    longint unsigned va;
    obl_tb_kind_e kind;
    va = addr(0, 20 + k % 4, 2);
    kind = pass_kind(k);
    start_pass();
    op = pin(alu(20, va, 1));
    op.group_start = 1;
    void'(pin(alu(21, pass_reserves(k) ? va : addr(2, 40, 0), 1)));
    void'(pin(alu(10, 64'h0102_0304_0506_0700 + 64'(k), 2)));
    void'(pin(atomic(TB_LR, 14, 21)));
    if (kind == TB_STORE) op = pin(store(10, va));
    else op = pin(atomic(kind, 12, 20, 10, OBL_SIZE_D, OBL_AMO_ADD));
    op = pin(load(11, va));
    op.mark = MARK_LOAD;
    kind_of_pass[k] = kind;
    pass_of_seq[op.seq] = k;
    void'(pin(alu(13, 64'(k), 1)));
    built++;
  endfunction

  virtual function void build();
    build_pass(0);
  endfunction

  // A pass is renamed only once the one before it has retired and trained the predictor, so the
  // confidence a load sees does not depend on how many passes the sizes keep in flight
  virtual function void on_cycle(longint c);
    if (built >= PASSES) return;
    if (rob_quiet_for(c, PASS_GAP)) build_pass(built);
  endfunction

  virtual function bit busy();
    return built < PASSES;
  endfunction

  // The outcome counts only when the last store pass before it bypassed, so the entry was confident
  virtual function void on_retire(obl_tb_dyn d, longint c);
    obl_tb_kind_e kind;
    obl_tb_dyn target;
    if (d.op.kind == TB_SC) begin
      if (d.sc_failed) sc_failed++;
      else sc_ok++;
    end
    if (d.op.mark != MARK_LOAD || !pass_of_seq.exists(d.op.seq)) return;
    kind = kind_of_pass[pass_of_seq[d.op.seq]];
    if (kind == TB_STORE) begin
      last_store_pass_outcome = d.outcome;
      if (retired_bypasses(d)) confident_store_passes++;
      return;
    end
    if (!(last_store_pass_outcome inside {OBL_OUTCOME_DIRECT, OBL_OUTCOME_EXTRACT})) return;
    target = env.core.store_of_ssn.exists(d.payload.pred_ssn) ? env.core.store_of_ssn[d.payload.pred_ssn] : null;
    if (d.outcome == OBL_OUTCOME_DELAYED && target != null && target.op.kind == kind) delayed_at[kind]++;
    else if (d.outcome == OBL_OUTCOME_NORMAL) normal_at[kind]++;
    else
      tb_error($sformatf("%s behind a confident prediction of the %s in its pass has outcome %0d pred_ssn %0d",
                         d.describe(), kind.name(), d.outcome, d.payload.pred_ssn));
  endfunction

  virtual function void final_check();
    need("store passes retired as bypasses", confident_store_passes, 40);
    need("confident loads delayed on an AMO", delayed_at[TB_AMO], 4);
    need("confident loads delayed on an SC", delayed_at[TB_SC], 8);
    need("successful SCs", sc_ok, 3);
    need("failed SCs", sc_failed, 3);
    tb_info($sformatf("prediction_at_atomic: loads renamed normal behind an AMO %0d, behind an SC %0d",
                      normal_at[TB_AMO], normal_at[TB_SC]));
  endfunction
endclass

// One load PC reached on two paths. On path A the load's store is the nearest older store
// (distance 0), on path B another store comes between them (distance 1). The passes alternate, so
// the path-insensitive entry keeps distance 0 and never gets past confidence 1. Only entries of
// the path-sensitive table can reach confidence 3, so a direct bypass on path B needs its entry.
class obl_tb_test_path_sensitive_bypass extends obl_tb_test_bypass_base;
  localparam int PASSES = 96;
  localparam logic [15:0] HISTORY_A = 16'h5A5A;
  localparam logic [15:0] HISTORY_B = 16'h93C6;

  int pass_of[int unsigned];
  int direct_late[2];
  int retired_late[2];
  int misspec_late[2];

  function new();
    super.new("path_sensitive_bypass");
  endfunction

  function obl_tb_op place(obl_tb_op op, int position, logic [15:0] history);
    op.pc_fixed = 1;
    op.fixed_pc = 64'h3_0000 + 64'(position) * 4;
    op.fixed_history = history;
    return op;
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned x;
      longint unsigned y;
      bit path_b;
      logic [15:0] history;
      x = addr(0, k % 8, 1);
      y = addr(1, k % 8, 2);
      path_b = k % 2;
      history = path_b ? HISTORY_B : HISTORY_A;
      op = place(alu(10, 64'h0123_4567_0000_0000 + 64'(k), 14), 0, history);
      op.group_start = 1;
      void'(place(store(10, x), 1, history));
      if (path_b) begin
        void'(place(alu(12, 64'hFEDC_BA98_0000_0000 + 64'(k), 2), 2, history));
        void'(place(store(12, y), 3, history));
      end else begin
        void'(place(alu(13, 64'(k), 1), 4, history));
      end
      op = place(load(11, x), 5, history);
      op.mark = path_b ? 2 : 1;
      pass_of[op.seq] = k;
      void'(place(alu(14, 64'(k), 1), 6, history));
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (!d.is_load() || d.op.mark == 0 || d.op.wrong_path) return;
    if (pass_of[d.op.seq] < PASSES / 2) return;
    retired_late[d.op.mark - 1]++;
    if (d.is_direct()) direct_late[d.op.mark - 1]++;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || d.op.mark == 0 || f.cause != OBL_FLUSH_MISSPEC) return;
    if (pass_of[d.op.seq] >= PASSES / 2) misspec_late[d.op.mark - 1]++;
  endfunction

  virtual function void final_check();
    tb_info($sformatf("second half: path A %0d of %0d loads direct, path B %0d of %0d loads direct",
                      direct_late[0], retired_late[0], direct_late[1], retired_late[1]));
    need("path A loads retired as direct bypasses in the second half", direct_late[0], 20);
    need("path B loads retired as direct bypasses in the second half", direct_late[1], 20);
    if (misspec_late[0] + misspec_late[1] > 0)
      tb_error($sformatf("trained loads misspeculated in the second half: path A %0d, path B %0d",
                         misspec_late[0], misspec_late[1]));
  endfunction
endclass

// Eight trained loads of one 8-byte store. The producer's mapping holds the store's data register,
// so at most six loads can take it before the live count reaches 7, and the rest must be delayed.
class obl_tb_test_share_limit extends obl_tb_test_bypass_base;
  localparam int PASSES = 80;
  localparam int LOADS = 8;
  localparam int BYPASS_MAX = 6;

  int pass_of[int unsigned];
  int bypassed_in_pass[int];
  int delayed_in_pass[int];

  function new();
    super.new("share_limit");
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int k = 0; k < PASSES; k++) begin
      longint unsigned x;
      x = addr(0, k % 8, 3);
      start_pass();
      op = pin(alu(10, 64'h5151_0000_0000_0000 + 64'(k), 14));
      op.group_start = 1;
      void'(pin(store(10, x)));
      for (int i = 0; i < LOADS; i++) begin
        op = pin(load(11 + i, x));
        op.mark = 1;
        pass_of[op.seq] = k;
      end
      void'(pin(alu(20, 64'(k), 1)));
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int k;
    if (!d.is_load() || d.op.mark != 1 || d.op.wrong_path) return;
    k = pass_of[d.op.seq];
    if (retired_bypasses(d)) begin
      bypassed_in_pass[k]++;
      if (bypassed_in_pass[k] > BYPASS_MAX)
        tb_error($sformatf("%s is load %0d of pass %0d to bypass from one data register, at most %0d may",
                           d.describe(), bypassed_in_pass[k], k, BYPASS_MAX));
    end else if (d.outcome == OBL_OUTCOME_DELAYED) begin
      delayed_in_pass[k]++;
    end
  endfunction

  virtual function void final_check();
    int full_passes;
    full_passes = 0;
    foreach (bypassed_in_pass[k])
      if (k >= PASSES / 2 && bypassed_in_pass[k] == BYPASS_MAX && delayed_in_pass.exists(k) &&
          delayed_in_pass[k] == LOADS - BYPASS_MAX)
        full_passes++;
    need("trained passes with six bypasses and two delayed loads", full_passes, 20);
  endfunction
endclass
