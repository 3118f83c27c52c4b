// Kernel stream replay, measured against the misspeculation and re-execution targets

class obl_tb_test_kernel extends obl_tb_test;
  localparam int L1_LINES = 512;
  localparam real MISSPEC_LIMIT = 30.0;
  localparam real REEXEC_LIMIT = 0.05;

  obl_tb_stream stream;
  string        path;
  string        kernel_name;

  // Load instances whose commit-port read was seen, flushed ones included
  bit           reexec_seen[obl_tb_dyn];
  bit           read_missed[obl_tb_dyn];
  int           reexec_loads;
  int           iss_checked;
  int           misspec_by_pc[logic [63:0]];
  obl_tb_csr_req reexec_read;
  obl_tb_csr_req misspec_read;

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

  // The engine's own counts, read once the stream has retired, for comparison only
  virtual function void on_cycle(longint c);
    if (reexec_read == null && stream != null && env.core.fetch_done() && env.core.rob.size() == 0) begin
      reexec_read = env.csr.push(0, CSR_LOADS_REEXEC);
      misspec_read = env.csr.push(0, CSR_MISSPEC);
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    string msg;
    if (!d.is_load() || !d.rn.dest_valid) return;
    iss_checked++;
    if (!stream.matches_iss(d, env.prf.read(d.value_tag()), msg)) tb_error(msg);
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d == null || f.cause != OBL_FLUSH_MISSPEC) return;
    if (!misspec_by_pc.exists(d.rn.pc)) misspec_by_pc[d.rn.pc] = 0;
    misspec_by_pc[d.rn.pc]++;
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
    string line;
    int listed;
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
    if (reexec_read != null && reexec_read.answered && misspec_read != null && misspec_read.answered)
      tb_info($sformatf("kernel %s: LOADS_REEXEC register %0d, MISSPEC register %0d", kernel_name,
                        reexec_read.rdata, misspec_read.rdata));
    listed = 0;
    foreach (misspec_by_pc[pc]) begin
      tb_info($sformatf("kernel %s: misspeculating load pc %0h, %0d times", kernel_name, pc, misspec_by_pc[pc]));
      listed++;
    end
    if (per_10k >= MISSPEC_LIMIT)
      tb_error($sformatf("kernel %s: %0.1f misspeculations per 10,000 committed loads, the target is under %0.0f",
                         kernel_name, per_10k, MISSPEC_LIMIT));
    if (reexec_fraction > REEXEC_LIMIT)
      tb_error($sformatf("kernel %s: re-executions come to %0.2f%% of committed loads, the target is at most %0.0f%%",
                         kernel_name, 100.0 * reexec_fraction, 100.0 * REEXEC_LIMIT));
  endfunction
endclass
