// Rename size rule and the software register header at the top level

// One store and load shape of the size rule test
class obl_tb_size_pair;
  string        name;
  obl_size_e    store_size;
  int           store_offset;
  obl_size_e    load_size;
  int           load_offset;
  obl_outcome_e expected;

  function new(string name, obl_size_e store_size, int store_offset, obl_size_e load_size,
               int load_offset, obl_outcome_e expected);
    this.name = name;
    this.store_size = store_size;
    this.store_offset = store_offset;
    this.load_size = load_size;
    this.load_offset = load_offset;
    this.expected = expected;
  endfunction
endclass

// A load PC trained on its store with 8-byte pairs, then fed pairs of other sizes at the same
// PCs. Pairs whose store holds every byte of the load must bypass, and pairs whose store is
// narrower than the load or holds only some of its bytes must be delayed on that store.
class obl_tb_test_narrow_store_wide_load extends obl_tb_test_bypass_base;
  localparam int TRAIN = 6;
  localparam int ROUNDS = 4;
  localparam int PASS_GAP = 10;

  obl_tb_size_pair bypassing[$];
  obl_tb_size_pair delaying[$];
  int              passes;
  int              built;

  obl_tb_size_pair pair_of_load[int unsigned];
  obl_tb_op        store_of_load[int unsigned];
  bit              trained_load[int unsigned];
  int              seen[string];
  int              training_bypasses;
  int              parked;

  function new();
    super.new("narrow_store_wide_load");
  endfunction

  virtual function void configure();
    super.configure();
    cfg.reexec_all = 0;
  endfunction

  function obl_tb_size_pair shape(string name, obl_size_e store_size, int store_offset, obl_size_e load_size,
                                  int load_offset, obl_outcome_e expected);
    obl_tb_size_pair pair;
    pair = new(name, store_size, store_offset, load_size, load_offset, expected);
    return pair;
  endfunction

  // Offsets are byte offsets in the granule. The last delayed shape has a misaligned word store
  // inside the granule, which holds bytes 4 and 5 of an aligned word load.
  function void shapes();
    bypassing.push_back(shape("sd with ld", OBL_SIZE_D, 0, OBL_SIZE_D, 0, OBL_OUTCOME_DIRECT));
    bypassing.push_back(shape("sw with lw", OBL_SIZE_W, 4, OBL_SIZE_W, 4, OBL_OUTCOME_EXTRACT));
    bypassing.push_back(shape("sd with lh at 6", OBL_SIZE_D, 0, OBL_SIZE_H, 6, OBL_OUTCOME_EXTRACT));
    bypassing.push_back(shape("sw with lb at 3", OBL_SIZE_W, 0, OBL_SIZE_B, 3, OBL_OUTCOME_EXTRACT));

    delaying.push_back(shape("sw with ld", OBL_SIZE_W, 0, OBL_SIZE_D, 0, OBL_OUTCOME_DELAYED));
    delaying.push_back(shape("sh at 6 with ld", OBL_SIZE_H, 6, OBL_SIZE_D, 0, OBL_OUTCOME_DELAYED));
    delaying.push_back(shape("sb at 5 with lw at 4", OBL_SIZE_B, 5, OBL_SIZE_W, 4, OBL_OUTCOME_DELAYED));
    delaying.push_back(shape("sh with lw", OBL_SIZE_H, 0, OBL_SIZE_W, 0, OBL_OUTCOME_DELAYED));
    delaying.push_back(shape("sb at 1 with lh", OBL_SIZE_B, 1, OBL_SIZE_H, 0, OBL_OUTCOME_DELAYED));
    delaying.push_back(shape("sw at 2 with lw at 4", OBL_SIZE_W, 2, OBL_SIZE_W, 4, OBL_OUTCOME_DELAYED));
  endfunction

  // After training the passes alternate, so every delayed pass sits between two passes that
  // must bypass on the same entry
  function obl_tb_size_pair pair_of_pass(int k);
    int j;
    if (k < TRAIN) return bypassing[0];
    j = k - TRAIN;
    if (j % 2 == 0) return bypassing[(j / 2) % bypassing.size()];
    return delaying[(j / 2) % delaying.size()];
  endfunction

  function void build_pass(int k);
    obl_tb_op op;
    obl_tb_op st;
    obl_tb_size_pair pair;
    longint unsigned va;
    pair = pair_of_pass(k);
    va = addr(0, 24 + k % 4, k % 3);
    start_pass();

    op = pin(alu(10, 64'h8877_6655_4433_2211 ^ (64'(k) << 8) ^ 64'(k), 2));
    op.group_start = 1;
    st = pin(store(10, va + 64'(pair.store_offset), pair.store_size));
    op = pin(load(11, va + 64'(pair.load_offset), pair.load_size, 1'(k % 2)));
    op.mark = 1;

    pair_of_load[op.seq] = pair;
    store_of_load[op.seq] = st;
    trained_load[op.seq] = k >= TRAIN;
    built++;
  endfunction

  virtual function void build();
    shapes();
    passes = TRAIN + 2 * ROUNDS * delaying.size();
    build_pass(0);
  endfunction

  // A pass is renamed once the one before it has retired and trained the predictor
  virtual function void on_cycle(longint c);
    if (built >= passes) return;
    if (rob_quiet_for(c, PASS_GAP)) build_pass(built);
  endfunction

  virtual function bit busy();
    return built < passes;
  endfunction

  function obl_tb_dyn store_in_rob(obl_tb_dyn load);
    obl_tb_dyn found;
    found = null;
    foreach (env.core.rob[i]) begin
      obl_tb_dyn x;
      x = env.core.rob[i];
      if (x.id >= load.id) break;
      if (x.op == store_of_load[load.op.seq] && !x.killed) found = x;
    end
    return found;
  endfunction

  // Every outcome is checked at RN2, before a flush could hide it
  virtual function void on_sample(longint c);
    foreach (env.core.rob[i]) begin
      obl_tb_dyn d;
      obl_tb_dyn st;
      obl_tb_size_pair pair;
      d = env.core.rob[i];
      if (d.rn2_cycle != c || d.op.mark != 1 || !pair_of_load.exists(d.op.seq)) continue;
      pair = pair_of_load[d.op.seq];

      if (pair.expected == OBL_OUTCOME_DELAYED && (d.is_direct() || d.is_extract())) begin
        tb_error($sformatf("%s (%s) is renamed as a bypass with outcome %s, a store that does not hold every byte of the load must delay it",
                           d.describe(), pair.name, d.outcome.name()));
        continue;
      end
      if (!trained_load[d.op.seq]) begin
        if (d.is_direct()) training_bypasses++;
        continue;
      end

      if (d.outcome != pair.expected) begin
        tb_error($sformatf("%s (%s) after training has outcome %s, expected %s", d.describe(), pair.name,
                           d.outcome.name(), pair.expected.name()));
        continue;
      end
      st = store_in_rob(d);
      if (st == null || st.exp_ssn != d.payload.pred_ssn) begin
        tb_error($sformatf("%s (%s) has pred_ssn %0d, its own store %s", d.describe(), pair.name,
                           d.payload.pred_ssn,
                           st == null ? "is not in the ROB" : $sformatf("has SSN %0d", st.exp_ssn)));
        continue;
      end
      seen[pair.name]++;
    end
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    if (d.op.mark == 1 && trained_load[d.op.seq] && d.outcome == OBL_OUTCOME_DELAYED && d.park_cycle >= 0)
      parked++;
  endfunction

  virtual function void final_check();
    need("training passes renamed as direct bypasses", training_bypasses, 1);
    foreach (bypassing[i])
      need($sformatf("trained %s renamed %s", bypassing[i].name, bypassing[i].expected.name()),
           seen.exists(bypassing[i].name) ? seen[bypassing[i].name] : 0,
           ROUNDS * delaying.size() / bypassing.size());
    foreach (delaying[i])
      need($sformatf("trained %s renamed delayed on its store", delaying[i].name),
           seen.exists(delaying[i].name) ? seen[delaying[i].name] : 0, ROUNDS);
    need("trained delayed loads that parked until their store drained", parked, ROUNDS * delaying.size());
  endfunction
endclass

// The C header that software includes, read through obl_tb_regs.cpp, against the register map
// of this testbench and the values the engine returns
class obl_tb_test_register_header extends obl_tb_test;
  localparam logic [63:0] STATUS_PATTERN = 64'hDEF0_9ABC_5678_1234;

  string         register_names[$];
  logic [7:0]    register_offsets[$];
  obl_tb_csr_req reset_reads[$];
  obl_tb_csr_req status_read;
  logic [15:0]   status_expected[3];
  int            stage;
  int            compared;

  function new();
    super.new("register_header");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
  endfunction

  function void add_register(string name, logic [7:0] offset);
    register_names.push_back(name);
    register_offsets.push_back(offset);
  endfunction

  function logic [63:0] header_value(string name);
    longint unsigned value;
    if (obl_tb_regs_header(name, value) == 0) begin
      tb_error($sformatf("the register header table has no %s", name));
      return '1;
    end
    return value;
  endfunction

  function void compare(string name, logic [63:0] expected);
    logic [63:0] value;
    value = header_value(name);
    if (value != expected)
      tb_error($sformatf("obl_regs.h gives %s as 0x%0h, the register map has 0x%0h", name, value, expected));
    else compared++;
  endfunction

  function void compare_status_field(int field, string name, int lsb);
    logic [63:0] value;
    logic [63:0] expected;
    value = obl_tb_regs_status_field(field, STATUS_PATTERN);
    expected = (STATUS_PATTERN >> lsb) & 64'hFFFF;
    if (value != expected)
      tb_error($sformatf("obl_regs.h reads %s of 0x%016h as 0x%0h, the register map gives 0x%0h", name,
                         STATUS_PATTERN, value, expected));
    else compared++;
  endfunction

  function logic [63:0] reset_value(logic [7:0] offset);
    if (offset == CSR_CTRL) return CSR_CTRL_RESET;
    if (offset == CSR_STATUS) return first_status();
    return '0;
  endfunction

  virtual function void build();
    add_register("OBL_CTRL", CSR_CTRL);
    add_register("OBL_STATUS", CSR_STATUS);
    add_register("OBL_LOADS_RETIRED", CSR_LOADS_RETIRED);
    add_register("OBL_STORES_RETIRED", CSR_STORES_RETIRED);
    add_register("OBL_LOADS_REEXEC", CSR_LOADS_REEXEC);
    add_register("OBL_MISSPEC", CSR_MISSPEC);
    add_register("OBL_REEXEC_MISS", CSR_REEXEC_MISS);
    add_register("OBL_FLUSHES", CSR_FLUSHES);
    add_register("OBL_SB_FULL_CYCLES", CSR_SB_FULL_CYCLES);
    add_register("OBL_LOAD_REPLAYS", CSR_LOAD_REPLAYS);
    add_register("OBL_BYPASS_DIRECT", CSR_BYPASS_DIRECT);
    add_register("OBL_BYPASS_EXTRACT", CSR_BYPASS_EXTRACT);
    add_register("OBL_DELAYED", CSR_DELAYED);
    add_register("OBL_RENAME_STALLS", CSR_RENAME_STALLS);
    add_register("OBL_REEXEC_SSBF", CSR_CAUSE_SSBF);
    add_register("OBL_REEXEC_STAMP", CSR_CAUSE_STAMP);
    add_register("OBL_REEXEC_BYPASS", CSR_CAUSE_BYPASS);
    add_register("OBL_REEXEC_AGED", CSR_CAUSE_AGED);

    // Offsets and fields
    foreach (register_names[i]) compare(register_names[i], 64'(register_offsets[i]));
    compare("OBL_CTRL_REEXEC_ALL", 64'd1 << CSR_CTRL_REEXEC_ALL_BIT);
    compare("OBL_CTRL_PRED_ENABLE", 64'd1 << CSR_CTRL_PRED_ENABLE_BIT);
    compare("OBL_CTRL_COUNT_ENABLE", 64'd1 << CSR_CTRL_COUNT_ENABLE_BIT);
    compare("OBL_CTRL_RESET_VALUE", CSR_CTRL_RESET);
    compare("OBL_STATUS_SSN_COMMIT_SHIFT", 64'(CSR_STATUS_SSN_COMMIT_LSB));
    compare("OBL_STATUS_SSN_DRAINED_SHIFT", 64'(CSR_STATUS_SSN_DRAINED_LSB));
    compare("OBL_STATUS_EVENT_COUNT_SHIFT", 64'(CSR_STATUS_EVENT_COUNT_LSB));
    compare("OBL_STATUS_FIELD_MASK", 64'hFFFF);
    compare_status_field(0, "OBL_STATUS_SSN_COMMIT", CSR_STATUS_SSN_COMMIT_LSB);
    compare_status_field(1, "OBL_STATUS_SSN_DRAINED", CSR_STATUS_SSN_DRAINED_LSB);
    compare_status_field(2, "OBL_STATUS_EVENT_COUNT", CSR_STATUS_EVENT_COUNT_LSB);
  endfunction

  function void build_traffic();
    for (int i = 0; i < 5; i++) begin
      void'(alu(10 + i, 64'h0101_0101_0101_0101 * 64'(i + 1), 2));
      void'(store(10 + i, addr(0, 30 + i, i)));
      void'(load(20 + i, addr(0, 40 + i, i), OBL_SIZE_W));
    end
    void'(env.l1.push_eviction(env.l1.lines[2 * cfg.lines_per_page + 5]));
    void'(env.l1.push_eviction(env.l1.lines[2 * cfg.lines_per_page + 6]));
  endfunction

  function bit reads_answered();
    foreach (reset_reads[i]) if (!reset_reads[i].answered) return 0;
    return 1;
  endfunction

  // Reads at the header's offsets: the reset values in the first register cycle, and STATUS once
  // stores have drained and reports have been taken
  virtual function void on_cycle(longint c);
    case (stage)
      0:
        if (env.release_cycle >= 0 && c == env.release_cycle + RELEASE_QUIET_CYCLES) begin
          foreach (register_names[i]) begin
            logic [63:0] offset;
            offset = header_value(register_names[i]);
            reset_reads.push_back(env.csr.push(0, offset[7:0], 0, CSR_CHECK_EQ, reset_value(register_offsets[i]),
                                               $sformatf("%s after reset", register_names[i])));
          end
          stage = 1;
        end
      1:
        if (reads_answered() && env.ready_cycle >= 0) begin
          build_traffic();
          stage = 2;
        end
      2:
        if (env.core.fetch_done() && env.core.rob.size() == 0 && env.mem.pending.size() == 0 &&
            env.l1.current == null && env.l1.events.size() == 0 && env.csr.idle()) begin
          logic [63:0] offset;
          offset = header_value("OBL_STATUS");
          status_expected[0] = env.core.ssn_commit;
          status_expected[1] = env.mem.ssn_drained;
          status_expected[2] = env.l1.evt_count;
          status_read = env.csr.push(0, offset[7:0], 0, CSR_CHECK_EQ, env.status_value(), "STATUS after traffic");
          stage = 3;
        end
      3:
        if (status_read.answered) begin
          for (int field = 0; field < 3; field++) begin
            logic [63:0] value;
            value = obl_tb_regs_status_field(field, status_read.rdata);
            if (value != 64'(status_expected[field]))
              tb_error($sformatf("STATUS 0x%016h gives field %0d as 0x%0h through obl_regs.h, expected 0x%0h",
                                 status_read.rdata, field, value, status_expected[field]));
            else compared++;
          end
          stage = 4;
        end
      default: ;
    endcase
  endfunction

  virtual function bit busy();
    return stage < 4;
  endfunction

  virtual function void final_check();
    need("header values equal to the register map", compared, register_names.size() + 14);
    need("registers read at their header offsets after reset", reset_reads.size(), register_names.size());
    need("stores retired", env.sb.stores_retired, 5);
    need("event reports taken", env.l1.evt_count, 2);
    if (status_expected[0] == status_expected[2])
      tb_error("SSN_commit and the event count are equal, so the STATUS fields cannot be told apart");
  endfunction
endclass
