// Environment: builds the neighbour models and runs them cycle by cycle

typedef class obl_tb_test;

typedef enum int {
  PHASE_RUN,
  PHASE_DRAIN,
  PHASE_READS,
  PHASE_DONE
} obl_tb_phase_e;

class obl_tb_env;
  virtual obl_tb_if vif;
  obl_tb_cfg        cfg;
  obl_tb_rand       rnd;
  obl_tb_prf        prf;
  obl_tb_tlb        tlb;
  obl_tb_refmem     mem;
  obl_tb_l1         l1;
  obl_tb_csr        csr;
  obl_tb_scoreboard sb;
  obl_tb_core       core;
  obl_tb_sched      sched;
  obl_tb_test       test;

  longint        cycle;
  obl_tb_phase_e phase = PHASE_RUN;
  longint        phase_cycle;

  // Reset
  bit     in_reset;
  int     reset_left;
  int     reset_request;
  bit     out_of_reset;
  longint release_cycle = -1;
  longint ready_cycle = -1;
  longint flush_cycle = -1;

  // Interrupt request, level
  bit     irq;
  bit     irq_last;
  longint irq_next = 200;

  // Register model
  logic [2:0] ctrl = CSR_CTRL_RESET[2:0];
  bit         reexec_all_always = 0;

  bit          trace;
  obl_flush_t  flush_peek;
  obl_squash_t squash_out;
  obl_tb_dyn   entered_group[$];
  obl_tb_dyn   retired_group[$];

  function new(virtual obl_tb_if vif, obl_tb_cfg cfg, obl_tb_test test);
    this.vif = vif;
    this.cfg = cfg;
    this.test = test;
    cfg.build_pages();
    rnd = new(cfg.seed);
    prf = new(vif);
    tlb = new(vif, cfg, rnd);
    mem = new(64'(cfg.seed) * 64'h1_0001);
    l1 = new(vif, cfg, rnd, mem, tlb);
    csr = new(vif);
    sb = new();
    core = new(vif, cfg, rnd, prf, tlb, mem, sb);
    sched = new(vif, cfg, rnd, core, prf, mem, l1, tlb, sb);
    core.env = this;
    sched.env = this;
    l1.core = core;
    trace = $test$plusargs("TRACE");
    mem.trace = trace;
    for (int page = 0; page < cfg.page_vpn.size(); page++)
      for (int line = 0; line < cfg.lines_per_page; line++)
        l1.add_line(64'(tlb.translate(cfg.page_base(page) + core.line_offset(line))) >> 6);
    if (cfg.pct_split > 0)
      for (int page = 0; page < cfg.normal_pages; page++) begin
        l1.add_line(64'(tlb.translate(cfg.page_base(page) + 64'hFC0)) >> 6);
        l1.add_line(64'(tlb.translate(cfg.page_base(page) + 64'h1000)) >> 6);
      end
  endfunction

  // Hooks into the test

  function void hook_issue(obl_tb_dyn d, int pipe, longint c);
    test.on_issue(d, pipe, c);
  endfunction

  function void hook_complete(obl_tb_dyn d, longint c);
    test.on_complete(d, c);
  endfunction

  function void request_reset(int cycles);
    reset_request = cycles;
  endfunction

  function void reset_models();
    core.reset_state(cycle);
    sched.clear();
    sched.writes.delete();
    mem.reset_epoch();
    sb.reset_counters();
    sb.resets++;
    l1.evt_count = '0;
    csr.queue.delete();
    csr.waiting = null;
    csr.sent = null;
    ctrl = CSR_CTRL_RESET[2:0];
    reexec_all_always = cfg.reexec_all;
    irq = 0;
    out_of_reset = 0;
    ready_cycle = -1;
    flush_cycle = -1;
  endfunction

  // The register port takes requests during the predictor sweep
  function bit regs_open();
    return !in_reset && release_cycle >= 0 && cycle >= release_cycle + RELEASE_QUIET_CYCLES;
  endfunction

  function void drive_idle();
    vif.core_lsu_rename_valid_rn0 = 1'b0;
    vif.core_lsu_rename_group_rn0 = '0;
    vif.core_lsu_squash = '0;
    vif.core_lsu_irq = 1'b0;
    vif.core_lsu_issue_ld0 = '0;
    vif.prf_lsu_load_read_data_ld1 = '0;
    vif.prf_lsu_commit_read_data_c2 = '0;
    vif.rob_lsu_commit_c1 = '0;
    vif.tlb_lsu_load_resp_ld2 = '0;
    vif.tlb_lsu_commit_resp_c4 = '0;
    vif.l1_lsu_load_resp_ld2 = '0;
    vif.l1_lsu_commit_resp_c6 = '0;
    vif.l1_lsu_drain_ready = '0;
    vif.l1_lsu_event = '0;
    vif.csr_lsu_req = '0;
    vif.tb_busy = 1'b1;
  endfunction

  function void drive();
    obl_tb_dyn br;
    bit blocked;

    // Reset, asserted and released between edges
    if (reset_request > 0 && !in_reset) begin
      vif.rst_ni = 1'b0;
      in_reset = 1;
      reset_left = reset_request;
      reset_request = 0;
      reset_models();
      tb_info("reset asserted");
    end else if (in_reset) begin
      reset_left--;
      if (reset_left <= 0) begin
        vif.rst_ni = 1'b1;
        in_reset = 0;
        release_cycle = cycle;
      end
    end

    flush_peek = vif.lsu_core_flush_c8;
    if (!in_reset && flush_peek.valid) flush_cycle = cycle;
    if (!in_reset && !out_of_reset && vif.lsu_core_rename_ready_rn0) begin
      out_of_reset = 1;
      ready_cycle = cycle;
      // REEXEC_ALL resets to 0, and it is set before any load can reach C1
      if (cfg.reexec_all) void'(csr.push(1, CSR_CTRL, 64'b111));
    end
    irq_last = irq;

    if (!in_reset) test.on_cycle(cycle);
    if (cfg.irq_pm > 0 && !irq && phase == PHASE_RUN && cycle >= irq_next && rnd.chance_pm(cfg.irq_pm))
      irq = 1;
    if (phase != PHASE_RUN && core.rob.size() == 0) irq = 0;

    sched.drive(cycle);
    squash_out = '0;
    if (!in_reset && !flush_peek.valid) begin
      br = core.resolve_branches(cycle);
      if (br != null) begin
        squash_out.valid = 1'b1;
        squash_out.ckpt_id = br.rn.ckpt_id;
        squash_out.rob_id = br.rob_id;
        core.squash(br, cycle);
      end
    end
    vif.core_lsu_squash = squash_out;
    if (trace && squash_out.valid) tb_info($sformatf("squash behind %s", br.describe()));

    blocked = in_reset || flush_peek.valid || squash_out.valid;
    core.drive_rename(cycle, blocked);
    core.drive_rob(cycle, in_reset || flush_peek.valid);
    prf.drive();
    tlb.drive();
    l1.drive(cycle);
    csr.drive(cycle, regs_open());
    vif.core_lsu_irq = irq;
    if (trace && irq != irq_last) tb_info($sformatf("interrupt request %0b", irq));
    vif.tb_busy = phase != PHASE_DONE;
  endfunction

  function void sample();
    obl_flush_t f;
    obl_tb_dyn d;
    bit event_taken;

    f = vif.lsu_core_flush_c8;
    if (f != flush_peek && !in_reset) tb_error("lsu_core_flush_c8 changed after the inputs of its cycle were driven");

    // In reset only the port assertions look at the outputs, since no model has a live op
    if (in_reset) begin
      csr.sample(cycle, 1);
      return;
    end

    core.ssn_commit_start = core.ssn_commit;
    core.sample_free(cycle);
    core.sample_rename(cycle, !in_reset && release_cycle >= 0 && cycle >= release_cycle + 2);
    core.sample_results(cycle, f.valid);
    core.sample_commit(cycle, entered_group);
    if (entered_group.size() > 0) test.on_enter(entered_group, cycle);
    core.sample_commit_write(cycle);
    if (trace && entered_group.size() > 0)
      tb_info($sformatf("C1 %0d ops from %s", entered_group.size(), entered_group[0].describe()));
    core.sample_retire(cycle, f.valid, f.rob_id, retired_group);
    if (trace && retired_group.size() > 0)
      tb_info($sformatf("retire %0d ops from %s", retired_group.size(), retired_group[0].describe()));
    if (trace && f.valid)
      tb_info($sformatf("flush cause %0d rob %0d pc %0h", f.cause, f.rob_id, f.redirect_pc));
    foreach (retired_group[i]) test.on_retire(retired_group[i], cycle);
    if (f.valid) begin
      d = core.flush(f, cycle, irq_last);
      test.on_flush(f, d, cycle);
      if (f.cause == OBL_FLUSH_INTERRUPT) begin
        irq = 0;
        irq_next = cycle + 100;
      end
    end

    sched.sample(cycle);
    sched.sample_ready(cycle, out_of_reset);
    if (f.valid) sched.note_flush(f);
    tlb.sample(cycle);
    l1.sample_requests(cycle);
    sched.capture_responses(cycle);
    prf.capture_reads();

    l1.sample_writes(cycle, event_taken);
    sched.apply_writes(cycle);
    core.apply_commit_write(cycle);
    core.execute(cycle);
    test.on_sample(cycle);

    csr.sample(cycle, !regs_open());
    if (csr.sent != null && csr.sent.write) model_csr_write(csr.sent.addr, csr.sent.wdata);
  endfunction

  // The cause counters split the re-executions that LOADS_REEXEC counts while REEXEC_ALL is clear
  obl_tb_csr_req cause_reads[4];
  obl_tb_csr_req reexec_read;

  function void check_cause_counters();
    logic [63:0] sum;
    if (reexec_read == null || !reexec_read.answered) return;
    sum = 0;
    foreach (cause_reads[i]) begin
      if (cause_reads[i] == null || !cause_reads[i].answered) return;
      sum += cause_reads[i].rdata;
    end
    if (sum > reexec_read.rdata)
      tb_error($sformatf("REEXEC_SSBF, REEXEC_STAMP, REEXEC_BYPASS and REEXEC_AGED add up to %0d, LOADS_REEXEC is %0d",
                         sum, reexec_read.rdata));
    if (trace)
      tb_info($sformatf("re-execution causes: SSBF %0d, stamp %0d, bypass %0d, aged %0d of %0d",
                        cause_reads[0].rdata, cause_reads[1].rdata, cause_reads[2].rdata,
                        cause_reads[3].rdata, reexec_read.rdata));
  endfunction

  // A register write wins over an event in the same cycle
  function void model_csr_write(logic [7:0] addr, logic [63:0] wdata);
    case ({addr[7:3], 3'b000})
      CSR_CTRL: begin
        ctrl = wdata[2:0];
        if (!ctrl[0]) reexec_all_always = 0;
      end
      CSR_LOADS_RETIRED: sb.loads_retired = wdata;
      CSR_STORES_RETIRED: sb.stores_retired = wdata;
      CSR_MISSPEC: sb.flush_cause[OBL_FLUSH_MISSPEC] = wdata;
      CSR_FLUSHES: sb.flushes = wdata;
      CSR_LOAD_REPLAYS: sb.replays = wdata;
      CSR_RENAME_STALLS: sb.rename_stalls = wdata;
      default: ;
    endcase
  endfunction

  function logic [63:0] status_value();
    return (64'(core.ssn_commit) << CSR_STATUS_SSN_COMMIT_LSB) | (64'(mem.ssn_drained) << CSR_STATUS_SSN_DRAINED_LSB) |
           (64'(l1.evt_count) << CSR_STATUS_EVENT_COUNT_LSB);
  endfunction

  // Results in a flush cycle are discarded, so the counter may or may not include them
  function void push_outcome_reads(logic [7:0] addr, obl_outcome_e outcome, string name);
    longint low;
    low = sb.outcome_since_reset[outcome];
    void'(csr.push(0, addr, 0, CSR_CHECK_GE, low, name));
    void'(csr.push(0, addr, 0, CSR_CHECK_LE, low + sb.outcome_flush_since_reset[outcome], name));
  endfunction

  function void push_final_reads();
    void'(csr.push(0, CSR_CTRL, 0, CSR_CHECK_EQ, 64'(ctrl), "CTRL"));
    void'(csr.push(0, CSR_STATUS, 0, CSR_CHECK_EQ, status_value(), "STATUS"));
    void'(csr.push(0, CSR_STATUS | 8'h5, 0, CSR_CHECK_EQ, status_value(), "STATUS (low address bits set)"));
    void'(csr.push(0, CSR_LOADS_RETIRED, 0, CSR_CHECK_EQ, sb.loads_retired, "LOADS_RETIRED"));
    void'(csr.push(0, CSR_STORES_RETIRED, 0, CSR_CHECK_EQ, sb.stores_retired, "STORES_RETIRED"));
    // Deferred loads, split loads with a destination and loads without one are never re-executed
    if (reexec_all_always)
      void'(csr.push(0, CSR_LOADS_REEXEC, 0, CSR_CHECK_GE,
                     sb.loads_since_reset - sb.deferred_since_reset - sb.unfiltered_since_reset,
                     "LOADS_REEXEC"));
    void'(csr.push(0, CSR_MISSPEC, 0, CSR_CHECK_EQ, sb.flush_cause[OBL_FLUSH_MISSPEC], "MISSPEC"));
    void'(csr.push(0, CSR_REEXEC_MISS, 0, CSR_CHECK_GE, sb.flush_cause[OBL_FLUSH_REEXEC], "REEXEC_MISS"));
    void'(csr.push(0, CSR_FLUSHES, 0, CSR_CHECK_EQ, sb.flushes, "FLUSHES"));
    void'(csr.push(0, CSR_LOAD_REPLAYS, 0, CSR_CHECK_EQ, sb.replays, "LOAD_REPLAYS"));
    push_outcome_reads(CSR_BYPASS_DIRECT, OBL_OUTCOME_DIRECT, "BYPASS_DIRECT");
    push_outcome_reads(CSR_BYPASS_EXTRACT, OBL_OUTCOME_EXTRACT, "BYPASS_EXTRACT");
    push_outcome_reads(CSR_DELAYED, OBL_OUTCOME_DELAYED, "DELAYED");
    void'(csr.push(0, CSR_RENAME_STALLS, 0, CSR_CHECK_EQ, sb.rename_stalls, "RENAME_STALLS"));
    foreach (cause_reads[i])
      cause_reads[i] = csr.push(0, CSR_CAUSE_SSBF + 8'(8 * i), 0,
                                reexec_all_always ? CSR_CHECK_EQ : CSR_CHECK_NONE, 0,
                                $sformatf("re-execution cause counter %02h under REEXEC_ALL", CSR_CAUSE_SSBF + 8 * i));
    reexec_read = csr.push(0, CSR_LOADS_REEXEC);
    void'(csr.push(0, 8'h90, 0, CSR_CHECK_EQ, 0, "unmapped 0x90"));
    void'(csr.push(0, 8'hF8, 0, CSR_CHECK_EQ, 0, "unmapped 0xF8"));
  endfunction

  function bit quiet();
    return core.fetch_done() && core.rob.size() == 0 && mem.pending.size() == 0 &&
           l1.current == null && l1.events.size() == 0 && csr.idle() && !irq && !in_reset &&
           reset_request == 0 && !test.busy() && !core.orphans_pending();
  endfunction

  function void advance_phase();
    case (phase)
      PHASE_RUN:
        if (core.fetch_done() && !test.busy() && reset_request == 0 && !in_reset) begin
          phase = PHASE_DRAIN;
          phase_cycle = cycle;
          l1.random_events = 0;
        end
      PHASE_DRAIN:
        if (quiet()) begin
          phase = PHASE_READS;
          phase_cycle = cycle;
          push_final_reads();
        end
      PHASE_READS:
        if (csr.idle() && csr.waiting == null) begin
          phase = PHASE_DONE;
          phase_cycle = cycle;
        end
      default: ;
    endcase
  endfunction

  task run();
    // rst_ni starts high and falls just after time 0. An asynchronous reset acts only on its
    // falling edge or at a clock edge, and with random initial state the first edge could
    // otherwise be the first rising clock edge, after the port checks have sampled.
    vif.rst_ni = 1'b1;
    drive_idle();
    #1;
    vif.rst_ni = 1'b0;
    in_reset = 1;
    reset_left = 4;
    reset_models();
    test.build();
    while (phase != PHASE_DONE) begin
      @(negedge vif.clk_i);
      cycle++;
      run_cycle = cycle;
      drive();
      #2;
      sample();
      advance_phase();
      if (run_error_count >= run_error_limit) break;
      if (cycle >= cfg.max_cycles) begin
        tb_error($sformatf("cycle limit %0d reached in phase %0d", cfg.max_cycles, phase));
        break;
      end
    end
    if (run_error_count < run_error_limit && phase == PHASE_DONE) begin
      core.check_conservation();
      check_cause_counters();
      test.final_check();
    end
    sb.report();
    tb_info($sformatf("atomics and splits: LR %0d, SC %0d (%0d failed), AMO %0d performed, %0d repeated after a miss, %0d reservations lost to a report; %0d split loads and %0d split stores entered C1, %0d split-load hits in the load pipes, %0d parts of cut groups retired, %0d parked loads pushed out",
                      core.atomics_performed[TB_LR], core.atomics_performed[TB_SC], core.sc_failures,
                      core.atomics_performed[TB_AMO], l1.atomic_misses, l1.reservations_lost, core.split_loads,
                      core.split_stores, sched.split_hits, core.cut_parts, sched.push_outs));
    tb_info($sformatf("reference: %0d loads checked (%0d bytes from own stores, %0d from memory), %0d drains of %0d stores, l1 %0d load misses %0d ppn mismatches %0d commit reads (%0d of deferred loads, %0d of them repeated after a miss) %0d commit misses %0d evictions %0d external writes",
                      mem.loads_checked, mem.bytes_from_store, mem.bytes_from_memory, mem.drains,
                      mem.drained_stores, l1.load_misses, l1.ppn_mismatches, l1.commit_reads, l1.deferred_reads,
                      l1.deferred_misses, l1.commit_misses, l1.evictions, l1.ext_writes));
    tb_end();
  endtask
endclass
