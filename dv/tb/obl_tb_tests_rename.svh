// Rename throughput with a warm predictor: three predicted loads and two stores per group

class obl_tb_test_rename_throughput_warm extends obl_tb_test;
  localparam int BODY_GROUPS = 4;
  localparam int GROUP_OPS = 6;
  localparam int GROUP_TAGS = 4;
  localparam int WARM_PASSES = 40;
  localparam int MEASURED_PASSES = 750;
  localparam int BURST_RESUME = 24;
  localparam int MIN_GROUPS = 2000;
  localparam real MIN_BYPASSED = 0.9;

  typedef enum int {
    CYCLE_TAKEN,
    CYCLE_SRQ_FULL,
    CYCLE_AFTER_FLUSH,
    CYCLE_REFUSED,
    CYCLE_FREE_LIST,
    CYCLE_WINDOW_FULL,
    CYCLE_BLOCKED,
    CYCLE_CORE_HELD,
    CYCLE_KINDS
  } cycle_kind_e;

  int unsigned measure_seq;
  int unsigned last_group_seq;
  bit          window_open;
  bit          window_closed;
  longint      window_first;
  longint      window_last;
  longint      cycles[CYCLE_KINDS];
  longint      full_groups;
  longint      short_groups;
  longint      back_to_back;
  longint      longest_run;
  longint      run_length;
  longint      refused_first = -1;

  // Fetch holds of the core model
  bit          warming;
  bit          draining;
  cycle_kind_e hold_kind;

  // Tags taken out of the free list by +RENAME_FREE_TAGS, returned after the window
  obl_preg_t   withheld[$];
  int          free_tags = -1;
  bit          predictor_off;

  longint      measured_loads;
  longint      bypassed_loads;
  longint      measured_outcomes[4];

  function new();
    super.new("rename_throughput_warm");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.wrong_path = 0;
    cfg.max_cycles = 200000;
    void'($value$plusargs("RENAME_FREE_TAGS=%d", free_tags));
    predictor_off = $test$plusargs("RENAME_PREDICTOR_OFF");
  endfunction

  function obl_tb_op place(obl_tb_op op, int position);
    op.pc_fixed = 1;
    op.fixed_pc = 64'h3_0000 + 64'(position) * 4;
    op.fixed_history = 16'h3C3C;
    return op;
  endfunction

  function longint unsigned granule_a(int j);
    return addr(0, 2 * j, 0);
  endfunction

  function longint unsigned granule_b(int j);
    return addr(0, 2 * j + 1, 0);
  endfunction

  // Group g of body position j: S0 and S1 store, L0 reads S0 (distance 1), L1 reads a word
  // inside S1 (distance 0), L2 reads the S1 of the group before (distance 2). There are no
  // delayed loads, because each one holds the ROB head until its store has drained and the
  // runs of groups would end before the ROB is full.
  virtual function void build();
    obl_tb_op op;
    int passes;
    passes = WARM_PASSES + MEASURED_PASSES;
    for (int g = 0; g < passes * BODY_GROUPS; g++) begin
      int j;
      int base;
      j = g % BODY_GROUPS;
      base = j * GROUP_OPS;
      if (g == WARM_PASSES * BODY_GROUPS) measure_seq = env.core.prog.size();
      last_group_seq = env.core.prog.size();
      op = place(alu(10 + g % 8, 64'h5100_0000_0000_0000 | 64'(g), 1), base);
      op.group_start = 1;
      void'(place(store(10 + g % 8, granule_a(j)), base + 1));
      void'(place(store(10 + (g + 7) % 8, granule_b(j)), base + 2));
      void'(place(load(20 + (g % 4) * 3, granule_a(j)), base + 3));
      void'(place(load(21 + (g % 4) * 3, granule_b(j) + 4, OBL_SIZE_W, 1), base + 4));
      void'(place(load(22 + (g % 4) * 3, granule_b((j + BODY_GROUPS - 1) % BODY_GROUPS)), base + 5));
    end

    if (free_tags >= 0)
      while (env.core.free_list.size() > free_tags) withheld.push_back(env.core.free_list.pop_back());
  endfunction

  // While warming, one group at a time, so the training queues drain between lookups. In the
  // measured part, bursts: whole groups back to back until the ROB cannot take one more, then a
  // pause until it has nearly drained.
  virtual function void on_cycle(longint c);
    obl_tb_core core;
    core = env.core;
    if (predictor_off && c == env.ready_cycle) void'(env.csr.push(1, CSR_CTRL, 64'b100));
    warming = core.fetch_seq < measure_seq;
    if (core.rob.size() + GROUP_OPS > ROB_ENTRIES) draining = 1;
    else if (core.rob.size() <= BURST_RESUME) draining = 0;
    core.stop_fetch = 0;
    if (window_closed)
      while (withheld.size() > 0) core.free_list.push_back(withheld.pop_front());
    if (core.group.size() > 0 || core.fetch_seq >= core.prog.size()) return;
    if (warming && core.rob.size() > 0) begin
      core.stop_fetch = 1;
      hold_kind = CYCLE_CORE_HELD;
    end else if (!warming && draining) begin
      core.stop_fetch = 1;
      hold_kind = CYCLE_WINDOW_FULL;
    end else if (core.free_list.size() < GROUP_TAGS) begin
      core.stop_fetch = 1;
      hold_kind = CYCLE_FREE_LIST;
    end
  endfunction

  virtual function bit busy();
    return env.core.fetch_seq < env.core.prog.size() || withheld.size() > 0;
  endfunction

  function int stores_in_srq();
    int n;
    n = env.core.stores_retired_last;
    foreach (env.core.rob[i]) if (env.core.rob[i].is_store() && env.core.rob[i].taken && !env.core.rob[i].killed) n++;
    foreach (env.core.group[i]) if (env.core.group[i].is_store() && !env.core.group[i].taken) n++;
    return n;
  endfunction

  function cycle_kind_e classify(longint c, bit offered, bit taken);
    if (offered && taken) return CYCLE_TAKEN;
    if (offered) begin
      if (stores_in_srq() > SRQ_ENTRIES) return CYCLE_SRQ_FULL;
      if (env.flush_cycle >= 0 && c - env.flush_cycle <= FLUSH_TRAIN_CYCLES) return CYCLE_AFTER_FLUSH;
      return CYCLE_REFUSED;
    end
    if (env.core.rename_blocked) return CYCLE_BLOCKED;
    if (env.core.stop_fetch) return hold_kind;
    return CYCLE_CORE_HELD;
  endfunction

  virtual function void on_sample(longint c);
    obl_tb_group g;
    obl_tb_dyn first;
    bit offered;
    bit taken;
    cycle_kind_e kind;
    int loads;
    int stores;
    offered = vif.core_lsu_rename_valid_rn0;
    taken = offered && vif.lsu_core_rename_ready_rn0;
    g = env.core.taken[c % 3];
    first = null;
    if (taken && g.take_cycle == c && g.ops.size() > 0) first = g.ops[0];
    else if (offered && env.core.group.size() > 0) first = env.core.group[0];

    if (!window_open && first != null && first.op.seq >= measure_seq) begin
      window_open = 1;
      window_first = c;
    end
    if (!window_open || window_closed) return;

    kind = classify(c, offered, taken);
    cycles[kind]++;
    if (kind == CYCLE_REFUSED && refused_first < 0) refused_first = c;
    if (kind == CYCLE_TAKEN) begin
      loads = 0;
      stores = 0;
      foreach (g.ops[i]) begin
        loads += g.ops[i].is_load();
        stores += g.ops[i].is_store();
      end
      if (loads == RENAME_LOADS && stores == RENAME_STORES) full_groups++;
      else short_groups++;
      if (run_length > 0) back_to_back++;
      run_length++;
      if (run_length > longest_run) longest_run = run_length;
    end else begin
      run_length = 0;
    end
    if (taken && first != null && first.op.seq == last_group_seq) begin
      window_closed = 1;
      window_last = c;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (!d.is_load() || d.op.seq < measure_seq) return;
    measured_loads++;
    measured_outcomes[d.outcome]++;
    if (d.is_direct() || d.is_extract()) bypassed_loads++;
  endfunction

  virtual function void final_check();
    longint span;
    longint offered;
    longint refused;
    real bypassed_share;
    if (!window_closed) begin
      tb_error("the measured groups were never all renamed");
      return;
    end
    span = window_last - window_first + 1;
    offered = cycles[CYCLE_TAKEN] + cycles[CYCLE_SRQ_FULL] + cycles[CYCLE_AFTER_FLUSH] + cycles[CYCLE_REFUSED];
    refused = cycles[CYCLE_AFTER_FLUSH] + cycles[CYCLE_REFUSED];
    bypassed_share = measured_loads > 0 ? real'(bypassed_loads) / real'(measured_loads) : 0.0;
    tb_info($sformatf("%s: cycles %0d to %0d, %0d groups renamed (%0d with 3 loads and 2 stores), %0.3f groups per cycle, %0.3f per cycle with a group offered, %0d taken right after another, longest run %0d",
                      name, window_first, window_last, cycles[CYCLE_TAKEN], full_groups,
                      real'(cycles[CYCLE_TAKEN]) / real'(span),
                      offered > 0 ? real'(cycles[CYCLE_TAKEN]) / real'(offered) : 0.0, back_to_back, longest_run));
    tb_info($sformatf("%s: group refused with SRQ full %0d (allowed), within %0d cycles of a flush %0d, otherwise %0d; no group offered: free list short %0d (allowed), ROB draining %0d, squash or flush %0d, core waiting %0d",
                      name, cycles[CYCLE_SRQ_FULL], FLUSH_TRAIN_CYCLES, cycles[CYCLE_AFTER_FLUSH],
                      cycles[CYCLE_REFUSED], cycles[CYCLE_FREE_LIST], cycles[CYCLE_WINDOW_FULL],
                      cycles[CYCLE_BLOCKED], cycles[CYCLE_CORE_HELD]));
    tb_info($sformatf("%s: %0d measured loads retired, %0.1f%% bypassed (normal %0d, delayed %0d, direct %0d, extract %0d), %0d flushes in the run",
                      name, measured_loads, 100.0 * bypassed_share, measured_outcomes[OBL_OUTCOME_NORMAL],
                      measured_outcomes[OBL_OUTCOME_DELAYED], measured_outcomes[OBL_OUTCOME_DIRECT],
                      measured_outcomes[OBL_OUTCOME_EXTRACT], env.sb.total_flushes));

    if (cycles[CYCLE_TAKEN] < MIN_GROUPS)
      tb_error($sformatf("%0d groups renamed in the window, at least %0d needed", cycles[CYCLE_TAKEN], MIN_GROUPS));
    // Every trained load of this stream can bypass, so a delayed outcome would be a fallback and
    // does not count as a warm prediction
    if (bypassed_share < MIN_BYPASSED)
      tb_error($sformatf("%0.1f%% of the measured loads retired as bypasses, at least %0.0f%% needed for a warm predictor",
                         100.0 * bypassed_share, 100.0 * MIN_BYPASSED));
    if (short_groups > 0)
      tb_error($sformatf("%0d renamed groups did not hold 3 loads and 2 stores", short_groups));
    if (refused > 0)
      tb_error($sformatf("rename refused a group with room in the SRQ in %0d cycles (%0d within %0d cycles of a flush), first in cycle %0d",
                         refused, cycles[CYCLE_AFTER_FLUSH], FLUSH_TRAIN_CYCLES, refused_first));
  endfunction
endclass
