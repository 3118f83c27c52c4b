// Kernel stream replay, measured against the misspeculation and re-execution targets

typedef enum int {
  MISS_NORMAL_STALE,
  MISS_DELAYED_EARLY,
  MISS_BYPASS_WRONG_STORE,
  MISS_BYPASS_CHECK_FAILED,
  MISS_UNEXPLAINED,
  MISS_CLASSES
} obl_tb_miss_class_e;

class obl_tb_test_kernel extends obl_tb_test;
  localparam int L1_LINES = 512;
  localparam real MISSPEC_LIMIT = 30.0;
  localparam real REEXEC_LIMIT = 0.05;
  localparam int DIST_MAX = 127;

  obl_tb_stream stream;
  string        path;
  string        kernel_name;

  // Load instances whose commit-port read was seen, flushed ones included
  bit           reexec_seen[obl_tb_dyn];
  bit           read_missed[obl_tb_dyn];
  int           reexec_loads;
  int           iss_checked;
  obl_tb_csr_req reexec_read;
  obl_tb_csr_req misspec_read;
  obl_tb_csr_req cause_read[4];

  // Youngest retired store to each physical byte, split stores included
  obl_tb_dyn    youngest_store[longint unsigned];

  // Completion cycle of each load that read the L1
  longint       completed_at[obl_tb_dyn];

  // Misspeculating loads by class and PC, their youngest-store distances, and how often each
  // load PC retired with a prediction
  int           miss_count[MISS_CLASSES];
  int           miss_by_pc[MISS_CLASSES][logic [63:0]];
  string        miss_note[MISS_CLASSES][logic [63:0]];
  int           miss_distance[string];
  int           retired_by_pc[logic [63:0]];
  int           predicted_by_pc[logic [63:0]];

  function new();
    super.new("kernel");
  endfunction

  virtual function void configure();
    string root;
    cfg.directed = 1;
    cfg.reexec_all = 0;
    cfg.fault_pages = 0;
    cfg.evict_pm = 0;
    cfg.ext_write_pm = 0;
    cfg.pct_ppn_mismatch = 0;
    cfg.pct_tlb_present = 100;
    cfg.tlb_evict_pm = 0;
    cfg.pct_drain_ready = 90;
    cfg.max_cycles = 3000000;
    if (!$value$plusargs("STREAM=%s", path)) begin
      tb_error("the kernel test needs +STREAM=<stream file>");
      path = "";
    end else if (path.len() > 0 && path[0] != "/" && $value$plusargs("STREAM_ROOT=%s", root)) begin
      path = {root, "/", path};
    end
    kernel_name = path;
    for (int i = path.len() - 1; i >= 0; i--) if (path[i] == "/") begin
      kernel_name = path.substr(i + 1, path.len() - 1);
      break;
    end
    if (kernel_name.len() > 7 && kernel_name.substr(kernel_name.len() - 7, kernel_name.len() - 1) == ".stream")
      kernel_name = kernel_name.substr(0, kernel_name.len() - 8);
  endfunction

  // A one-bit predictor per PC decides which conditional branches were mispredicted
  function void predict_branches();
    bit last_taken[logic [63:0]];
    obl_tb_stream_op op;
    foreach (env.core.prog[i]) begin
      if (!$cast(op, env.core.prog[i]) || op.kind != TB_BRANCH) continue;
      if (!(op.mnemonic[0] == "b" || (op.mnemonic.len() > 3 && op.mnemonic.substr(0, 2) == "c.b"))) continue;
      op.mispredict = op.taken != (last_taken.exists(op.pc) ? last_taken[op.pc] : 1'b0);
      last_taken[op.pc] = op.taken;
    end
  endfunction

  virtual function void build();
    if (path == "") return;
    stream = new(path);
    if (stream.read_all(env.core.prog) == 0) begin
      tb_error($sformatf("stream %s holds no ops", path));
      return;
    end
    stream.install(env.tlb, env.mem, env.l1);
    env.l1.capacity_lines = L1_LINES;
    predict_branches();

    // Registers start at zero, as in the simulator
    for (int r = 1; r < TB_ARCH_REGS; r++) begin
      env.core.init_value[r] = '0;
      env.prf.value[r] = '0;
    end
    tb_info(stream.summary());
  endfunction

  // The engine's counters, read once the stream has retired
  virtual function void on_cycle(longint c);
    if (reexec_read == null && stream != null && env.core.fetch_done() && env.core.rob.size() == 0) begin
      reexec_read = env.csr.push(0, CSR_LOADS_REEXEC);
      misspec_read = env.csr.push(0, CSR_MISSPEC);
      cause_read[0] = env.csr.push(0, CSR_CAUSE_SSBF);
      cause_read[1] = env.csr.push(0, CSR_CAUSE_STAMP);
      cause_read[2] = env.csr.push(0, CSR_CAUSE_BYPASS);
      cause_read[3] = env.csr.push(0, CSR_CAUSE_AGED);
    end
  endfunction

  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.is_load() && !d.is_extract()) completed_at[d] = c;
  endfunction

  // A load reads L1 in LD1, two cycles before it completes. The low granule of a load that
  // crosses one is read a cycle earlier still.
  function longint read_cycle(obl_tb_dyn d, int i);
    if (!completed_at.exists(d)) return -1;
    if (int'(d.paddr[2:0]) + d.op.nbytes() > 8 && int'(d.paddr[2:0]) + i < 8) return completed_at[d] - 3;
    return completed_at[d] - 2;
  endfunction

  // The part of a store that wrote this byte: a split store drains its high granule separately
  static function obl_tb_dyn store_part(obl_tb_dyn st, longint unsigned pa);
    if (st.split && st.high_part != null && pa[55:3] != st.paddr[55:3]) return st.high_part;
    return st;
  endfunction

  // An older store to one of the load's bytes reached L1 in or after the load's read, which then
  // returned the old bytes. Sets the cycles of the first such byte for the note.
  function bit read_before_drain(obl_tb_dyn d, output longint read_at, output longint drain_at);
    longint unsigned pa;
    longint when;
    read_at = -1;
    drain_at = -1;
    for (int i = 0; i < d.op.nbytes(); i++) begin
      pa = 64'(d.byte_paddr[i]);
      if (!youngest_store.exists(pa)) continue;
      read_at = read_cycle(d, i);
      if (read_at < 0) return 0;
      if (!env.mem.drained_by(store_part(youngest_store[pa], pa), when) || when >= read_at) begin
        drain_at = when;
        return 1;
      end
      if (when > drain_at) drain_at = when;
    end
    return 0;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    string msg;
    if (d.is_store() && !d.exp_fault)
      for (int i = 0; i < d.op.nbytes(); i++) youngest_store[64'(d.byte_paddr[i])] = d;
    if (!d.is_load() || !d.rn.dest_valid) return;
    if (!retired_by_pc.exists(d.rn.pc)) begin
      retired_by_pc[d.rn.pc] = 0;
      predicted_by_pc[d.rn.pc] = 0;
    end
    retired_by_pc[d.rn.pc]++;
    if (d.outcome != OBL_OUTCOME_NORMAL) predicted_by_pc[d.rn.pc]++;
    iss_checked++;
    if (!stream.matches_iss(d, env.prf.read(d.value_tag()), msg)) tb_error(msg);
  endfunction

  // The flushing load is the oldest op, so every older store has retired and the youngest one
  // to each byte is known. A byte no retired store wrote still holds the kernel's initial value.
  function obl_tb_miss_class_e classify(obl_tb_dyn d, output string note, output int distance);
    obl_ssn_t pred;
    obl_ssn_t newest;
    obl_ssn_t ssn;
    obl_tb_dyn store;
    obl_tb_stream_op op;
    bit any_store;
    bit all_pred;
    bit newer_than_pred;
    bit late_drain;
    longint read_at;
    longint drain_at;
    longint unsigned pa;
    pred = d.payload.pred_ssn;
    store = null;
    any_store = 0;
    all_pred = 1;
    newer_than_pred = 0;
    newest = pred;
    for (int i = 0; i < d.op.nbytes(); i++) begin
      pa = 64'(d.byte_paddr[i]);
      if (!youngest_store.exists(pa)) begin
        all_pred = 0;
        continue;
      end
      ssn = youngest_store[pa].exp_ssn;
      if (!any_store || obl_ssn_newer(ssn, newest)) begin
        newest = ssn;
        store = youngest_store[pa];
      end
      any_store = 1;
      if (ssn != pred) all_pred = 0;
      if (obl_ssn_newer(ssn, pred)) newer_than_pred = 1;
    end
    distance = any_store ? int'(16'(d.exp_ssn - newest)) : -1;
    note = $sformatf("%0d-byte load at offset %0d", d.op.nbytes(), d.paddr[2:0]);
    if ($cast(op, d.op)) note = {op.mnemonic, " ", note};
    if (!any_store) note = {note, ", no older store writes its bytes"};
    else note = $sformatf("%s, youngest store %0d back (%0d bytes at offset %0d%s)", note,
                          16'(d.exp_ssn - newest), store.op.nbytes(), store.paddr[2:0],
                          $cast(op, store.op) ? {" ", op.mnemonic} : "");
    if (d.outcome != OBL_OUTCOME_NORMAL)
      note = $sformatf("%s, %s predicted %0d back, bypass_shift %0d", note, d.outcome.name(),
                       16'(d.exp_ssn - pred), d.payload.bypass_shift);

    // A load that read L1 reads a stale value only when a store to its bytes drained in or after
    // that read, because the kernel runs without external writes
    late_drain = 0;
    if (d.outcome inside {OBL_OUTCOME_NORMAL, OBL_OUTCOME_DELAYED}) begin
      late_drain = read_before_drain(d, read_at, drain_at);
      if (!completed_at.exists(d)) note = {note, ", no completion seen"};
      else if (late_drain && drain_at < 0)
        note = $sformatf("%s, read L1 in cycle %0d before its store drained", note, read_at);
      else if (late_drain)
        note = $sformatf("%s, read L1 in cycle %0d, its store drained in cycle %0d", note, read_at, drain_at);
      else if (any_store)
        note = $sformatf("%s, read L1 in cycle %0d, after its stores drained (last in cycle %0d)", note, read_at,
                         drain_at);
    end
    case (d.outcome)
      OBL_OUTCOME_NORMAL: return late_drain ? MISS_NORMAL_STALE : MISS_UNEXPLAINED;
      OBL_OUTCOME_DELAYED: return newer_than_pred && late_drain ? MISS_DELAYED_EARLY : MISS_UNEXPLAINED;
      default: return all_pred ? MISS_BYPASS_CHECK_FAILED : MISS_BYPASS_WRONG_STORE;
    endcase
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    obl_tb_miss_class_e kind;
    string note;
    string key;
    int distance;
    if (d == null || f.cause != OBL_FLUSH_MISSPEC || !d.is_load()) return;
    kind = classify(d, note, distance);
    // Distances past the predictor's reach of 127 are kept together
    if (distance < 0) key = $sformatf("%0d %0h none", kind, d.rn.pc);
    else if (distance > DIST_MAX) key = $sformatf("%0d %0h over %0d", kind, d.rn.pc, DIST_MAX);
    else key = $sformatf("%0d %0h %0d", kind, d.rn.pc, distance);
    if (!miss_distance.exists(key)) miss_distance[key] = 0;
    miss_distance[key]++;
    miss_count[kind]++;
    if (!miss_by_pc[kind].exists(d.rn.pc)) miss_by_pc[kind][d.rn.pc] = 0;
    miss_by_pc[kind][d.rn.pc]++;
    miss_note[kind][d.rn.pc] = note;
    if (kind == MISS_UNEXPLAINED)
      tb_error($sformatf("kernel %s: misspeculating %s fits no class: %s", kernel_name, d.describe(), note));
  endfunction

  // Youngest-store distances of one class and PC, as "distance xcount" pairs
  function string distances(int kind, logic [63:0] pc);
    string s;
    string prefix;
    s = "";
    prefix = $sformatf("%0d %0h ", kind, pc);
    foreach (miss_distance[key]) begin
      if (key.len() <= prefix.len() || key.substr(0, prefix.len() - 1) != prefix) continue;
      s = {s, s == "" ? "" : ", ", key.substr(prefix.len(), key.len() - 1), $sformatf(" x%0d", miss_distance[key])};
    end
    return s;
  endfunction

  static function string class_name(obl_tb_miss_class_e kind);
    case (kind)
      MISS_NORMAL_STALE: return "normal load read a stale value";
      MISS_DELAYED_EARLY: return "delayed load left before its store drained";
      MISS_BYPASS_WRONG_STORE: return "bypass from the wrong store";
      MISS_BYPASS_CHECK_FAILED: return "bypass from the right store failed the check";
      default: return "not explained by the reference model";
    endcase
  endfunction

  // A commit-port read belongs to the oldest load in C5 or later with that granule that has not
  // read yet, or to one whose last read missed, so repeats after a miss count once. Ops flushed
  // in this cycle are gone already.
  virtual function void on_sample(longint c);
    obl_l1_commit_req_t req;
    obl_tb_dyn d;
    req = vif.lsu_l1_commit_req_c5;
    if (!req.valid) return;
    for (int i = 0; i < env.core.n_entered; i++) begin
      d = env.core.rob[i];
      if (!d.is_load() || d.granule != req.paddr[55:3] || d.entry_cycle + 4 > c) continue;
      if (reexec_seen.exists(d)) begin
        if (!read_missed[d]) continue;
        read_missed[d] = !env.l1.commit_next.hit;
        return;
      end
      reexec_seen[d] = 1;
      read_missed[d] = !env.l1.commit_next.hit;
      reexec_loads++;
      return;
    end
  endfunction

  virtual function void final_check();
    longint loads;
    longint misspec;
    real per_10k;
    real reexec_fraction;
    longint cause_sum;
    bit registers_read;
    loads = env.sb.total_loads;
    misspec = env.sb.total_flush_cause[OBL_FLUSH_MISSPEC];
    if (stream == null || loads == 0) begin
      tb_error($sformatf("kernel %s committed no loads", kernel_name));
      return;
    end
    if (env.core.next_retire_seq != env.core.prog.size())
      tb_error($sformatf("kernel %s retired %0d of %0d ops", kernel_name, env.core.next_retire_seq,
                         env.core.prog.size()));
    per_10k = 10000.0 * real'(misspec) / real'(loads);
    reexec_fraction = real'(reexec_loads) / real'(loads);
    tb_info($sformatf("kernel %s: %0d committed loads, %0d checked against Spike, %0d misspeculations (%0.1f per 10,000, target under %0.0f), %0d re-executions (%0.2f%% of committed loads, target at most %0.0f%%)",
                      kernel_name, loads, iss_checked, misspec, per_10k, MISSPEC_LIMIT, reexec_loads,
                      100.0 * reexec_fraction, 100.0 * REEXEC_LIMIT));
    tb_info($sformatf("kernel %s: retired loads by outcome normal %0d, delayed %0d, direct %0d, extract %0d",
                      kernel_name, env.sb.outcome_retired[OBL_OUTCOME_NORMAL],
                      env.sb.outcome_retired[OBL_OUTCOME_DELAYED], env.sb.outcome_retired[OBL_OUTCOME_DIRECT],
                      env.sb.outcome_retired[OBL_OUTCOME_EXTRACT]));

    // The targets are specified for the full sizes, and the reduced sizes change how far rename
    // runs ahead of training
    if (!FULL_SIZES)
      tb_info($sformatf("kernel %s: misspeculation and re-execution targets not checked at reduced sizes", kernel_name));
    else if (per_10k >= MISSPEC_LIMIT)
      tb_error($sformatf("kernel %s: %0.1f misspeculations per 10,000 committed loads, the target is under %0.0f",
                         kernel_name, per_10k, MISSPEC_LIMIT));
    if (FULL_SIZES && reexec_fraction > REEXEC_LIMIT)
      tb_error($sformatf("kernel %s: re-executions come to %0.2f%% of committed loads, the target is at most %0.0f%%",
                         kernel_name, 100.0 * reexec_fraction, 100.0 * REEXEC_LIMIT));

    // Misspeculations by class
    tb_info($sformatf("kernel %s: misspeculations by class: normal stale %0d, delayed early %0d, bypass wrong store %0d, bypass right store failed check %0d, unexplained %0d",
                      kernel_name, miss_count[MISS_NORMAL_STALE], miss_count[MISS_DELAYED_EARLY],
                      miss_count[MISS_BYPASS_WRONG_STORE], miss_count[MISS_BYPASS_CHECK_FAILED],
                      miss_count[MISS_UNEXPLAINED]));
    for (int k = 0; k < MISS_CLASSES; k++) begin
      logic [63:0] pc;
      if (miss_by_pc[k].first(pc))
        do
          tb_info($sformatf("kernel %s: %s: pc %0h, %0d times, youngest store back by %s; %0d of %0d retired instances predicted; last: %s",
                            kernel_name, class_name(obl_tb_miss_class_e'(k)), pc, miss_by_pc[k][pc],
                            distances(k, pc), predicted_by_pc.exists(pc) ? predicted_by_pc[pc] : 0,
                            retired_by_pc.exists(pc) ? retired_by_pc[pc] : 0, miss_note[k][pc]));
        while (miss_by_pc[k].next(pc));
    end
    if (miss_count[MISS_UNEXPLAINED] > 0)
      tb_error($sformatf("kernel %s: %0d misspeculations that no older store explains", kernel_name,
                         miss_count[MISS_UNEXPLAINED]));

    // Re-execution causes from the registers, which must split LOADS_REEXEC exactly
    registers_read = reexec_read != null && reexec_read.answered && misspec_read != null &&
                     misspec_read.answered;
    foreach (cause_read[i]) registers_read &= cause_read[i] != null && cause_read[i].answered;
    if (!registers_read) begin
      tb_error($sformatf("kernel %s: the counters were not read at the end of the stream", kernel_name));
    end else begin
      cause_sum = longint'(cause_read[0].rdata) + longint'(cause_read[1].rdata) +
                  longint'(cause_read[2].rdata) + longint'(cause_read[3].rdata);
      tb_info($sformatf("kernel %s: LOADS_REEXEC register %0d, MISSPEC register %0d", kernel_name,
                        reexec_read.rdata, misspec_read.rdata));
      tb_info($sformatf("kernel %s: re-executions by filter term: SSBF newer than ref_ssn %0d, stamp newer than ref_evt %0d, bypass check failed %0d, aged %0d (sum %0d)",
                        kernel_name, cause_read[0].rdata, cause_read[1].rdata, cause_read[2].rdata,
                        cause_read[3].rdata, cause_sum));
      if (cause_sum != longint'(reexec_read.rdata))
        tb_error($sformatf("kernel %s: REEXEC_SSBF + REEXEC_STAMP + REEXEC_BYPASS + REEXEC_AGED = %0d, LOADS_REEXEC is %0d",
                           kernel_name, cause_sum, reexec_read.rdata));
    end
  endfunction
endclass
