// L1 data cache: line residency, fills, drain backpressure, invalidations and evictions

class obl_tb_l1_event;
  bit              eviction;
  longint unsigned line;
  longint unsigned pa;
  logic [7:0]      mask;
  logic [63:0]     data;
  longint          taken_cycle = -1;
endclass

typedef class obl_tb_core;

class obl_tb_l1;
  virtual obl_tb_if vif;
  obl_tb_core       core;
  obl_tb_cfg        cfg;
  obl_tb_rand       rnd;
  obl_tb_refmem     mem;
  obl_tb_tlb        tlb;

  bit     present[longint unsigned];
  longint fill_due[longint unsigned];
  longint unsigned lines[$];

  // Capacity in lines, 0 for none. Past it the line filled longest ago is evicted and reported.
  int              capacity_lines;
  longint unsigned fill_order[$];
  bit              evict_pending[longint unsigned];

  obl_l1_load_resp_t   load_next[LOAD_PIPES];
  obl_l1_commit_resp_t commit_next;

  obl_tb_l1_event events[$];
  obl_tb_l1_event current;
  logic [1:0]     drain_ready;
  longint         drain_hold_until = -1;
  bit             drain_hold;
  bit             random_events = 1;

  // Accepted reports, counted as the engine's event count
  obl_evt_t evt_count;
  int       load_misses;
  int       ppn_mismatches;
  int       commit_reads;
  int       commit_misses;
  int       deferred_reads;
  int       deferred_misses;
  longint   commit_miss_cycles[$];
  int       evictions;
  int       ext_writes;
  int       drain_writes;

  // LR reservation, one line. Any event report of the line clears it, and so does every SC.
  bit              reserved;
  longint unsigned reserved_line;
  int              reservations_lost;

  // Choices the specification leaves to the L1, in percent: an SC that fails although its
  // reservation holds, and a drain write of this core that clears the reservation of its line.
  // They draw from their own generator, so other runs keep their random sequence.
  obl_tb_rand      choice_rnd;
  int              sc_spurious_pct = 10;
  int              drain_clear_pct = 50;
  int              sc_spurious;

  // Reports of lines that no op touches, one in every cycle the port is free
  bit              background_reports;
  longint unsigned background_lines[$];
  int              background_next;
  bit              background_evict;
  int              atomic_misses;
  obl_tb_dyn       atomic_miss_op;
  longint          atomic_miss_cycle;
  longint          commit_log_cycle[$];
  logic [55:0]     commit_log_paddr[$];

  // A line filled for a commit-port miss keeps its reports back from the cycle it becomes
  // readable until the L1 has answered a commit-port request to it, or for three cycles.
  // hold_last is the last cycle in which no report of the line may be presented.
  localparam int COMMIT_FILL_HOLD = 3;
  bit              commit_fill[longint unsigned];
  longint          hold_last[longint unsigned];
  longint          readable_from[longint unsigned];
  longint          commit_request_cycle[longint unsigned];
  int              holds;
  int              holds_answered;
  int              hold_answered_in[COMMIT_FILL_HOLD];

  // Take-back mode: every line filled for a commit-port miss is invalidated with a remote write
  // or evicted in the first cycle its hold allows, by turns. The fill also lands in the cycle
  // after a commit-port read of the line missed, as far from the next read as the rule lets it.
  bit              take_back[longint unsigned];
  obl_granule_t    take_back_granule[longint unsigned];
  bit              take_back_evict;
  int              take_backs;
  int              take_backs_late;
  int              taken_back[longint unsigned];

  // High answer of a deferred load that crosses a granule
  bit              deferred_high_hit;
  logic [63:0]     deferred_high_data;

  function new(virtual obl_tb_if vif, obl_tb_cfg cfg, obl_tb_rand rnd, obl_tb_refmem mem,
               obl_tb_tlb tlb);
    this.vif = vif;
    this.cfg = cfg;
    this.rnd = rnd;
    this.mem = mem;
    this.tlb = tlb;
    foreach (load_next[p]) load_next[p] = '0;
    commit_next = '0;
    choice_rnd = new(64'(cfg.seed) ^ 64'h5C5C_0A7E);
    void'($value$plusargs("SC_SPURIOUS_PCT=%d", sc_spurious_pct));
    void'($value$plusargs("DRAIN_CLEARS_PCT=%d", drain_clear_pct));
  endfunction

  function void add_line(longint unsigned line);
    foreach (lines[i]) if (lines[i] == line) return;
    lines.push_back(line);
    if (rnd.chance(cfg.pct_l1_present)) begin
      present[line] = 1;
      fill_order.push_back(line);
    end
  endfunction

  function void make_all_present();
    foreach (lines[i]) present[lines[i]] = 1;
  endfunction

  function bit is_present(longint unsigned line);
    return present.exists(line);
  endfunction

  function void start_fill(longint unsigned line, longint cycle);
    if (!fill_due.exists(line)) fill_due[line] = cycle + rnd.range(cfg.fill_min, cfg.fill_max);
  endfunction

  function bit held(longint unsigned line, longint cycle);
    return hold_last.exists(line) && cycle <= hold_last[line];
  endfunction

  // Invalidation or eviction of a line filled for a commit-port miss, at the end of its hold
  function obl_tb_l1_event next_take_back(longint cycle);
    obl_tb_l1_event ev;
    longint unsigned line;
    bit found;
    foreach (take_back[l])
      if (!found && !held(l, cycle) && present.exists(l) && !evict_pending.exists(l)) begin
        line = l;
        found = 1;
      end
    if (found) begin
      ev = new();
      ev.line = line;
      take_back_evict = !take_back_evict;
      ev.eviction = take_back_evict;
      if (ev.eviction) evict_pending[line] = 1;
      else begin
        // Every byte of the granule last read on the commit port changes
        ev.pa = 64'({take_back_granule[line], 3'b000});
        ev.mask = 8'hFF;
        ev.data = mem.read_granule(take_back_granule[line], cycle) ^ {8{8'(take_backs % 255 + 1)}};
      end
      take_backs++;
      if (!taken_back.exists(line)) taken_back[line] = 0;
      taken_back[line]++;
      if (hold_last.exists(line) && cycle > hold_last[line] + 1) take_backs_late++;
      take_back.delete(line);
    end
    return ev;
  endfunction

  function obl_tb_l1_event push_eviction(longint unsigned line);
    obl_tb_l1_event ev;
    ev = new();
    ev.eviction = 1;
    ev.line = line;
    events.push_back(ev);
    evict_pending[line] = 1;
    return ev;
  endfunction

  function obl_tb_l1_event push_write(longint unsigned pa, logic [7:0] mask, logic [63:0] data);
    obl_tb_l1_event ev;
    ev = new();
    ev.eviction = 0;
    ev.line = pa >> 6;
    ev.pa = pa;
    ev.mask = mask;
    ev.data = data;
    events.push_back(ev);
    return ev;
  endfunction

  // Invalidations and evictions in turn. A line is refilled before each of its reports, and
  // its remote writes change bytes that no op reads.
  function obl_tb_l1_event next_background();
    obl_tb_l1_event ev;
    ev = new();
    ev.line = background_lines[background_next];
    background_next = (background_next + 1) % background_lines.size();
    background_evict = !background_evict;
    present[ev.line] = 1;
    ev.eviction = background_evict;
    if (ev.eviction) evict_pending[ev.line] = 1;
    else begin
      ev.pa = ev.line << 6;
      ev.mask = 8'hFF;
      ev.data = {32'hB6B6_0000, 32'(ev.line)};
    end
    return ev;
  endfunction

  function void hold_drains(longint until_cycle);
    drain_hold_until = until_cycle;
  endfunction

  function void drive(longint cycle);
    obl_l1_load_resp_t [LOAD_PIPES-1:0] load_resp;
    obl_l1_event_t report;
    longint unsigned ended[$];

    for (int p = 0; p < LOAD_PIPES; p++) load_resp[p] = load_next[p];
    vif.l1_lsu_load_resp_ld2 = load_resp;
    vif.l1_lsu_commit_resp_c6 = commit_next;

    // Drain backpressure, port 1 only with port 0
    drain_ready = '0;
    if (!drain_hold && cycle >= drain_hold_until && rnd.chance(cfg.pct_drain_ready)) begin
      drain_ready[0] = 1'b1;
      drain_ready[1] = rnd.chance(cfg.pct_drain_ready);
    end
    vif.l1_lsu_drain_ready = drain_ready;

    foreach (hold_last[line]) if (hold_last[line] < cycle && !take_back.exists(line)) ended.push_back(line);
    foreach (ended[i]) hold_last.delete(ended[i]);

    // The report stays on the port until it is taken. A held report keeps the queue behind it,
    // so the remote writes are still seen in the order they were made.
    if (current == null && cfg.l1_take_back) current = next_take_back(cycle);
    if (current == null) begin
      if (events.size() > 0) begin
        if (!held(events[0].line, cycle)) current = events.pop_front();
      end else if (background_reports && background_lines.size() > 0) begin
        if (!held(background_lines[background_next], cycle)) current = next_background();
      end else if (random_events && lines.size() > 0) begin
        if (rnd.chance_pm(cfg.evict_pm)) begin
          longint unsigned line;
          line = lines[rnd.range(0, lines.size() - 1)];
          if (is_present(line) && !evict_pending.exists(line)) begin
            current = new();
            current.eviction = 1;
            current.line = line;
            evict_pending[line] = 1;
          end
        end else if (rnd.chance_pm(cfg.ext_write_pm)) begin
          int offset;
          current = new();
          current.eviction = 0;
          current.line = lines[rnd.range(0, lines.size() - 1)];
          offset = pick_granule();
          current.pa = (current.line << 6) + 64'(offset * 8);
          current.mask = 8'(rnd.range(1, 255));
          current.data = rnd.next();
        end
        if (current != null && held(current.line, cycle)) begin
          events.push_back(current);
          current = null;
        end
      end
    end
    report = '0;
    if (current != null) begin
      report.valid = 1'b1;
      report.line = LINE_ADDR_W'(current.line);
      report.eviction = current.eviction;
    end
    vif.l1_lsu_event = report;
  endfunction

  // In take-back mode a fill waits for a missing commit-port read of its line, or past the
  // longest gap between repeated reads when nothing reads it any more
  function bit fill_may_land(longint unsigned line, longint cycle);
    if (!commit_fill.exists(line)) return 1;
    if (current != null && current.line == line) return 0;
    if (!cfg.l1_take_back) return 1;
    return (commit_request_cycle.exists(line) && commit_request_cycle[line] == cycle) ||
           cycle > fill_due[line] + COMMIT_FILL_HOLD;
  endfunction

  // External writes favour the granules that the program shares
  function int pick_granule();
    if (rnd.chance(cfg.pct_hot)) return rnd.range(0, cfg.hot_granules - 1);
    return rnd.range(0, 7);
  endfunction

  // Responses come from memory as it stood at the start of the cycle, so call this before writes
  function void sample_requests(longint cycle);
    obl_l1_load_req_t req;
    obl_l1_commit_req_t creq;
    logic [55:0] pa;
    longint unsigned line;

    for (int p = 0; p < LOAD_PIPES; p++) begin
      req = vif.lsu_l1_load_req_ld1[p];
      load_next[p] = '0;
      if (req.valid) begin
        load_next[p].valid = 1'b1;
        pa = tlb.translate(req.vaddr);
        line = 64'(pa) >> 6;
        if (is_present(line)) begin
          load_next[p].hit = 1'b1;
          if (rnd.chance(cfg.pct_ppn_mismatch)) begin
            // Another page's line in the same set
            load_next[p].ppn = pa[55:12] ^ PPN_W'(1);
            load_next[p].data = rnd.next();
            ppn_mismatches++;
          end else begin
            load_next[p].ppn = pa[55:12];
            load_next[p].data = mem.read_granule(pa[55:3], cycle);
          end
        end else begin
          load_next[p].data = rnd.next();
          load_misses++;
          start_fill(line, cycle);
        end
      end
    end

    creq = vif.lsu_l1_commit_req_c5;
    commit_next = '0;
    if (creq.valid) commit_request(64'(creq.paddr) >> 6, creq.paddr[55:3], cycle);
    if (creq.valid && creq.op != OBL_L1_OP_READ) begin
      atomic_request(creq, cycle);
    end else if (creq.valid) begin
      commit_reads++;
      commit_log_cycle.push_back(cycle);
      commit_log_paddr.push_back(creq.paddr);
      if (commit_log_cycle.size() > 256) begin
        void'(commit_log_cycle.pop_front());
        void'(commit_log_paddr.pop_front());
      end
      commit_next.valid = 1'b1;
      line = 64'(creq.paddr) >> 6;
      if (is_present(line)) begin
        commit_next.hit = 1'b1;
        commit_next.data = mem.read_granule(creq.paddr[55:3], cycle);
      end else begin
        commit_next.data = rnd.next();
        commit_misses++;
        commit_miss_cycles.push_back(cycle);
        commit_fill[line] = 1;
        start_fill(line, cycle);
      end
      if (core.deferred_in_pipe != null) deferred_read(creq, cycle);
    end
  endfunction

  // The answer in the next cycle ends the hold of the line
  function void commit_request(longint unsigned line, obl_granule_t granule, longint cycle);
    commit_request_cycle[line] = cycle;
    take_back_granule[line] = granule;
    if (held(line, cycle)) begin
      if (cycle - readable_from[line] < COMMIT_FILL_HOLD) hold_answered_in[cycle - readable_from[line]]++;
      hold_last[line] = cycle;
      holds_answered++;
    end
  endfunction

  // A deferred load reads its granule, or its low and then its high granule, as the oldest op.
  // Until every older op has retired, a read belongs to one of them.
  function void deferred_read(obl_l1_commit_req_t creq, longint cycle);
    obl_tb_dyn d;
    logic [55:0] want;
    bit high;
    d = core.deferred_in_pipe;
    if (core.rob.size() == 0 || core.rob[0] != d) return;
    if (d.reads == 0) begin
      d.read_low_hit = 0;
      deferred_high_hit = 0;
    end
    deferred_reads++;
    d.reads++;
    high = d.split && d.read_high_next;
    want = high ? {d.paddr_high[55:3], 3'b000} : {d.paddr[55:3], 3'b000};
    if (creq.size != OBL_SIZE_D || creq.paddr != want || creq.wdata != 0 || creq.amo_op != OBL_AMO_SWAP)
      tb_error($sformatf("commit port read size %0d paddr %0h wdata %016h amo %0d for deferred %s, expected size %0d paddr %0h (%s granule), wdata 0",
                         creq.size, creq.paddr, creq.wdata, creq.amo_op, d.describe(), OBL_SIZE_D, want,
                         high ? "high" : "low"));
    if (d.exp_fault)
      tb_error($sformatf("deferred %s reached the L1 commit port although it raises exception %0d", d.describe(),
                         d.exp_cause));
    if (d.performed)
      tb_error($sformatf("deferred %s read the L1 commit port again after its value was complete in cycle %0d",
                         d.describe(), d.perform_cycle));
    if (cycle < d.entry_cycle + 4)
      tb_error($sformatf("deferred %s read the L1 commit port in cycle %0d, before its second C4 cycle %0d",
                         d.describe(), cycle, d.entry_cycle + 4));
    if (d.read_due >= 0 && cycle != d.read_due)
      tb_error($sformatf("deferred %s read its %s granule in cycle %0d, expected in cycle %0d", d.describe(),
                         high ? "high" : "low", cycle, d.read_due));
    foreach (mem.pending[i]) begin
      longint when;
      if (mem.pending[i].id < d.id && !mem.drained_by(mem.pending[i], when)) begin
        tb_error($sformatf("deferred %s reached the L1 commit port before the older store %s drained", d.describe(),
                           mem.pending[i].describe()));
        break;
      end
    end

    // A round reads every granule that has not hit yet, low first. After a miss the next round
    // starts in the cycle after the last answer, and the bytes of a granule that hit are kept.
    if (high) begin
      deferred_high_hit = commit_next.hit;
      deferred_high_data = commit_next.data;
    end else if (d.split) begin
      d.read_low_hit = commit_next.hit;
      d.read_low_data = commit_next.data;
    end
    if (d.split && !high && !deferred_high_hit) begin
      d.read_high_next = 1;
      d.read_due = cycle + 1;
      return;
    end
    if (d.split ? !(d.read_low_hit && deferred_high_hit) : !commit_next.hit) begin
      d.read_high_next = d.split && d.read_low_hit;
      d.read_due = cycle + 2;
      deferred_misses++;
      return;
    end
    d.read_high_next = 0;
    d.read_due = -1;
    d.performed = 1;
    d.perform_cycle = cycle;
    if (d.split)
      d.exp_result = obl_tb_extend(64'({deferred_high_data, d.read_low_data} >> (8 * int'(d.paddr[2:0]))), 0,
                                   d.op.nbytes(), d.op.is_unsigned, d.op.is_fp);
    else
      d.exp_result = obl_tb_extend(commit_next.data, int'(d.paddr[2:0]), d.op.nbytes(), d.op.is_unsigned,
                                   d.op.is_fp);
  endfunction

  // A re-execution read of the granule between two cycles, both included
  function bit read_between(obl_granule_t granule, longint first, longint last);
    for (int i = commit_log_cycle.size() - 1; i >= 0; i--) begin
      if (commit_log_cycle[i] < first) break;
      if (commit_log_cycle[i] <= last && commit_log_paddr[i][55:3] == granule) return 1;
    end
    return 0;
  endfunction

  // RV64A read-modify-write of size bytes at offset, on the operand in the low bits of wdata
  static function logic [63:0] amo_apply(obl_amo_op_e op, obl_size_e size, logic [63:0] old_value,
                                         logic [63:0] operand);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    a = old_value;
    b = operand;
    if (size == OBL_SIZE_W) begin
      a = {{32{a[31]}}, a[31:0]};
      b = {{32{b[31]}}, b[31:0]};
    end
    case (op)
      OBL_AMO_SWAP: r = b;
      OBL_AMO_ADD:  r = a + b;
      OBL_AMO_XOR:  r = a ^ b;
      OBL_AMO_AND:  r = a & b;
      OBL_AMO_OR:   r = a | b;
      OBL_AMO_MIN:  r = ($signed(a) < $signed(b)) ? a : b;
      OBL_AMO_MAX:  r = ($signed(a) > $signed(b)) ? a : b;
      OBL_AMO_MINU: r = (size == OBL_SIZE_W ? a[31:0] < b[31:0] : a < b) ? a : b;
      OBL_AMO_MAXU: r = (size == OBL_SIZE_W ? a[31:0] > b[31:0] : a > b) ? a : b;
      default:      r = 'x;
    endcase
    return r;
  endfunction

  static function logic [63:0] sext_size(logic [63:0] v, obl_size_e size);
    return size == OBL_SIZE_W ? {{32{v[31]}}, v[31:0]} : v;
  endfunction

  // LR, SC and AMO are performed at the edge that ends the request cycle and answered in the next
  function void atomic_request(obl_l1_commit_req_t creq, longint cycle);
    obl_tb_dyn d;
    obl_l1_op_e want;
    longint unsigned line;
    logic [63:0] old_granule;
    logic [63:0] old_value;
    logic [63:0] new_value;
    logic [7:0] mask;
    int offset;
    int n;
    d = core.atomic_in_pipe;
    commit_next.valid = 1'b1;
    commit_next.data = rnd.next();
    if (d == null) begin
      tb_error($sformatf("commit port op %0d at %0h with no LR, SC or AMO in the commit pipeline%s", creq.op,
                         creq.paddr, core.deferred_in_pipe != null ? ", a deferred load reads with OBL_L1_OP_READ" : ""));
      return;
    end
    case (d.op.kind)
      TB_LR:   want = OBL_L1_OP_LR;
      TB_SC:   want = OBL_L1_OP_SC;
      default: want = OBL_L1_OP_AMO;
    endcase
    if (creq.op != want || creq.size != d.op.size || creq.paddr != d.paddr ||
        creq.amo_op != (want == OBL_L1_OP_AMO ? d.op.amo_op : OBL_AMO_SWAP))
      tb_error($sformatf("commit port op %0d amo %0d size %0d paddr %0h for %s, expected op %0d size %0d paddr %0h",
                         creq.op, creq.amo_op, creq.size, creq.paddr, d.describe(), want, d.op.size, d.paddr));
    if (d.exp_fault)
      tb_error($sformatf("%s reached the L1 commit port although it raises exception %0d", d.describe(), d.exp_cause));
    if (core.rob.size() == 0 || core.rob[0] != d)
      tb_error($sformatf("%s reached the L1 commit port while it was not the oldest unretired op", d.describe()));
    // A store that the last drain write covered with equal bytes counts as drained
    foreach (mem.pending[i]) begin
      longint when;
      if (mem.pending[i].id < d.id && !mem.drained_by(mem.pending[i], when)) begin
        tb_error($sformatf("%s reached the L1 commit port before the older store %s drained", d.describe(),
                           mem.pending[i].describe()));
        break;
      end
    end
    if (d.performed && d.op.kind != TB_LR)
      tb_error($sformatf("%s reached the L1 commit port again after it was performed in cycle %0d", d.describe(),
                         d.perform_cycle));

    if (atomic_miss_op == d && cycle != atomic_miss_cycle + 2)
      tb_error($sformatf("%s repeated its commit-port request in cycle %0d, its last one missed in cycle %0d",
                         d.describe(), cycle, atomic_miss_cycle));
    atomic_miss_op = null;
    line = 64'(creq.paddr) >> 6;
    if (!is_present(line)) begin
      commit_misses++;
      commit_miss_cycles.push_back(cycle);
      commit_fill[line] = 1;
      start_fill(line, cycle);
      atomic_miss_op = d;
      atomic_miss_cycle = cycle;
      atomic_misses++;
      return;
    end
    commit_next.hit = 1'b1;
    n = d.op.nbytes();
    offset = int'(d.paddr[2:0]);
    mask = 8'(((16'h1 << n) - 1) << offset);
    old_granule = mem.read_granule(d.paddr[55:3], cycle);
    old_value = old_granule >> (8 * offset);
    if (n == 4) old_value = {32'h0, old_value[31:0]};
    commit_next.data = old_granule;
    d.performed = 1;
    d.perform_cycle = cycle;
    case (d.op.kind)
      TB_LR: begin
        reserved = 1;
        reserved_line = line;
        d.exp_result = sext_size(old_value, d.op.size);
        core.sb.sc_reserve(line);
      end
      TB_SC: begin
        d.sc_failed = !reserved || reserved_line != line;
        if (!d.sc_failed && choice_rnd.chance(sc_spurious_pct)) begin
          d.sc_failed = 1;
          sc_spurious++;
        end
        core.sb.sc_performed(d, line, d.sc_failed);
        reserved = 0;
        commit_next.sc_fail = d.sc_failed;
        d.exp_result = d.sc_failed ? 64'd1 : 64'd0;
        if (!d.sc_failed) mem.atomic_write(d, d.paddr[55:3], mask, creq.wdata, cycle);
        else core.sc_failures++;
      end
      default: begin
        new_value = amo_apply(d.op.amo_op, d.op.size, old_value, creq.wdata >> (8 * offset));
        mem.atomic_write(d, d.paddr[55:3], mask, new_value << (8 * offset), cycle);
        d.exp_result = sext_size(old_value, d.op.size);
      end
    endcase
    check_operand(d, creq.wdata, mask, offset);
  endfunction

  // The data register of an SC or AMO on the byte lanes of paddr, other bytes 0, and 0 for an LR
  function void check_operand(obl_tb_dyn d, logic [63:0] wdata, logic [7:0] mask, int offset);
    logic [63:0] expected;
    expected = 0;
    if (d.op.kind != TB_LR) begin
      expected = core.prf.read(d.rn.data_tag) << (8 * offset);
      for (int i = 0; i < 8; i++) if (!mask[i]) expected[8*i+:8] = 8'h00;
    end
    if (wdata != expected)
      tb_error($sformatf("commit port wdata %016h for %s, expected %016h", wdata, d.describe(), expected));
  endfunction

  // Drain writes and the report land at the edge that ends this cycle
  function void sample_writes(longint cycle, output bit event_taken);
    obl_l1_drain_t drain;
    longint unsigned done_lines[$];
    bit cleared;
    event_taken = 0;

    for (int p = 0; p < COMMIT_STORE_LANES; p++) begin
      drain = vif.lsu_l1_drain[p];
      if (drain.valid && drain_ready[p]) begin
        drain_writes++;
        mem.drain(drain.granule, drain.mask, drain.data, cycle, p);
        cleared = 0;
        if (reserved && reserved_line == 64'(drain.granule) >> 3 && choice_rnd.chance(drain_clear_pct)) begin
          reserved = 0;
          cleared = 1;
        end
        core.sb.sc_drain(64'(drain.granule) >> 3, cleared);
      end
    end

    if (current != null && vif.lsu_l1_event_ready) begin
      if (held(current.line, cycle))
        tb_error($sformatf("L1 model: report of line %0h taken in cycle %0d, its hold after a commit-port fill lasts until cycle %0d",
                           current.line, cycle, hold_last[current.line]));
      event_taken = 1;
      core.sb.sc_report(current.line);
      if (reserved && reserved_line == current.line) begin
        reserved = 0;
        reservations_lost++;
      end
      evt_count++;
      current.taken_cycle = cycle;
      if (current.eviction) begin
        evictions++;
        present.delete(current.line);
        evict_pending.delete(current.line);
      end else begin
        ext_writes++;
        mem.external_write(current.pa, current.mask, current.data, cycle);
        if (!cfg.refill_after_inval) present.delete(current.line);
      end
      if (!present.exists(current.line)) take_back.delete(current.line);
      current = null;
    end

    // A line is not refilled while its eviction report waits, nor, after a commit-port miss,
    // while a report of it is on the port, because that report could not be held back
    foreach (fill_due[line])
      if (fill_due[line] <= cycle && !evict_pending.exists(line) && fill_may_land(line, cycle)) done_lines.push_back(line);
    foreach (done_lines[i]) begin
      present[done_lines[i]] = 1;
      fill_due.delete(done_lines[i]);
      fill_order.push_back(done_lines[i]);
      if (commit_fill.exists(done_lines[i])) begin
        commit_fill.delete(done_lines[i]);
        hold_last[done_lines[i]] = cycle + COMMIT_FILL_HOLD;
        readable_from[done_lines[i]] = cycle + 1;
        holds++;
        if (cfg.l1_take_back) take_back[done_lines[i]] = 1;
      end
    end

    while (capacity_lines > 0 && present.num() - evict_pending.num() > capacity_lines && fill_order.size() > 0) begin
      longint unsigned victim;
      victim = fill_order.pop_front();
      if (present.exists(victim) && !evict_pending.exists(victim)) void'(push_eviction(victim));
    end
  endfunction
endclass
