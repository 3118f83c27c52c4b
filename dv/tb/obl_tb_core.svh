// Core model: program, front end, rename map and free list, checkpoints, ROB

class obl_tb_group;
  obl_tb_dyn ops[$];
  longint    take_cycle;
endclass

class obl_tb_core;
  virtual obl_tb_if vif;
  obl_tb_cfg        cfg;
  obl_tb_rand       rnd;
  obl_tb_rand       wrong_rnd;
  obl_tb_prf        prf;
  obl_tb_tlb        tlb;
  obl_tb_refmem     mem;
  obl_tb_scoreboard sb;
  obl_tb_env        env;

  // Program, indexed by sequence number
  obl_tb_op    prog[$];
  logic [63:0] init_value[TB_ARCH_REGS];

  // Wrong-path ops copied in turn from this list instead of drawn at random, when it is set
  obl_tb_op    wrong_template[$];
  int          wrong_next;

  // Front end
  int unsigned     fetch_seq;
  bit              wrong_path;
  longint unsigned next_id = 1;
  obl_tb_dyn       group[$];
  bit              rename_offered;
  bit              stop_fetch;
  int unsigned     next_retire_seq;

  // Rename map, free list, checkpoints
  int         map[TB_ARCH_REGS];
  int         arch_map[TB_ARCH_REGS];
  obl_preg_t  free_list[$];
  bit         is_free[PREG_COUNT];
  int         ckpt_free[$];
  obl_tb_ckpt ckpts[CKPT_COUNT];
  obl_ssn_t   ssn_rename;
  obl_ssn_t   ssn_commit;
  obl_ssn_t   ssn_commit_start;

  // ROB: every allocated op, oldest first; the first n_entered are in C1 to C8
  obl_tb_dyn   rob[$];
  obl_rob_id_t rob_tail;
  int          n_entered;
  int          c1_sizes[$];
  longint      c1_cycles[$];
  obl_tb_dyn   offered[$];
  obl_tb_dyn   waiting_exec[$];
  obl_tb_group taken[3];
  obl_preg_t   free_candidates[$];

  // Releases of the last retire per free entry, and the tags they must return
  bit          release_valid[FREE_WIDTH];
  obl_preg_t   release_tag_of[FREE_WIDTH];
  bit          expect_valid[FREE_WIDTH];
  obl_preg_t   expect_tag[FREE_WIDTH];
  int          retire_pos;
  int          stores_retired_last;
  bit          rename_blocked;
  int          flush_stall_run;
  int          pred_stall_run;

  // References per tag: retired mappings, live direct and extract sources, live destinations.
  // A tag whose references all went away through a discard may come back at any time.
  int          arch_refs[PREG_COUNT];
  int          spec_refs[PREG_COUNT];
  bit          owned[PREG_COUNT];
  bit          orphan[PREG_COUNT];
  longint      orphan_cycle[PREG_COUNT];
  longint      last_retire_cycle = -1;
  int          serial_in_flight;

  // The op that last took each SSN at rename, and the LR, SC, AMO or deferred load in C1 to C8
  obl_tb_dyn   store_of_ssn[int unsigned];
  obl_tb_dyn   atomic_in_pipe;
  obl_tb_dyn   deferred_in_pipe;
  obl_prf_write_t commit_write_seen;
  int          atomics_performed[obl_tb_kind_e];
  int          sc_failures;
  int          split_stores;
  int          split_loads;
  int          cut_parts;

  function new(virtual obl_tb_if vif, obl_tb_cfg cfg, obl_tb_rand rnd, obl_tb_prf prf,
               obl_tb_tlb tlb, obl_tb_refmem mem, obl_tb_scoreboard sb);
    this.vif = vif;
    this.cfg = cfg;
    this.rnd = rnd;
    this.prf = prf;
    this.tlb = tlb;
    this.mem = mem;
    this.sb = sb;
    wrong_rnd = new(cfg.seed * 64'd7919 + 64'd17);
    foreach (ckpts[i]) ckpts[i] = new();
    foreach (taken[i]) taken[i] = new();
    init_value[0] = '0;
    for (int r = 1; r < TB_ARCH_REGS; r++) begin
      if (r >= 1 && r <= cfg.page_vpn.size()) init_value[r] = cfg.base_value(r - 1);
      else init_value[r] = pattern_value();
    end
  endfunction

  // Values that stress narrow stores and sign extension
  function logic [63:0] pattern_value();
    if (!rnd.chance(cfg.pct_pattern)) return rnd.next();
    case (rnd.range(0, 7))
      0: return 64'h0;
      1: return 64'h80;
      2: return 64'hFF;
      3: return 64'h100;
      4: return 64'h8000_0000;
      5: return 64'hFFFF_FFFF_FFFF_FFFF;
      6: return 64'h8000;
      default: return 64'hFFFF_FFFF_7FFF_FF80;
    endcase
  endfunction

  // Program generation

  function int prog_end();
    return cfg.directed ? prog.size() : cfg.num_ops;
  endfunction

  function obl_tb_op get_op(int unsigned seq);
    while (prog.size() <= seq) begin
      if (gen_queue.size() > 0 && cfg.loop_body <= 0) begin
        obl_tb_op op;
        op = gen_queue.pop_front();
        op.seq = prog.size();
        prog.push_back(op);
      end else begin
        prog.push_back(next_op(prog.size()));
      end
    end
    return prog[seq];
  endfunction

  // Ops that the generator emits behind the one it returned, such as an LR and its SC
  obl_tb_op gen_queue[$];
  localparam int ATOMIC_BASE_REG = 31;

  // Later passes of a loop body keep each op's kind, registers and address
  function obl_tb_op next_op(int unsigned seq);
    obl_tb_op op;
    int body;
    body = cfg.loop_body;
    if (body <= 0) return gen_op(rnd, seq, 0);
    if (seq < body) begin
      if (gen_queue.size() > 0) begin
        op = gen_queue.pop_front();
        op.seq = seq;
      end else begin
        op = gen_op(rnd, seq, 0);
      end
      if ((seq % 16 == 5 || seq % 16 == 6) && !op.addr_setup && !op.is_atomic()) plant_pair(op, seq);
    end else begin
      op = new prog[seq - body];
      op.seq = seq;
      if (op.kind == TB_ALU && op.dest > cfg.page_vpn.size() && !op.addr_setup) op.value = pattern_value();
      if (op.kind == TB_BRANCH) op.mispredict = rnd.chance(cfg.pct_mispredict);

      // Exceptions come back in half the passes, and other ALU ops may raise one in a single
      // pass. An exception in every pass would flush each bypassing load behind it before it
      // could retire.
      if (op.kind == TB_EXC && rnd.chance(50)) begin
        op.kind = TB_ALU;
        op.dest = 0;
      end else if (op.kind == TB_ALU && op.dest > cfg.page_vpn.size() && !op.addr_setup && rnd.chance(cfg.pct_exc)) begin
        op.kind = TB_EXC;
        op.dest = 0;
      end
      if (op.is_mem() && !op.is_atomic() && op.base > cfg.normal_pages && rnd.chance(50)) set_address(op, rnd, 0);
    end
    op.pc_fixed = 1;
    op.fixed_pc = 64'h1_0000 + 64'(seq % body) * 4;
    op.fixed_history = 16'(seq % body) * 16'h9E37;
    return op;
  endfunction

  // The body holds a store and a load of one granule at positions 5 and 6 of every 16 ops: same
  // size and address, a word inside a doubleword, and a byte under a doubleword. Once trained,
  // these give direct, extract and delayed loads in every pass.
  logic [63:0] planted_va;

  function void plant_pair(obl_tb_op op, int unsigned seq);
    int kind;
    kind = (seq / 16) % 3;
    op.is_fp = 0;
    op.is_unsigned = 0;
    op.mispredict = 0;
    op.base = 1;
    if (seq % 16 == 5) begin
      planted_va = cfg.page_base(0) + line_offset(rnd.range(0, cfg.hot_lines - 1)) +
                   64'(8 * rnd.range(0, cfg.hot_granules - 1));
      op.kind = TB_STORE;
      op.size = (kind == 2) ? OBL_SIZE_B : OBL_SIZE_D;
      op.data = general_reg(rnd);
      op.dest = -1;
      op.imm = 12'(planted_va - cfg.base_value(0));
    end else begin
      op.kind = TB_LOAD;
      op.size = (kind == 1) ? OBL_SIZE_W : OBL_SIZE_D;
      op.is_unsigned = kind == 1;
      op.dest = general_reg(rnd);
      op.imm = 12'(planted_va + ((kind == 1) ? 64'd4 : 64'd0) - cfg.base_value(0));
    end
  endfunction

  function longint unsigned line_offset(int line);
    return (64'(line) * 64'd320) & 64'hFC0;
  endfunction

  function longint unsigned pick_addr(obl_tb_rand r, int n, bit allow_fault, output int page);
    int line;
    int granule;
    int offset;
    bit hot;
    hot = r.chance(cfg.pct_hot);
    if (allow_fault && cfg.fault_pages && r.chance(cfg.pct_fault))
      page = cfg.normal_pages + r.range(0, 2);
    else
      page = hot ? 0 : r.range(0, cfg.normal_pages - 1);
    line = (hot && page == 0) ? r.range(0, cfg.hot_lines - 1) : r.range(0, cfg.lines_per_page - 1);
    granule = hot ? r.range(0, cfg.hot_granules - 1) : r.range(0, 7);
    offset = r.range(0, 8 / n - 1) * n;
    if (n > 1 && granule < 7 && r.chance(cfg.pct_misaligned))
      offset = 8 - n + r.range(1, n - 1);
    else if (n > 1 && cfg.pct_split > 0 && r.chance(cfg.pct_split)) begin
      // Across a granule, a line or a page
      offset = 8 - n + r.range(1, n - 1);
      if (page < cfg.normal_pages && r.chance(20)) return cfg.page_base(page) + 64'h1000 - 64'(8 - offset);
      if (r.chance(30)) granule = 7;
    end
    else if ((n == 2 || n == 4) && r.chance(cfg.pct_inner_misaligned))
      offset = (n == 2) ? 2 * r.range(0, 2) + 1 : r.range(1, 3);
    return cfg.page_base(page) + line_offset(line) + 64'(granule * 8 + offset);
  endfunction

  function void set_address(obl_tb_op op, obl_tb_rand r, bit allow_fault);
    int page;
    longint unsigned va;
    va = pick_addr(r, op.nbytes(), allow_fault, page);
    op.base = page + 1;
    op.imm = 12'(va - cfg.base_value(page));
  endfunction

  function int general_reg(obl_tb_rand r);
    return r.range(7, 31);
  endfunction

  function obl_tb_op gen_op(obl_tb_rand r, int unsigned seq, bit wrong);
    obl_tb_op op;
    int roll;
    op = new();
    op.seq = seq;
    op.wrong_path = wrong;
    roll = r.range(0, 99);
    if (!wrong && cfg.pct_atomic > 0 && r.range(0, 99) < cfg.pct_atomic) return gen_atomic(r, seq);
    if (roll < cfg.pct_load) op.kind = TB_LOAD;
    else if ((roll -= cfg.pct_load) < cfg.pct_store) op.kind = TB_STORE;
    else if ((roll -= cfg.pct_store) < cfg.pct_branch) op.kind = TB_BRANCH;
    else if (!wrong && (roll -= cfg.pct_branch) < cfg.pct_fence) op.kind = TB_FENCE;
    else if (!wrong && (roll -= cfg.pct_fence) < cfg.pct_exc) op.kind = TB_EXC;
    else op.kind = TB_ALU;

    case (op.kind)
      TB_LOAD, TB_STORE: begin
        op.is_fp = r.chance(cfg.pct_fp);
        op.size = op.is_fp ? (r.chance(50) ? OBL_SIZE_W : OBL_SIZE_D) : obl_size_e'(r.range(0, 3));
        op.is_unsigned = !op.is_fp && op.size != OBL_SIZE_D && r.chance(cfg.pct_unsigned);
        set_address(op, r, 1);
        if (op.kind == TB_LOAD) op.dest = op.is_fp ? TB_FP_BASE + r.range(0, 31) : general_reg(r);
        else op.data = op.is_fp ? TB_FP_BASE + r.range(0, 31) : (r.chance(10) ? 0 : general_reg(r));
      end
      TB_BRANCH: begin
        op.mispredict = !wrong && r.chance(cfg.pct_mispredict);
        op.delay = r.range(cfg.branch_delay_min, cfg.branch_delay_max);
      end
      TB_FENCE: begin
        if (r.chance(75)) begin
          op.fence_pred = 4'b0011;
          op.fence_succ = 4'b0011;
        end else begin
          op.fence_pred = 4'(r.range(1, 3));
          op.fence_succ = 4'(r.range(1, 3));
        end
      end
      TB_EXC: op.delay = r.range(1, cfg.alu_delay_max);
      default: begin
        op.delay = r.range(1, cfg.alu_delay_max);
        if (!wrong && r.chance(cfg.pct_base_rewrite)) begin
          op.dest = r.range(1, cfg.page_vpn.size());
          op.value = cfg.base_value(op.dest - 1);
        end else begin
          op.dest = r.chance(15) ? TB_FP_BASE + r.range(0, 31) : general_reg(r);
          op.value = pattern_value();
        end
      end
    endcase
    return op;
  endfunction

  // An address set-up op, then an LR and its SC, or an AMO, on the register it writes. A few are
  // misaligned or point at a faulting page.
  function obl_tb_op gen_atomic(obl_tb_rand r, int unsigned seq);
    obl_tb_op setup;
    obl_tb_op op;
    int page;
    longint unsigned va;
    obl_size_e size;
    size = r.chance(50) ? OBL_SIZE_W : OBL_SIZE_D;
    va = pick_addr(r, 1 << size, 1, page);
    va = va & ~64'((1 << size) - 1);
    if (r.chance(cfg.pct_misaligned)) va = va + 64'(r.range(1, (1 << size) - 1));
    setup = new();
    setup.seq = seq;
    setup.kind = TB_ALU;
    setup.dest = ATOMIC_BASE_REG;
    setup.value = va;
    setup.delay = r.range(1, cfg.alu_delay_max);
    setup.addr_setup = 1;
    case (r.range(0, 2))
      0: begin
        op = atomic_op(r, TB_LR, size);
        gen_queue.push_back(op);
        if (r.chance(80)) begin
          gen_queue.push_back(atomic_op(r, TB_SC, size));
        end
      end
      1: gen_queue.push_back(atomic_op(r, TB_SC, size));
      default: gen_queue.push_back(atomic_op(r, TB_AMO, size));
    endcase
    return setup;
  endfunction

  function obl_tb_op atomic_op(obl_tb_rand r, obl_tb_kind_e kind, obl_size_e size);
    obl_tb_op op;
    op = new();
    op.kind = kind;
    op.size = size;
    op.base = ATOMIC_BASE_REG;
    op.imm = '0;
    op.aq = r.chance(50);
    op.rl = r.chance(50);
    op.amo_op = obl_amo_op_e'(r.range(0, 8));
    op.dest = r.chance(5) ? 0 : r.range(7, ATOMIC_BASE_REG - 1);
    if (kind != TB_LR) op.data = r.chance(10) ? 0 : general_reg(r);
    op.delay = 1;
    return op;
  endfunction

  // State after a reset: identity map and every other tag free

  function void reset_state(longint cycle);
    foreach (rob[i]) begin
      rob[i].killed = 1;
      rob[i].kill_cycle = cycle;
    end
    rob.delete();
    group.delete();
    offered.delete();
    waiting_exec.delete();
    c1_sizes.delete();
    c1_cycles.delete();
    clear_releases();
    foreach (taken[i]) taken[i].ops.delete();
    n_entered = 0;
    atomic_in_pipe = null;
    deferred_in_pipe = null;
    store_of_ssn.delete();
    rob_tail = '0;
    wrong_path = 0;
    rename_offered = 0;
    serial_in_flight = 0;
    ssn_rename = '0;
    ssn_commit = '0;
    ssn_commit_start = '0;
    fetch_seq = next_retire_seq;
    free_list.delete();
    free_candidates.delete();
    for (int t = 0; t < PREG_COUNT; t++) begin
      is_free[t] = t >= TB_ARCH_REGS;
      if (t >= TB_ARCH_REGS) free_list.push_back(obl_preg_t'(t));
      arch_refs[t] = t < TB_ARCH_REGS;
      spec_refs[t] = 0;
      owned[t] = 0;
      orphan[t] = 0;
    end
    for (int r = 0; r < TB_ARCH_REGS; r++) begin
      map[r] = r;
      arch_map[r] = r;
      prf.value[r] = init_value[r];
      prf.ready_at[r] = 0;
    end
    ckpt_free.delete();
    for (int c = 0; c < CKPT_COUNT; c++) ckpt_free.push_back(c);
  endfunction

  // Front end and rename

  function bit fetch_done();
    return !wrong_path && group.size() == 0 && (stop_fetch || fetch_seq >= prog_end());
  endfunction

  function void allocate(obl_tb_op op, longint cycle);
    obl_tb_dyn d;
    obl_tb_stream_op stream_op;
    obl_rename_op_t rn;
    d = new();
    d.id = next_id++;
    d.op = op;
    d.rob_id = rob_tail;
    rob_tail = rob_tail + 1'b1;
    rn = '0;
    rn.valid = 1'b1;
    rn.rob_id = d.rob_id;
    rn.attr = op.attr();
    rn.pc = op.wrong_path ? 64'h8000_0000 + 64'(d.id) * 4 : 64'h1_0000 + 64'(op.seq) * 4;
    rn.history = 16'(op.seq * 16'h9E37) ^ 16'(d.id);
    if (op.pc_fixed) begin
      rn.pc = op.fixed_pc;
      rn.history = op.fixed_history;
    end
    if ($cast(stream_op, op)) begin
      rn.pc = stream_op.pc;
      rn.history = stream_op.history;
    end
    rn.imm = op.imm;
    rn.base_tag = obl_preg_t'(map[op.base]);
    if (op.has_data()) rn.data_tag = obl_preg_t'(map[op.data]);
    if (op.dest > 0) begin
      rn.dest_valid = 1'b1;
      rn.dest_tag = free_list.pop_front();
      is_free[rn.dest_tag] = 0;
      owned[rn.dest_tag] = 1;
      rn.prev_tag = obl_preg_t'(map[op.dest]);
      map[op.dest] = rn.dest_tag;
      prf.ready_at[rn.dest_tag] = 64'h7FFF_FFFF_FFFF;
    end
    if (op.has_ssn()) ssn_rename = ssn_rename + 1'b1;
    d.exp_ssn = ssn_rename;
    if (op.has_ssn()) store_of_ssn[ssn_rename] = d;
    if (op.kind == TB_BRANCH) begin
      d.ckpt = ckpt_free.pop_front();
      rn.ckpt_valid = 1'b1;
      rn.ckpt_id = obl_ckpt_t'(d.ckpt);
      ckpts[d.ckpt].map = map;
      ckpts[d.ckpt].ssn = ssn_rename;
    end
    if (op.wrong_path) sb.wrong_path_ops++;
    d.rn = rn;
    group.push_back(d);
    rob.push_back(d);
  endfunction

  // The outcome of a load is known only at RN2, and a direct load changes the tag of its
  // destination then. An op that reads or overwrites that register waits until the result is
  // back, because the engine takes its source and previous tags at RN0.
  function bit writer_unresolved(int r);
    for (int i = rob.size() - 1; i >= 0; i--) begin
      if (rob[i].taken && rob[i].rn2_seen) return 0;
      if (rob[i].op.dest == r) return rob[i].is_load();
    end
    return 0;
  endfunction

  function bit waits_for_outcome(obl_tb_op op);
    if (op.is_mem() && writer_unresolved(op.base)) return 1;
    if (op.has_data() && writer_unresolved(op.data)) return 1;
    if (op.dest > 0 && writer_unresolved(op.dest)) return 1;
    return 0;
  endfunction

  function void form_group(longint cycle);
    int target;
    int loads;
    int stores;
    obl_tb_op op;
    target = rnd.range(cfg.group_min, cfg.group_max);
    loads = 0;
    stores = 0;
    while (group.size() < target) begin
      if (wrong_path) begin
        if (!cfg.wrong_path) break;
        if (wrong_template.size() > 0) begin
          op = new wrong_template[wrong_next % wrong_template.size()];
          op.wrong_path = 1;
          op.mispredict = 0;
          wrong_next++;
        end else begin
          op = gen_op(wrong_rnd, 0, 1);
        end
      end else begin
        if (stop_fetch || fetch_seq >= prog_end()) break;
        op = get_op(fetch_seq);
        if (op.group_start && group.size() > 0) break;
      end
      if (waits_for_outcome(op)) begin
        if (group.size() == 0) sb.outcome_holds++;
        break;
      end
      if (op.reads_mem() && loads == RENAME_LOADS) break;
      if (op.has_ssn() && stores == RENAME_STORES) break;
      if (op.kind == TB_BRANCH && ckpt_free.size() == 0) break;
      if (op.dest > 0 && free_list.size() == 0) break;
      if (rob.size() >= ROB_ENTRIES) break;
      loads += op.reads_mem();
      stores += op.has_ssn();
      allocate(op, cycle);
      if (!wrong_path) begin
        fetch_seq++;
        if (op.kind == TB_BRANCH && op.mispredict) wrong_path = 1;
      end
    end
  endfunction

  function void drive_rename(longint cycle, bit blocked);
    obl_rename_group_t g;
    g = '0;
    rename_offered = 0;
    rename_blocked = blocked;
    if (!blocked) begin
      if (group.size() == 0) form_group(cycle);
      foreach (group[i]) g[i] = group[i].rn;
      rename_offered = group.size() > 0;
    end
    vif.core_lsu_rename_valid_rn0 = rename_offered;
    vif.core_lsu_rename_group_rn0 = g;
  endfunction

  function void sample_rename(longint cycle, bit counting);
    obl_tb_group g;
    if (!rename_offered) begin
      if (rename_blocked) end_stall_runs();
      return;
    end
    if (!vif.lsu_core_rename_ready_rn0) begin
      if (counting) sb.rename_stalls++;
      if (env.trace) tb_info($sformatf("rename stall, counted %0b", counting));
      if (env.out_of_reset) check_stall(cycle);
      return;
    end
    end_stall_runs();
    g = taken[cycle % 3];
    g.ops = group;
    g.take_cycle = cycle;
    foreach (group[i]) begin
      group[i].taken = 1;
      group[i].take_cycle = cycle;
    end
    if (env.trace) tb_info($sformatf("rename %0d ops from %s", group.size(), group[0].describe()));
    group.delete();
  endfunction

  // Outside reset, squash and flush cycles only a full SRQ or the predictor may refuse a group.
  // Stores that retired last cycle still count, in case the SRQ frees their entries a cycle late.
  function void check_stall(longint cycle);
    int in_flight;
    int in_group;
    in_flight = 0;
    in_group = 0;
    foreach (rob[i]) if (rob[i].has_ssn() && rob[i].taken && !rob[i].killed) in_flight++;
    foreach (group[i]) if (group[i].has_ssn()) in_group++;
    in_flight += stores_retired_last;
    if (in_flight + in_group > SRQ_ENTRIES) begin
      end_stall_runs();
      return;
    end

    // Training written after a flush
    if (env.flush_cycle >= 0 && cycle - env.flush_cycle <= FLUSH_TRAIN_CYCLES) begin
      sb.flush_stalls++;
      flush_stall_run++;
      if (flush_stall_run > sb.flush_stall_longest) sb.flush_stall_longest = flush_stall_run;
      return;
    end
    flush_stall_run = 0;

    // Any other refusal with room in the SRQ
    if (pred_stall_run == 0) sb.pred_stall_runs++;
    sb.pred_stalls++;
    pred_stall_run++;
    if (pred_stall_run > sb.pred_stall_longest) sb.pred_stall_longest = pred_stall_run;
    if (pred_stall_run == PRED_STALL_BOUND + 1) begin
      sb.unexplained_stalls++;
      tb_error($sformatf("rename ready low for %0d cycles up to cycle %0d, %0d after the last flush, with %0d stores in flight and %0d in the group, the SRQ holds %0d",
                         pred_stall_run, cycle, cycle - env.flush_cycle, in_flight, in_group, SRQ_ENTRIES));
    end
  endfunction

  function void end_stall_runs();
    flush_stall_run = 0;
    pred_stall_run = 0;
  endfunction

  // A direct bypass carries the store's data tag as its destination
  function bit payload_matches(obl_rename_result_t res, obl_tb_dyn d, obl_tb_group g,
                               output string what);
    obl_rob_payload_t p;
    obl_rename_op_t rn;
    obl_preg_t dest;
    p = res.payload;
    rn = d.rn;
    dest = rn.dest_tag;
    if (res.outcome == OBL_OUTCOME_DIRECT) begin
      dest = res.bypass_tag;
      if (res.bypass_in_group && int'(res.bypass_slot) < g.ops.size())
        dest = g.ops[res.bypass_slot].rn.data_tag;
    end
    what = "";
    if (p.attr != rn.attr) what = "attr";
    else if (p.pc != rn.pc) what = "pc";
    else if (p.history != rn.history) what = "history";
    else if (p.imm != rn.imm) what = "imm";
    else if (p.base_tag != rn.base_tag) what = "base_tag";
    else if (p.data_tag != rn.data_tag) what = "data_tag";
    else if (p.dest_valid != rn.dest_valid) what = "dest_valid";
    else if (rn.dest_valid && p.dest_tag != dest) what = $sformatf("dest_tag %0d, expected %0d", p.dest_tag, dest);
    else if (rn.dest_valid && p.prev_tag != rn.prev_tag) what = "prev_tag";
    else if (p.ssn != d.exp_ssn) what = $sformatf("ssn %0d, expected %0d", p.ssn, d.exp_ssn);
    else if (!(res.outcome inside {OBL_OUTCOME_DIRECT, OBL_OUTCOME_EXTRACT}) &&
             (p.bypass_shift != 0 || res.bypass_in_group || res.bypass_slot != 0 || res.bypass_tag != 0))
      what = "bypass fields, which must be 0 without a bypass";
    return what == "";
  endfunction

  // A flush in this cycle discards every op in RN0 to RN2, so their results may or may not appear
  function void sample_results(longint cycle, bit flushing);
    obl_rename_result_group_t res;
    obl_tb_group g;
    obl_tb_dyn d;
    string what;
    res = vif.lsu_core_rename_result_rn2;
    g = taken[(cycle + 1) % 3];
    if (g.ops.size() > 0 && g.take_cycle != cycle - 2) g.ops.delete();
    for (int i = 0; i < RENAME_WIDTH; i++) begin
      d = (i < g.ops.size()) ? g.ops[i] : null;
      if (d == null || d.dead_before(cycle)) begin
        if (res[i].valid)
          tb_error($sformatf("rename result in slot %0d without a live op taken two cycles earlier", i));
        continue;
      end
      if (d.killed) continue;
      if (!res[i].valid && flushing) continue;
      if (!res[i].valid) begin
        tb_error($sformatf("no rename result for %s taken in cycle %0d", d.describe(), d.take_cycle));
        continue;
      end
      if (!payload_matches(res[i], d, g, what))
        tb_error($sformatf("rename result payload of %s differs in %s", d.describe(), what));
      d.rn2_seen = 1;
      d.rn2_cycle = cycle;
      d.payload = res[i].payload;
      d.issue_ok_cycle = cycle + 1;
      take_outcome(d, res[i], g, i, cycle, flushing);
      case (d.op.kind)
        TB_ALU, TB_EXC, TB_BRANCH: begin
          d.exec_cycle = cycle + d.op.delay;
          waiting_exec.push_back(d);
        end
        TB_STORE, TB_FENCE, TB_LR, TB_SC, TB_AMO: begin
          d.ready = 1;
          d.ready_cycle = cycle + 1;
        end
        default: ;
      endcase
    end
    g.ops.delete();
  endfunction

  // Outcome of one op at RN2: rename map, free list and references
  function void take_outcome(obl_tb_dyn d, obl_rename_result_t res, obl_tb_group g, int slot,
                             longint cycle, bit flushing);
    obl_outcome_e outcome;
    obl_tb_dyn st;
    obl_preg_t src;
    int r;
    outcome = res.outcome;
    if (res.payload.outcome != outcome)
      tb_error($sformatf("%s has outcome %0d and payload outcome %0d", d.describe(), outcome,
                         res.payload.outcome));
    if (!d.is_load() || !d.rn.dest_valid) begin
      if (outcome != OBL_OUTCOME_NORMAL)
        tb_error($sformatf("%s, which is no load with a destination, renamed with outcome %0d", d.describe(), outcome));
      if (res.payload.extract_valid) tb_error($sformatf("%s carries extract_valid", d.describe()));
      return;
    end
    sb.count_outcome(outcome, flushing, d.op.wrong_path);
    d.outcome = outcome;
    if (env.trace && outcome != OBL_OUTCOME_NORMAL)
      tb_info($sformatf("outcome %0d for %s, pred_ssn %0d tag %0d in group %0b slot %0d", outcome, d.describe(),
                        res.payload.pred_ssn, res.bypass_tag, res.bypass_in_group, res.bypass_slot));
    if (outcome == OBL_OUTCOME_NORMAL) begin
      if (res.payload.extract_valid) tb_error($sformatf("normal %s carries extract_valid", d.describe()));
      return;
    end
    if (outcome == OBL_OUTCOME_DELAYED) begin
      if (res.payload.extract_valid) tb_error($sformatf("delayed %s carries extract_valid", d.describe()));
      return;
    end

    // Bypass source: a store of the same group or the tag rename gave
    src = res.bypass_tag;
    if (res.bypass_in_group) begin
      st = (int'(res.bypass_slot) < g.ops.size()) ? g.ops[res.bypass_slot] : null;
      if (st == null || !st.has_ssn() || int'(res.bypass_slot) >= slot) begin
        tb_error($sformatf("%s bypasses from slot %0d of its group, which holds no older store",
                           d.describe(), res.bypass_slot));
        d.outcome = OBL_OUTCOME_NORMAL;
        return;
      end
      if (st.is_atomic())
        tb_error($sformatf("%s bypasses from %s in slot %0d, a prediction of an SC or AMO must make the load delayed",
                           d.describe(), st.describe(), res.bypass_slot));
      src = st.rn.data_tag;
      if (res.bypass_tag != src)
        tb_error($sformatf("%s bypasses from slot %0d with bypass_tag %0d, the store's data tag is %0d",
                           d.describe(), res.bypass_slot, res.bypass_tag, src));
      if (st.exp_ssn != res.payload.pred_ssn)
        tb_error($sformatf("%s bypasses from the store in slot %0d with SSN %0d, pred_ssn is %0d",
                           d.describe(), res.bypass_slot, st.exp_ssn, res.payload.pred_ssn));
    end else begin
      st = store_of_ssn.exists(res.payload.pred_ssn) ? store_of_ssn[res.payload.pred_ssn] : null;
      if (st != null && st.id < d.id && st.is_atomic())
        tb_error($sformatf("%s bypasses from %s with SSN %0d, a prediction of an SC or AMO must make the load delayed",
                           d.describe(), st.describe(), res.payload.pred_ssn));
      foreach (rob[k]) if (rob[k] != d && rob[k].has_ssn() && rob[k].exp_ssn == res.payload.pred_ssn &&
                           rob[k].id < d.id) begin
        if (rob[k].rn.data_tag != src)
          tb_error($sformatf("%s bypasses from tag %0d, the store with SSN %0d has data tag %0d",
                             d.describe(), src, res.payload.pred_ssn, rob[k].rn.data_tag));
        break;
      end
    end
    d.src_tag = src;
    d.holds_ref = 1;
    spec_refs[src]++;
    if (is_free[src] || (arch_refs[src] == 0 && !owned[src] && spec_refs[src] == 1))
      tb_error($sformatf("%s bypasses from tag %0d, which holds no value", d.describe(), src));

    if (outcome == OBL_OUTCOME_EXTRACT) begin
      if (!res.payload.extract_valid || res.payload.extract_tag != src)
        tb_error($sformatf("extract %s has extract_valid %0b tag %0d, the source is %0d", d.describe(),
                           res.payload.extract_valid, res.payload.extract_tag, src));
      return;
    end

    // Direct: the destination takes the source tag and the new tag goes back to the free list
    if (res.payload.extract_valid) tb_error($sformatf("direct %s carries extract_valid", d.describe()));
    if (res.payload.bypass_shift != 0)
      tb_error($sformatf("direct %s has bypass_shift %0d", d.describe(), res.payload.bypass_shift));
    r = d.op.dest;
    if (map[r] == d.rn.dest_tag) map[r] = src;
    foreach (ckpts[c]) if (ckpts[c].map[r] == d.rn.dest_tag) ckpts[c].map[r] = src;
    owned[d.rn.dest_tag] = 0;
    release_tag(d.rn.dest_tag, "unused by a direct bypass");
    d.ready = 1;
    d.ready_cycle = cycle + 1;
    d.done = 1;
    d.first_issue = cycle;
  endfunction

  // Execution outside the engine: results written at the end of exec_cycle

  function void execute(longint cycle);
    obl_tb_dyn keep[$];
    foreach (waiting_exec[i]) begin
      obl_tb_dyn d;
      d = waiting_exec[i];
      if (d.killed) continue;
      if (d.op.kind == TB_BRANCH || d.exec_cycle > cycle) begin
        keep.push_back(d);
        continue;
      end
      if (d.rn.dest_valid) prf.write(d.rn.dest_tag, d.op.value, cycle);
      d.executed = 1;
      d.ready = 1;
      d.ready_cycle = cycle + 1;
    end
    waiting_exec = keep;
  endfunction

  // Branches resolve in the drive phase; returns the branch to squash, if any
  function obl_tb_dyn resolve_branches(longint cycle);
    obl_tb_dyn squash;
    obl_tb_dyn keep[$];
    squash = null;
    foreach (waiting_exec[i]) begin
      obl_tb_dyn d;
      d = waiting_exec[i];
      if (d.killed) continue;
      if (d.op.kind != TB_BRANCH || d.exec_cycle > cycle) begin
        keep.push_back(d);
        continue;
      end
      d.executed = 1;
      d.ready = 1;
      d.ready_cycle = cycle + 1;
      if (d.ckpt >= 0) begin
        ckpt_free.push_back(d.ckpt);
        d.ckpt = -1;
      end
      if (d.op.mispredict && squash == null) squash = d;
    end
    waiting_exec = keep;
    return squash;
  endfunction

  function int index_of(obl_tb_dyn d);
    foreach (rob[i]) if (rob[i] == d) return i;
    return -1;
  endfunction

  function void kill_from(int index, longint cycle);
    obl_tb_dyn d;
    for (int i = index; i < rob.size(); i++) begin
      d = rob[i];
      d.killed = 1;
      d.kill_cycle = cycle;
      if (d.is_load() && d.rn2_seen && !d.op.wrong_path) sb.outcome_killed[d.outcome]++;
      if (d.rn.dest_valid && !d.is_direct()) begin
        owned[d.rn.dest_tag] = 0;
        release_tag(d.rn.dest_tag, "discarded op");
      end
      if (d.holds_ref) drop_ref(d, 1);
      if (d.ckpt >= 0) begin
        ckpt_free.push_back(d.ckpt);
        d.ckpt = -1;
      end
      if (d.entered && d.is_store()) begin
        mem.kill_store(d, cycle);
        if (d.high_part != null) mem.kill_store(d.high_part, cycle);
      end
      if (d.entered && d.serializing()) serial_in_flight--;
      if (atomic_in_pipe == d) atomic_in_pipe = null;
      if (deferred_in_pipe == d) deferred_in_pipe = null;
    end
    while (rob.size() > index) void'(rob.pop_back());
    if (n_entered > index) n_entered = index;
    group.delete();
  endfunction

  function string describe_refs(obl_preg_t tag);
    string s;
    s = $sformatf("%0d retired mappings, %0d bypass references, owned %0b;", arch_refs[tag], spec_refs[tag],
                  owned[tag]);
    for (int r = 0; r < TB_ARCH_REGS; r++) if (arch_map[r] == tag) s = {s, $sformatf(" retired x%0d", r)};
    foreach (rob[i]) if (rob[i].holds_ref && rob[i].src_tag == tag) s = {s, " held by ", rob[i].describe()};
    return s;
  endfunction

  function int refs(obl_preg_t tag);
    return arch_refs[tag] + spec_refs[tag] + int'(owned[tag]);
  endfunction

  function void clear_releases();
    foreach (release_valid[j]) begin
      release_valid[j] = 0;
      expect_valid[j] = 0;
    end
  endfunction

  function bit orphans_pending();
    foreach (orphan[t]) if (orphan[t]) return 1;
    return 0;
  endfunction

  function void drop_ref(obl_tb_dyn d, bit discarded);
    d.holds_ref = 0;
    spec_refs[d.src_tag]--;
    if (spec_refs[d.src_tag] < 0) tb_error($sformatf("reference count of tag %0d below zero", d.src_tag));
    if (refs(d.src_tag) == 0 && !is_free[d.src_tag]) begin
      if (discarded) begin
        orphan[d.src_tag] = 1;
        orphan_cycle[d.src_tag] = env.cycle;
      end
      else free_candidates.push_back(d.src_tag);
    end
  endfunction

  function void release_tag(obl_preg_t tag, string why);
    if (is_free[tag]) begin
      tb_error($sformatf("tag %0d freed twice (%s)", tag, why));
      return;
    end
    is_free[tag] = 1;
    free_list.push_back(tag);
  endfunction

  function void squash(obl_tb_dyn br, longint cycle);
    int index;
    index = index_of(br);
    sb.squashes++;
    sb.squashed_ops += rob.size() - index - 1;
    for (int i = index + 1; i < rob.size(); i++) begin
      if (rob[i].entered) tb_error($sformatf("%s entered C1 behind an unresolved branch", rob[i].describe()));
      rob[i].squashed = 1;
    end
    kill_from(index + 1, cycle);
    map = ckpts[br.rn.ckpt_id].map;
    ssn_rename = ckpts[br.rn.ckpt_id].ssn;
    rob_tail = br.rob_id + 1'b1;
    fetch_seq = br.op.seq + 1;
    wrong_path = 0;
  endfunction

  // ROB presentation and C1 entry

  function void drive_rob(longint cycle, bit blocked);
    obl_commit_group_t g;
    obl_tb_dyn d;
    g = '0;
    offered.delete();
    if (!blocked) begin
      for (int i = n_entered; i < rob.size() && offered.size() < COMMIT_WIDTH; i++) begin
        d = rob[i];
        if (!d.taken || !d.rn2_seen || !d.ready || d.ready_cycle > cycle) break;
        g[offered.size()].valid = 1'b1;
        g[offered.size()].rob_id = d.rob_id;
        g[offered.size()].payload = d.payload;
        g[offered.size()].ref_ssn = d.ref_ssn;
        g[offered.size()].ref_evt = d.ref_evt;
        g[offered.size()].deferred = d.is_deferred();
        g[offered.size()].exc_valid = d.op.kind == TB_EXC;
        g[offered.size()].exc_cause = obl_exc_cause_e'(TB_EXC_ILLEGAL);
        offered.push_back(d);
      end
    end
    vif.rob_lsu_commit_c1 = g;
  endfunction

  function logic [63:0] sext12(logic [11:0] imm);
    return {{52{imm[11]}}, imm};
  endfunction

  // Page attributes of one part of an access: 0 when it may go ahead
  function logic [4:0] page_cause(obl_tb_page page, bit is_write);
    if (page.kind == PAGE_FAULT || (is_write && page.kind == PAGE_READ_ONLY))
      return is_write ? OBL_EXC_STORE_PAGE : OBL_EXC_LOAD_PAGE;
    if (page.kind == PAGE_ACCESS) return is_write ? OBL_EXC_STORE_ACCESS : OBL_EXC_LOAD_ACCESS;
    return 0;
  endfunction

  function bit is_page_fault(logic [4:0] cause);
    return cause inside {OBL_EXC_LOAD_PAGE, OBL_EXC_STORE_PAGE};
  endfunction

  // Plain loads and stores that cross a granule are split. The two halves are ranked together,
  // page fault before access fault and the low half first for the same reason. LR, SC and AMO
  // must be naturally aligned.
  function void expect_fault(obl_tb_dyn d);
    int n;
    bit is_write;
    logic [4:0] low;
    logic [4:0] high;
    n = d.op.nbytes();
    is_write = d.op.kind != TB_LOAD && d.op.kind != TB_LR;
    d.exp_fault = 0;
    d.exp_tval = d.vaddr;
    if (d.is_atomic() && (d.vaddr & 64'(n - 1)) != 0) begin
      d.exp_fault = 1;
      d.exp_cause = is_write ? OBL_EXC_STORE_MISALIGNED : OBL_EXC_LOAD_MISALIGNED;
      return;
    end
    low = page_cause(tlb.page_of(d.vaddr), is_write);
    high = d.split ? page_cause(tlb.page_of({d.vaddr[63:3] + 61'd1, 3'b000}), is_write) : 5'd0;
    if (is_page_fault(low) || (low != 0 && !is_page_fault(high))) begin
      d.exp_fault = 1;
      d.exp_cause = low;
    end else if (high != 0) begin
      d.exp_fault = 1;
      d.exp_cause = high;
      d.exp_tval = {d.vaddr[63:3] + 61'd1, 3'b000};
    end
  endfunction

  function void enter(obl_tb_dyn d, int slot, longint cycle);
    logic [63:0] data;
    int offset;
    int n;
    int low_bytes;
    obl_tb_dyn high;
    d.entered = 1;
    d.entry_cycle = cycle;
    d.entry_slot = slot;
    n_entered++;
    if (d.serializing()) serial_in_flight++;
    if (!d.op.is_mem()) return;
    n = d.op.nbytes();
    d.vaddr = prf.read(d.rn.base_tag) + sext12(d.op.imm);
    d.paddr = tlb.translate(d.vaddr);
    d.granule = d.paddr[55:3];
    for (int i = 0; i < 8; i++) d.byte_paddr[i] = tlb.translate(d.vaddr + 64'(i));
    d.split = !d.is_atomic() && int'(d.vaddr[2:0]) + n > 8;
    if (d.split) d.paddr_high = tlb.translate({d.vaddr[63:3] + 61'd1, 3'b000});
    expect_fault(d);
    if (d.is_atomic()) begin
      atomic_in_pipe = d;
      d.performed = 0;
      d.commit_writes = 0;
      return;
    end
    if (d.is_load()) begin
      sb.loads_entered++;
      if (d.split) split_loads++;
      if (d.is_deferred()) begin
        deferred_in_pipe = d;
        d.performed = 0;
        d.commit_writes = 0;
        d.reads = 0;
        d.read_high_next = 0;
        d.read_due = -1;
        sb.deferred_entered++;
      end
      return;
    end
    offset = int'(d.paddr[2:0]);
    data = prf.read(d.rn.data_tag);
    d.st_mask = 8'(((16'h1 << n) - 1) << offset);
    d.st_data = data << (8 * offset);
    if (d.exp_fault) return;
    mem.enter_store(d);
    if (!d.split) return;

    // The high part holds the bytes past the granule, from byte 0 of the next one
    split_stores++;
    low_bytes = 8 - offset;
    high = new d;
    high.owner = d;
    high.granule = d.paddr_high[55:3];
    high.st_mask = 8'((16'h1 << (n - low_bytes)) - 1);
    high.st_data = data >> (8 * low_bytes);
    d.high_part = high;
    mem.enter_store(high);
  endfunction

  function void sample_commit(longint cycle, ref obl_tb_dyn entered_group[$]);
    int count;
    int load_lanes;
    int store_lanes;
    int serial;
    entered_group.delete();
    count = int'(vif.lsu_rob_commit_count_c1);
    if (count == 0) return;
    if (count > offered.size()) begin
      tb_error($sformatf("commit count %0d with %0d ops presented", count, offered.size()));
      count = offered.size();
    end
    if (serial_in_flight > 0)
      tb_error($sformatf("%0d ops entered C1 while a serializing op was in C1 to C8", count));
    load_lanes = 0;
    store_lanes = 0;
    serial = 0;
    for (int i = 0; i < count; i++) begin
      enter(offered[i], i, cycle);
      entered_group.push_back(offered[i]);
      // C1 counts one lane per load or store, and C2 cuts the group when splits need more
      if (offered[i].op.is_mem()) begin
        if (offered[i].op.reads_mem()) begin
          offered[i].load_lane = load_lanes;
          load_lanes++;
        end
        else store_lanes++;
      end
      if (offered[i].serializing()) serial++;
    end
    if (load_lanes > COMMIT_LOAD_LANES || store_lanes > COMMIT_STORE_LANES)
      tb_error($sformatf("commit group of %0d ops holds %0d loads and %0d stores",
                         count, load_lanes, store_lanes));
    if (serial > 0 && count > 1)
      tb_error($sformatf("serializing op entered C1 with %0d other ops", count - 1));
    c1_sizes.push_back(count);
    c1_cycles.push_back(cycle);
  endfunction

  // Retire

  // Entry j returns what release j of the last retire freed. A tag of a discarded bypass may come
  // back in any entry whose release was idle, at most two per cycle.
  function void sample_free(longint cycle);
    obl_free_t [FREE_WIDTH-1:0] freed;
    int orphans;
    freed = vif.lsu_core_free;
    orphans = 0;
    for (int j = 0; j < FREE_WIDTH; j++) begin
      obl_preg_t tag;
      tag = freed[j].tag;
      if (expect_valid[j]) begin
        if (!freed[j].valid || tag != expect_tag[j])
          tb_error($sformatf("free entry %0d holds valid %0b tag %0d, the retire in cycle %0d released the last reference to tag %0d",
                             j, freed[j].valid, tag, cycle - 1, expect_tag[j]));
        else release_tag(tag, "lsu_core_free");
        continue;
      end
      if (!freed[j].valid) continue;

      // A flush in the retire cycle removed the other references, so the release may return it
      if (release_valid[j] && tag == release_tag_of[j] && orphan[tag] && orphan_cycle[tag] == cycle - 1 &&
          refs(tag) == 0) begin
        orphan[tag] = 0;
        release_tag(tag, "lsu_core_free after a retire and a flush in one cycle");
        continue;
      end
      if (release_valid[j]) begin
        tb_error($sformatf("free entry %0d returns tag %0d, its release in cycle %0d was tag %0d, which is still referenced (%s)",
                           j, tag, cycle - 1, release_tag_of[j], describe_refs(release_tag_of[j])));
        continue;
      end
      if (tag < PREG_COUNT && orphan[tag] && refs(tag) == 0) begin
        orphan[tag] = 0;
        orphans++;
        sb.orphan_frees++;
        release_tag(tag, "lsu_core_free after a discarded bypass");
        continue;
      end
      tb_error($sformatf("tag %0d returned in free entry %0d without a retire or a discarded bypass that releases it (%0d references left)",
                         tag, j, tag < PREG_COUNT ? refs(tag) : -1));
    end
    if (orphans > 2)
      tb_error($sformatf("%0d tags of discarded bypasses returned in one cycle, at most 2 may be", orphans));
    clear_releases();
  endfunction

  function void retire_op(obl_tb_dyn d, longint cycle);
    string msg;
    if (d.op.wrong_path) tb_error($sformatf("wrong-path %s retired", d.describe()));
    else if (d.op.seq != next_retire_seq)
      tb_error($sformatf("%s retired, program order expects seq %0d", d.describe(), next_retire_seq));
    next_retire_seq = d.op.seq + 1;
    if (cycle < d.entry_cycle + 7)
      tb_error($sformatf("%s retired in cycle %0d, %0d cycles after C1", d.describe(), cycle, cycle - d.entry_cycle));
    if (d.op.kind == TB_EXC || (d.op.is_mem() && d.exp_fault))
      tb_error($sformatf("%s retired although it must raise exception %0d", d.describe(),
                         d.op.kind == TB_EXC ? TB_EXC_ILLEGAL : d.exp_cause));
    if (d.is_load()) begin
      sb.loads_retired++;
      sb.loads_since_reset++;
      if (!d.is_deferred() && (d.split || !d.rn.dest_valid)) sb.unfiltered_since_reset++;
      sb.total_loads++;
      if (d.rn.dest_valid && !mem.check_load(d, prf.read(d.value_tag()), cycle, msg))
        tb_error(msg);
      sb.count_retired_outcome(d.outcome);
    end
    if (d.is_store()) begin
      sb.stores_retired++;
      sb.total_stores++;
      ssn_commit = d.exp_ssn;
      mem.retire_store(d.high_part != null ? d.high_part : d);
    end
    if (d.is_atomic()) retire_atomic(d, cycle);
    if (d.is_deferred()) retire_deferred(d, cycle);
    if (d.serializing()) begin
      if (d.op.kind == TB_FENCE) mem.retire_fence();
      serial_in_flight--;
    end
    if (d.rn.dest_valid) begin
      obl_preg_t prev;
      prev = obl_preg_t'(arch_map[d.op.dest]);
      if (prev != d.rn.prev_tag)
        tb_error($sformatf("%s retires with prev_tag %0d, the retired map holds %0d", d.describe(),
                           d.rn.prev_tag, prev));
      arch_refs[prev]--;
      arch_refs[d.value_tag()]++;
      arch_map[d.op.dest] = d.value_tag();
      if (!d.is_direct()) owned[d.rn.dest_tag] = 0;
      if (d.is_direct()) begin
        d.holds_ref = 0;
        spec_refs[d.src_tag]--;
      end
      if (refs(prev) == 0) free_candidates.push_back(prev);
      release_valid[retire_pos] = 1;
      release_tag_of[retire_pos] = prev;
      if (d.holds_ref) begin
        if (d.load_lane < 0 || d.load_lane >= FREE_WIDTH - COMMIT_WIDTH)
          tb_error($sformatf("extract %s retires without a load lane", d.describe()));
        else begin
          release_valid[COMMIT_WIDTH + d.load_lane] = 1;
          release_tag_of[COMMIT_WIDTH + d.load_lane] = d.src_tag;
        end
        drop_ref(d, 0);
      end
    end
    d.retired = 1;
    d.retire_cycle = cycle;
    sb.total_retired++;
    last_retire_cycle = cycle;
  endfunction

  // LR, SC and AMO retire once performed, with their result written exactly once
  function void retire_atomic(obl_tb_dyn d, longint cycle);
    if (d.op.kind == TB_LR) sb.loads_retired++;
    else begin
      sb.stores_retired++;
      ssn_commit = d.exp_ssn;
      mem.retire_atomic(d);
    end
    if (atomic_in_pipe == d) atomic_in_pipe = null;
    if (d.exp_fault) return;
    if (!d.performed) begin
      tb_error($sformatf("%s retired without an L1 commit-port request", d.describe()));
      return;
    end
    atomics_performed[d.op.kind]++;
    if (d.op.aq) mem.order_floor = d.perform_cycle + 1;
    if (d.rn.dest_valid && d.commit_writes == 0)
      tb_error($sformatf("%s retired in cycle %0d without a write on lsu_prf_commit_write", d.describe(), cycle));
    if (cycle != d.perform_cycle + 6)
      tb_error($sformatf("%s retired in cycle %0d, its request hit in cycle %0d, so it retires in cycle %0d",
                         d.describe(), cycle, d.perform_cycle, d.perform_cycle + 6));
    if (!d.rn.dest_valid && d.commit_writes != 0)
      tb_error($sformatf("%s has no destination but wrote lsu_prf_commit_write", d.describe()));
  endfunction

  // A deferred load with a destination writes the value of the read that completed it, in the
  // cycle after the answer, and retires 4 cycles after that, like an LR
  function void retire_deferred(obl_tb_dyn d, longint cycle);
    if (deferred_in_pipe == d) deferred_in_pipe = null;
    sb.deferred_retired++;
    sb.deferred_since_reset++;
    if (!d.rn.dest_valid) begin
      if (d.commit_writes != 0)
        tb_error($sformatf("deferred %s has no destination but wrote lsu_prf_commit_write", d.describe()));
      return;
    end
    if (!d.performed) begin
      tb_error($sformatf("deferred %s retired without a commit-port read that hit", d.describe()));
      return;
    end
    if (d.commit_writes == 0)
      tb_error($sformatf("deferred %s retired in cycle %0d without a write on lsu_prf_commit_write", d.describe(), cycle));
    if (cycle != d.perform_cycle + 6)
      tb_error($sformatf("deferred %s retired in cycle %0d, its commit-port read completed its value in cycle %0d, so it retires in cycle %0d",
                         d.describe(), cycle, d.perform_cycle, d.perform_cycle + 6));
  endfunction

  // The result of the LR, SC, AMO or deferred load in flight. The PRF takes it after this cycle's
  // reads.
  function void sample_commit_write(longint cycle);
    obl_prf_write_t w;
    obl_tb_dyn d;
    w = vif.lsu_prf_commit_write;
    commit_write_seen = '0;
    if (!w.valid) return;
    commit_write_seen = w;
    d = atomic_in_pipe != null ? atomic_in_pipe : deferred_in_pipe;
    if (d == null) begin
      tb_error($sformatf("lsu_prf_commit_write of tag %0d data %016h with no LR, SC, AMO or deferred load in the commit pipeline",
                         w.tag, w.data));
      return;
    end
    if (!d.performed) begin
      tb_error($sformatf("lsu_prf_commit_write for %s before its L1 commit-port request", d.describe()));
      return;
    end
    if (cycle != d.perform_cycle + 2)
      tb_error($sformatf("lsu_prf_commit_write for %s in cycle %0d, the L1 answered in cycle %0d and the write belongs in the next",
                         d.describe(), cycle, d.perform_cycle + 1));
    d.commit_writes++;
    d.commit_write_cycle = cycle;
    if (d.commit_writes > 1)
      tb_error($sformatf("%s wrote lsu_prf_commit_write %0d times", d.describe(), d.commit_writes));
    if (!d.rn.dest_valid)
      tb_error($sformatf("lsu_prf_commit_write for %s, which has no destination", d.describe()));
    else if (w.tag != d.rn.dest_tag || w.data != d.exp_result)
      tb_error($sformatf("lsu_prf_commit_write tag %0d data %016h for %s, expected tag %0d data %016h%s",
                         w.tag, w.data, d.describe(), d.rn.dest_tag, d.exp_result,
                         d.op.kind == TB_SC ? (d.sc_failed ? " (the SC failed)" : " (the SC succeeded)") : ""));
  endfunction

  function void apply_commit_write(longint cycle);
    if (commit_write_seen.valid) prf.write(commit_write_seen.tag, commit_write_seen.data, cycle);
  endfunction

  function void sample_retire(longint cycle, bit flushing, obl_rob_id_t flush_id,
                              ref obl_tb_dyn retired[$]);
    obl_retire_t ret;
    int count;
    int lane;
    retired.delete();
    stores_retired_last = 0;
    ret = vif.lsu_rob_retire_c8;
    count = 0;
    while (count < COMMIT_WIDTH && ret.valid[count]) count++;
    if (ret.valid >> count != 0) tb_error($sformatf("retire mask %b is not contiguous", ret.valid));
    if (count == 0) return;
    if (count > n_entered) begin
      tb_error($sformatf("%0d ops retired with %0d in the commit pipeline", count, n_entered));
      count = n_entered;
      if (count == 0) return;
    end
    if (ret.rob_id != rob[0].rob_id)
      tb_error($sformatf("retire starts at rob %0d, the oldest op in flight is %s", ret.rob_id, rob[0].describe()));
    if (c1_sizes.size() > 0) begin
      if (count > c1_sizes[0] || (count < c1_sizes[0] && !flushing && !cut_allowed(count)))
        tb_error($sformatf("retired %0d ops, the commit group that entered C1 in cycle %0d holds %0d",
                           count, c1_cycles[0], c1_sizes[0]));
      if (count >= c1_sizes[0]) begin
        void'(c1_sizes.pop_front());
        void'(c1_cycles.pop_front());
      end else begin
        c1_sizes[0] -= count;
      end
    end
    // Each part of a cut group retires on its own, and its loads hold the load lanes in order from
    // lane 0, a split load both of them
    lane = 0;
    for (int i = 0; i < count; i++) if (rob[i].op.reads_mem()) begin
      rob[i].load_lane = lane;
      lane += rob[i].split ? 2 : 1;
    end
    for (int i = 0; i < count; i++) begin
      obl_tb_dyn d;
      d = rob.pop_front();
      n_entered--;
      retire_pos = i;
      retire_op(d, cycle);
      if (d.is_store()) stores_retired_last++;
      retired.push_back(d);
    end

    // When several entries release one tag, the highest returns it
    foreach (free_candidates[i]) begin
      obl_preg_t t;
      int at;
      t = free_candidates[i];
      if (refs(t) != 0 || is_free[t]) continue;
      at = -1;
      foreach (release_valid[j]) if (release_valid[j] && release_tag_of[j] == t) at = j;
      if (at < 0) tb_error($sformatf("tag %0d lost its last reference at a retire without a release", t));
      else if (!expect_valid[at]) begin
        expect_valid[at] = 1;
        expect_tag[at] = t;
      end
    end
    free_candidates.delete();
  endfunction

  // C2 cuts a group with a split access before the first load or store that does not fit, so a
  // part may retire alone when the op behind it is a load or store and the group holds a split
  function bit cut_allowed(int count);
    bit has_split;
    has_split = 0;
    for (int i = 0; i < c1_sizes[0] && i < rob.size(); i++) if (rob[i].split) has_split = 1;
    if (!has_split || count >= rob.size()) return 0;
    if (!rob[count].op.is_mem()) return 0;
    cut_parts++;
    return 1;
  endfunction

  // Full flush: returns the op it starts from
  function obl_tb_dyn flush(obl_flush_t f, longint cycle, bit irq_was_high);
    obl_tb_dyn d;
    int index;
    d = null;
    index = -1;
    foreach (rob[i]) if (rob[i].rob_id == f.rob_id && rob[i].entered) begin
      index = i;
      break;
    end
    sb.count_flush(f.cause);
    if (index != 0) begin
      tb_error($sformatf("flush cause %0d from rob %0d, which is not the oldest op in the commit pipeline",
                         f.cause, f.rob_id));
      if (index < 0) index = 0;
    end
    if (rob.size() == 0) begin
      tb_error("flush with no op in the commit pipeline");
      return null;
    end
    d = rob[index];
    if (d.op.wrong_path) tb_error($sformatf("flush from wrong-path %s", d.describe()));
    if (d.is_load()) sb.flush_from_outcome[d.outcome][f.cause]++;

    case (f.cause)
      OBL_FLUSH_MISSPEC: begin
        if (!d.is_load()) tb_error($sformatf("misspeculation flush from %s", d.describe()));
        else if (d.is_deferred()) tb_error($sformatf("misspeculation flush from deferred %s, which is never compared", d.describe()));
      end
      OBL_FLUSH_REEXEC: begin
        if (!d.is_load()) tb_error($sformatf("re-execution flush from %s", d.describe()));
        else if (d.is_deferred()) tb_error($sformatf("re-execution flush from deferred %s, which never re-executes", d.describe()));
        else if (d.entry_slot == 0 && last_retire_cycle < d.entry_cycle + 3)
          tb_error($sformatf("re-execution miss flushed %s, which was the oldest op in the commit pipeline in its C4",
                             d.describe()));
      end
      OBL_FLUSH_TLB_MISS: begin
        if (!d.op.is_mem()) tb_error($sformatf("DTLB miss flush from %s", d.describe()));
        else if (d.is_atomic() || d.is_deferred())
          tb_error($sformatf("DTLB miss flush from %s%s, which waits in C4 instead", d.is_deferred() ? "deferred " : "",
                             d.describe()));
        else if (d.entry_slot == 0 && last_retire_cycle < d.entry_cycle + 3)
          tb_error($sformatf("DTLB miss flushed %s, which was the oldest op in the commit pipeline in its C4",
                             d.describe()));
      end
      OBL_FLUSH_EXCEPTION: begin
        if (d.op.kind == TB_EXC) begin
          if (f.exc_cause != TB_EXC_ILLEGAL)
            tb_error($sformatf("exception flush of %s with cause %0d, the ROB gave %0d", d.describe(), f.exc_cause, TB_EXC_ILLEGAL));
          if (f.exc_tval != 0)
            tb_error($sformatf("exception flush of %s with tval %0h, an exception from the ROB has tval 0", d.describe(), f.exc_tval));
        end else if (!d.op.is_mem() || !d.exp_fault) begin
          tb_error($sformatf("exception %0d raised for %s, which does not fault", f.exc_cause, d.describe()));
        end else begin
          if (f.exc_cause != d.exp_cause)
            tb_error($sformatf("exception flush of %s with cause %0d, expected %0d", d.describe(), f.exc_cause, d.exp_cause));
          if (f.exc_tval != d.exp_tval)
            tb_error($sformatf("exception flush of %s with tval %0h, expected %0h", d.describe(), f.exc_tval, d.exp_tval));
        end
      end
      OBL_FLUSH_INTERRUPT: begin
        if (!irq_was_high) tb_error($sformatf("interrupt flush from %s without an interrupt request", d.describe()));
        if (d.is_atomic() || d.is_deferred())
          tb_error($sformatf("interrupt taken with %s%s in C7, where an LR, SC, AMO or deferred load holds it off",
                             d.is_deferred() ? "deferred " : "", d.describe()));
      end
      default: tb_error($sformatf("flush with unknown cause %0d", f.cause));
    endcase
    if (f.cause != OBL_FLUSH_EXCEPTION && (f.exc_cause != 0 || f.exc_tval != 0))
      tb_error($sformatf("flush cause %0d from %s carries exc_cause %0d and exc_tval %0h, both must be 0",
                         f.cause, d.describe(), f.exc_cause, f.exc_tval));
    if (f.redirect_pc != d.rn.pc)
      tb_error($sformatf("flush cause %0d from %s redirects to %0h, expected its pc %0h", f.cause,
                         d.describe(), f.redirect_pc, d.rn.pc));

    foreach (rob[i]) begin
      if (rob[i].is_load() && !rob[i].op.wrong_path && (rob[i].is_direct() || rob[i].is_extract()))
        sb.bypass_killed_by[f.cause]++;
      if (i >= index && rob[i].performed && rob[i].op.kind inside {TB_SC, TB_AMO})
        tb_error($sformatf("flush cause %0d from rob %0d discards %s, which was performed at L1 in cycle %0d",
                           f.cause, f.rob_id, rob[i].describe(), rob[i].perform_cycle));
    end
    kill_from(0, cycle);
    c1_sizes.delete();
    c1_cycles.delete();
    map = arch_map;
    ckpt_free.delete();
    for (int c = 0; c < CKPT_COUNT; c++) ckpt_free.push_back(c);
    ssn_rename = ssn_commit;
    rob_tail = d.rob_id;
    fetch_seq = (f.cause == OBL_FLUSH_EXCEPTION) ? d.op.seq + 1 : d.op.seq;
    next_retire_seq = fetch_seq;
    wrong_path = 0;
    waiting_exec.delete();
    return d;
  endfunction

  // Every tag is either free or mapped once, after the machine has drained
  function void check_conservation();
    int owner[PREG_COUNT];
    bit mapped[PREG_COUNT];
    foreach (owner[t]) begin
      owner[t] = 0;
      mapped[t] = 0;
    end
    foreach (free_list[i]) owner[free_list[i]]++;
    for (int r = 0; r < TB_ARCH_REGS; r++) begin
      mapped[arch_map[r]] = 1;
      if (map[r] != arch_map[r])
        tb_error($sformatf("rename map of register %0d holds tag %0d, retired map %0d", r, map[r], arch_map[r]));
    end

    // Registers that share a tag through direct bypasses count as one mapping
    foreach (mapped[t]) if (mapped[t]) owner[t]++;
    for (int t = 0; t < PREG_COUNT; t++) begin
      if (owner[t] == 0) tb_error($sformatf("tag %0d leaked: neither free nor mapped", t));
      else if (owner[t] > 1) tb_error($sformatf("tag %0d held %0d times", t, owner[t]));
      if (spec_refs[t] != 0) tb_error($sformatf("tag %0d still has %0d bypass references", t, spec_refs[t]));
    end
    foreach (expect_valid[j]) if (expect_valid[j])
      tb_error($sformatf("tag %0d still expected in free entry %0d at the end", expect_tag[j], j));
  endfunction
endclass
