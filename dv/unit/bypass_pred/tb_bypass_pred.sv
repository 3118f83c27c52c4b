// Bypass predictor unit testbench
//
// Our model keeps both tables as arrays of sets and the accepted training
// requests in order. A request may still sit in its queue when a lookup reads
// the table, so a lookup result must match the model after some prefix of the
// requests that can still be queued, and that prefix only grows. After three
// cycles per queue entry with no lookup and no new request, or when rename is
// released after a flush, every accepted request must be visible and the check
// is exact. A lookup may come back lost (delayed on distance 0) only while
// training is in flight.

`timescale 1ns / 1ps

module tb_bypass_pred;
  import obl_pkg::*;

  // Figures from the specification
  localparam int unsigned SETS = 512;
  localparam int unsigned WAYS = 4;
  localparam int unsigned QUEUE = 8;
  localparam int unsigned SWEEP = 512;
  localparam int unsigned DRAIN = 3 * QUEUE;
  localparam int unsigned TABLES = 2;
  localparam int unsigned INSENSITIVE = 0;
  localparam int unsigned SENSITIVE = 1;
  localparam int unsigned RANDOM_CYCLES = 30000;
  // A request reaches the queue head and is done within READ_WAIT + 1 cycles for
  // its read, one for the update and WRITE_WAIT + 1 for its write.
  localparam int unsigned STEAL_WAIT = 4;
  localparam int unsigned REQUEST_CYCLES = 2 * STEAL_WAIT + 3;
  localparam int unsigned LOST_WINDOW = QUEUE * REQUEST_CYCLES + 4;

  logic                                      clk_i;
  logic                                      rst_ni;
  logic                                      core_lsu_rename_valid_rn0;
  obl_rename_group_t                         core_lsu_rename_group_rn0;
  logic                                      ren_ssn_fire_rn0;
  obl_train_req_t    [COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8;
  obl_flush_t                                cmt_all_flush_c8;
  obl_csr_ctrl_t                             csr_all_ctrl;
  obl_pred_result_t  [     RENAME_WIDTH-1:0] pred_ren_result_rn1;
  logic                                      pred_ren_stall;
  logic                                      pred_ren_busy;

  obl_bypass_pred u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_lsu_rename_valid_rn0(core_lsu_rename_valid_rn0),
      .core_lsu_rename_group_rn0(core_lsu_rename_group_rn0),
      .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
      .cmt_pred_train_c8        (cmt_pred_train_c8),
      .cmt_all_flush_c8         (cmt_all_flush_c8),
      .csr_all_ctrl             (csr_all_ctrl),
      .pred_ren_result_rn1      (pred_ren_result_rn1),
      .pred_ren_stall           (pred_ren_stall),
      .pred_ren_busy            (pred_ren_busy)
  );

  initial clk_i = 1'b0;
  always #1.25 clk_i = ~clk_i;

  // Model
  typedef struct {
    bit        valid;
    bit [11:0] tag;
    bit [6:0]  distance;
    bit [1:0]  confidence;
    bit        delay_only;
  } model_way_t;

  typedef struct {
    model_way_t way[WAYS];
    int         victim;
  } model_row_t;

  typedef struct {
    int        set;
    bit [11:0] tag;
    bit        dependence;
    bit [6:0]  distance;
    bit        wrong;
  } model_request_t;

  typedef struct {
    bit       hit;
    bit [6:0] distance;
    bit [1:0] confidence;
  } model_lookup_t;

  // Stimulus of one cycle
  typedef struct {
    bit                                     valid;
    obl_rename_group_t                      group;
    bit                                     ready;
    obl_train_req_t [COMMIT_LOAD_LANES-1:0] train;
    bit                                     flush;
    bit                                     enable;
    bit                                     explicit_accept;
    bit [1:0]                               accept;
    bit                                     replace;
  } stimulus_t;

  // Hashes as specified
  function automatic int insensitive_set(obl_vaddr_t pc);
    return int'(pc[10:2]);
  endfunction

  function automatic bit [11:0] insensitive_tag(obl_vaddr_t pc);
    return {pc[21:11], pc[1]};
  endfunction

  function automatic int sensitive_set(obl_vaddr_t pc, obl_history_t history);
    bit [8:0] fold;
    fold = history[8:0] ^ {2'b00, history[15:9]};
    return int'(pc[10:2] ^ fold);
  endfunction

  function automatic bit [11:0] sensitive_tag(obl_vaddr_t pc, obl_history_t history);
    return {pc[21:11], pc[1]} ^ history[15:4];
  endfunction

  function automatic obl_vaddr_t make_pc(int set, bit [11:0] tag, bit [9:0] upper);
    obl_vaddr_t pc;
    pc        = '0;
    pc[31:22] = upper;
    pc[21:11] = tag[11:1];
    pc[10:2]  = set[8:0];
    pc[1]     = tag[0];
    return pc;
  endfunction

  // Tables and accepted requests
  class pred_model;
    model_row_t     base_row      [TABLES] [SETS];
    model_request_t pending       [TABLES] [   $];
    int unsigned    applied_total [TABLES];
    int unsigned    accepted_total[TABLES];
    int unsigned    replacements;

    // Training rule as specified
    static function void train(ref model_row_t row, input model_request_t request);
      int hit_way;
      int free_way;
      hit_way  = -1;
      free_way = -1;
      for (int w = 0; w < WAYS; w++) begin
        if (hit_way < 0 && row.way[w].valid && row.way[w].tag == request.tag) hit_way = w;
        if (free_way < 0 && !row.way[w].valid) free_way = w;
      end
      if (hit_way < 0) begin
        int fill;
        if (!request.dependence) return;
        if (free_way >= 0) fill = free_way;
        else begin
          fill       = row.victim;
          row.victim = (row.victim + 1) % WAYS;
        end
        row.way[fill].valid      = 1'b1;
        row.way[fill].tag        = request.tag;
        row.way[fill].distance   = request.distance;
        row.way[fill].confidence = 2'd0;
        row.way[fill].delay_only = 1'b0;
      end else if (request.dependence && request.distance < row.way[hit_way].distance) begin
        row.way[hit_way].distance   = request.distance;
        row.way[hit_way].confidence = 2'd0;
        if (request.wrong) row.way[hit_way].delay_only = 1'b1;
      end else if (request.wrong ||
                   (request.dependence && request.distance != row.way[hit_way].distance)) begin
        row.way[hit_way].confidence = 2'd0;
        if (request.wrong) row.way[hit_way].delay_only = 1'b1;
      end else if (request.dependence && row.way[hit_way].confidence != 2'd3) begin
        row.way[hit_way].confidence++;
      end
    endfunction

    static function model_lookup_t read(model_row_t row, bit [11:0] tag);
      model_lookup_t result;
      result.hit        = 1'b0;
      result.distance   = '0;
      result.confidence = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (row.way[w].valid && row.way[w].tag == tag) begin
          result.hit        = 1'b1;
          result.distance   = row.way[w].distance;
          result.confidence = row.way[w].delay_only ? 2'd0 : row.way[w].confidence;
        end
      end
      return result;
    endfunction

    function void clear();
      for (int t = 0; t < TABLES; t++) begin
        for (int s = 0; s < SETS; s++) begin
          base_row[t][s].victim = 0;
          for (int w = 0; w < WAYS; w++) begin
            base_row[t][s].way[w].valid      = 1'b0;
            base_row[t][s].way[w].tag        = '0;
            base_row[t][s].way[w].distance   = '0;
            base_row[t][s].way[w].confidence = '0;
            base_row[t][s].way[w].delay_only = 1'b0;
          end
        end
        pending[t].delete();
        applied_total[t]  = 0;
        accepted_total[t] = 0;
      end
    endfunction

    function void accept(int t, model_request_t request);
      pending[t].push_back(request);
      accepted_total[t]++;
    endfunction

    // The youngest queued request is taken back
    function bit replace_youngest(int t);
      if (pending[t].size() == 0) return 1'b0;
      void'(pending[t].pop_back());
      accepted_total[t]--;
      return 1'b1;
    endfunction

    // Fold the oldest pending requests into the base tables
    function void apply(int t, int unsigned upto);
      while (applied_total[t] < upto && pending[t].size() > 0) begin
        model_request_t request;
        model_row_t     row;
        bit             full;
        bit             present;
        request = pending[t].pop_front();
        row     = base_row[t][request.set];
        full    = 1'b1;
        present = 1'b0;
        for (int w = 0; w < WAYS; w++) begin
          full &= row.way[w].valid;
          present |= row.way[w].valid && row.way[w].tag == request.tag;
        end
        if (full && !present && request.dependence) replacements++;
        train(row, request);
        base_row[t][request.set] = row;
        applied_total[t]++;
      end
    endfunction

    function void settle();
      for (int t = 0; t < TABLES; t++) apply(t, accepted_total[t]);
    endfunction

    // Lookup of one set after each pending prefix, base row first
    function void candidates(int t, int set, bit [11:0] tag, int unsigned snapshot,
                             ref model_lookup_t result[$]);
      model_row_t  row;
      int unsigned limit;
      result.delete();
      row   = base_row[t][set];
      limit = snapshot - applied_total[t];
      result.push_back(read(row, tag));
      for (int unsigned p = 0; p < limit; p++) begin
        if (pending[t][p].set == set) train(row, pending[t][p]);
        result.push_back(read(row, tag));
      end
    endfunction

    // Choice between the tables as specified
    static function model_lookup_t combine(model_lookup_t sensitive, model_lookup_t insensitive,
                                           output bit path);
      path = sensitive.hit && (!insensitive.hit || sensitive.confidence == 2'd3 ||
                               sensitive.distance < insensitive.distance);
      return path ? sensitive : insensitive;
    endfunction

    // Check one lookup result. Each table may show any pending prefix from the
    // one seen last, and the earliest fitting pair of prefixes becomes the new base.
    function string check(obl_pred_result_t result, obl_vaddr_t pc, obl_history_t history,
                          int unsigned snapshot[TABLES], bit lost_allowed, output bit exact,
                          output bit lost);
      model_lookup_t sensitive_option  [$];
      model_lookup_t insensitive_option[$];
      int            found_sensitive;
      int            found_insensitive;

      for (int t = 0; t < TABLES; t++) begin
        if (snapshot[t] > QUEUE) apply(t, snapshot[t] - QUEUE);
      end
      exact = applied_total[SENSITIVE] == snapshot[SENSITIVE] &&
              applied_total[INSENSITIVE] == snapshot[INSENSITIVE];
      lost = lost_allowed && result.hit && !result.path_sensitive && result.distance == '0 &&
             result.confidence == '0;
      if (lost) return "";

      candidates(SENSITIVE, sensitive_set(pc, history), sensitive_tag(pc, history),
                 snapshot[SENSITIVE], sensitive_option);
      candidates(INSENSITIVE, insensitive_set(pc), insensitive_tag(pc), snapshot[INSENSITIVE],
                 insensitive_option);
      found_sensitive   = -1;
      found_insensitive = -1;
      for (int p = 0; p < sensitive_option.size() && found_sensitive < 0; p++) begin
        for (int q = 0; q < insensitive_option.size() && found_sensitive < 0; q++) begin
          model_lookup_t expected;
          bit            path;
          bit            match;
          expected = combine(sensitive_option[p], insensitive_option[q], path);
          if (!expected.hit) match = !result.hit;
          else
            match = result.hit && result.path_sensitive == path &&
                    result.distance == expected.distance &&
                    result.confidence == expected.confidence;
          if (match) begin
            found_sensitive   = p;
            found_insensitive = q;
          end
        end
      end
      if (found_sensitive < 0) begin
        return $sformatf(
            "pc %h history %h: result %0b/%0b/%0d/%0d fits no state",
            pc,
            history,
            result.hit,
            result.path_sensitive,
            result.distance,
            result.confidence
        );
      end
      apply(SENSITIVE, applied_total[SENSITIVE] + found_sensitive);
      apply(INSENSITIVE, applied_total[INSENSITIVE] + found_insensitive);
      return "";
    endfunction
  endclass

  function automatic model_request_t model_request(int t, obl_train_req_t request);
    model_request_t entry;
    entry.set = t == SENSITIVE ? sensitive_set(request.pc, request.history) :
        insensitive_set(request.pc);
    entry.tag = t == SENSITIVE ? sensitive_tag(request.pc, request.history) :
        insensitive_tag(request.pc);
    entry.dependence = request.dependence;
    entry.distance = request.distance;
    entry.wrong = request.bypassed && !request.bypass_correct;
    return entry;
  endfunction

  // Test sequences
  // The bench is a class because Verilator copies a module task into every call site.
  // As module tasks they gave a C++ file too large to compile, while class methods are
  // built once.
  class pred_bench;
    pred_model    model;

    // Lookups made in the previous cycle
    bit           check_valid;
    bit           check_slot          [RENAME_WIDTH];
    obl_vaddr_t   check_pc            [RENAME_WIDTH];
    obl_history_t check_history       [RENAME_WIDTH];
    int unsigned  check_snapshot      [      TABLES];

    int unsigned  errors;
    int unsigned  checks;
    int unsigned  exact_checks;
    int unsigned  cycle_count;
    int unsigned  quiet_run;
    int unsigned  tests_passed;
    int unsigned  tests_failed;
    string        test_name;
    bit           enable_now;
    bit           known_empty;
    bit           accepted_once;
    int unsigned  last_accept_cycle;
    int unsigned  lost_results;
    int unsigned  stall_cycles_seen;
    int           credits;
    int unsigned  credit_timer;

    int unsigned  cov_sensitive_hit;
    int unsigned  cov_insensitive_hit;
    int unsigned  cov_invalidate;
    int unsigned  cov_saturate;
    int unsigned  cov_full_drop;
    bit           ran_full;
    int unsigned  cov_drain;
    int unsigned  cov_dual_push;
    int unsigned  cov_reset_traffic;

    // Address pools for the random run: five tags share each of three sets
    obl_vaddr_t   pc_pool             [          15];
    obl_history_t history_pool        [           4];

    function new();
      model = new();
      make_pools();
      model.clear();
      check_valid = 1'b0;
      enable_now  = 1'b1;
    endfunction

    function void fail(string what);
      errors++;
      if (errors <= 20) $display("ERROR %s cycle %0d: %s", test_name, cycle_count, what);
    endfunction

    // Check one op slot of the RN1 result
    task check_result(int k);
      obl_pred_result_t result;
      string            error;
      bit               exact;
      bit               lost;
      result = pred_ren_result_rn1[k];
      checks++;
      if (!check_valid || !check_slot[k]) begin
        if (result != '0) fail($sformatf("slot %0d has a result without a lookup", k));
        return;
      end
      error = model.check(result, check_pc[k], check_history[k], check_snapshot, lost_window(),
                          exact, lost);
      if (error != "") fail($sformatf("slot %0d %s", k, error));
      if (lost) begin
        lost_results++;
        return;
      end
      if (exact) exact_checks++;
      if (result.path_sensitive) cov_sensitive_hit++;
      else if (result.hit) cov_insensitive_hit++;
    endtask

    // Lookups can be displaced only while a request is still being written
    function bit lost_window();
      return accepted_once && cycle_count - last_accept_cycle <= LOST_WINDOW;
    endfunction

    // Stimulus helpers
    function obl_rename_op_t make_op(obl_kind_e kind, obl_vaddr_t pc, obl_history_t history);
      obl_rename_op_t op;
      op           = '0;
      op.valid     = 1'b1;
      op.rob_id    = obl_rob_id_t'($urandom);
      op.attr.kind = kind;
      op.attr.size = obl_size_e'($urandom_range(0, 3));
      op.pc        = pc;
      op.history   = history;
      op.imm       = obl_imm_t'($urandom);
      op.base_tag  = obl_preg_t'($urandom_range(0, PREG_COUNT - 1));
      op.dest_tag  = obl_preg_t'($urandom_range(0, PREG_COUNT - 1));
      return op;
    endfunction

    function stimulus_t idle_stimulus();
      stimulus_t s;
      s.valid           = 1'b0;
      s.group           = '0;
      s.ready           = 1'b0;
      s.train           = '0;
      s.flush           = 1'b0;
      s.enable          = enable_now;
      s.explicit_accept = 1'b0;
      s.accept          = 2'b00;
      s.replace         = 1'b0;
      return s;
    endfunction

    function obl_train_req_t make_train(obl_vaddr_t pc, obl_history_t history, bit dependence,
                                        int distance, bit bypassed, bit correct);
      obl_train_req_t request;
      request                = '0;
      request.valid          = 1'b1;
      request.pc             = pc;
      request.history        = history;
      request.dependence     = dependence;
      request.distance       = obl_dist_t'(distance);
      request.bypassed       = bypassed;
      request.bypass_correct = correct;
      return request;
    endfunction

    function bit group_has_load(obl_rename_group_t group);
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        if (group[k].valid && group[k].attr.kind == OBL_KIND_LOAD) return 1'b1;
      end
      return 1'b0;
    endfunction

    // One cycle: check last cycle's lookups, drive this cycle, update the model
    task step(stimulus_t s);
      bit stall_now;
      bit busy_now;
      bit fire;
      bit lookup_now;
      bit any_accept;
      bit [1:0] filtered;

      for (int k = 0; k < RENAME_WIDTH; k++) check_result(k);

      stall_now = pred_ren_stall;
      busy_now = pred_ren_busy;
      enable_now = s.enable;
      fire = s.valid && s.ready && !stall_now && !busy_now;
      lookup_now = s.valid && s.enable && !busy_now && !stall_now && group_has_load(s.group);

      core_lsu_rename_valid_rn0 = s.valid;
      core_lsu_rename_group_rn0 = s.group;
      ren_ssn_fire_rn0 = fire;
      cmt_pred_train_c8 = s.train;
      cmt_all_flush_c8 = '0;
      cmt_all_flush_c8.valid = s.flush;
      csr_all_ctrl = '0;
      csr_all_ctrl.predictor_enable = s.enable;

      // Lookups of this cycle, checked in the next one
      for (int t = 0; t < TABLES; t++) check_snapshot[t] = model.accepted_total[t];
      check_valid = fire && s.enable;
      for (int k = 0; k < RENAME_WIDTH; k++) begin
        check_slot[k]    = check_valid && s.group[k].valid && s.group[k].attr.kind == OBL_KIND_LOAD;
        check_pc[k]      = s.group[k].pc;
        check_history[k] = s.group[k].history;
      end

      // Requests that can change an entry
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
        filtered[l] = s.train[l].valid && s.enable && !busy_now && !s.train[l].bypass_correct &&
                      (s.train[l].dependence || s.train[l].bypassed);
      end
      if (s.explicit_accept) begin
        if ((s.accept & ~filtered) != 0) fail("test expects a request that the rules filter out");
        filtered = s.accept;
      end
      any_accept = filtered != 0;
      if (any_accept) begin
        accepted_once     = 1'b1;
        last_accept_cycle = cycle_count;
      end
      if (stall_now) stall_cycles_seen++;

      // Room for the random run: the queue takes a request per REQUEST_CYCLES
      if (known_empty) credits = QUEUE;
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) credits -= int'(s.train[l].valid);
      if (++credit_timer > REQUEST_CYCLES) begin
        credit_timer = 0;
        if (credits < QUEUE) credits++;
      end
      if (filtered == 2'b11) cov_dual_push++;
      for (int t = 0; t < TABLES; t++) begin
        if (s.replace) begin
          if (!model.replace_youngest(t)) fail("replace with nothing queued");
        end
        for (int l = 0; l < COMMIT_LOAD_LANES; l++) begin
          if (filtered[l]) begin
            model.accept(t, model_request(t, s.train[l]));
          end
        end
      end

      // DRAIN free cycles without a new request empty both queues
      if (lookup_now || busy_now || any_accept) quiet_run = 0;
      else quiet_run++;
      known_empty = quiet_run >= DRAIN;

      @(negedge clk_i);
      cycle_count++;
      if (known_empty || pred_ren_busy) model.settle();
    endtask

    task idle(int cycles);
      repeat (cycles) step(idle_stimulus());
    endtask

    // Reset, optionally in the middle of a cycle, then the sweep
    task apply_reset(bit mid_cycle);
      int unsigned busy_cycles;
      if (mid_cycle) #0.4;
      rst_ni                    = 1'b0;
      core_lsu_rename_valid_rn0 = 1'b0;
      ren_ssn_fire_rn0          = 1'b0;
      for (int l = 0; l < COMMIT_LOAD_LANES; l++) cmt_pred_train_c8[l] = '0;
      cmt_all_flush_c8 = '0;
      repeat ($urandom_range(1, 3)) @(negedge clk_i);
      if (pred_ren_busy !== 1'b1 || pred_ren_stall !== 1'b0)
        fail("busy low or stall high in reset");
      model.clear();
      check_valid   = 1'b0;
      quiet_run     = 0;
      accepted_once = 1'b0;
      credits       = QUEUE;
      rst_ni        = 1'b1;

      // Traffic during the sweep is not taken
      busy_cycles   = 0;
      while (pred_ren_busy === 1'b1 && busy_cycles <= SWEEP) begin
        stimulus_t s;
        s = random_stimulus(1'b1);
        busy_cycles++;
        step(s);
      end
      if (busy_cycles != SWEEP) fail($sformatf("busy for %0d cycles after reset", busy_cycles));
      model.clear();
      check_valid = 1'b0;
    endtask

    function void make_pools();
      int sets[3];
      sets = '{37, 38, 300};
      for (int i = 0; i < 15; i++) begin
        pc_pool[i] = make_pc(sets[i%3], 12'(1 + 97 * (i / 3) + i % 2), 10'(i));
      end
      history_pool = '{16'h0000, 16'h8421, 16'hffff, 16'h0201};
    endfunction

    function stimulus_t random_stimulus(bit allow_train);
      stimulus_t s;
      int        loads;
      int        count;
      s = idle_stimulus();
      if ($urandom_range(0, 99) < 75) begin
        s.valid = 1'b1;
        s.ready = $urandom_range(0, 99) < 85;
        count   = $urandom_range(1, RENAME_WIDTH);
        loads   = 0;
        for (int k = 0; k < count; k++) begin
          obl_kind_e kind;
          int        pick;
          pick = $urandom_range(0, 99);
          if (pick < 40 && loads < RENAME_LOADS) begin
            kind = OBL_KIND_LOAD;
            loads++;
          end else if (pick < 45 && loads < RENAME_LOADS) begin
            kind = OBL_KIND_LR;
            loads++;
          end else if (pick < 70) begin
            kind = OBL_KIND_STORE;
          end else begin
            kind = OBL_KIND_OTHER;
          end
          s.group[k] =
              make_op(kind, pc_pool[$urandom_range(0, 14)], history_pool[$urandom_range(0, 3)]);
        end
      end
      if (allow_train) begin
        int lanes;
        lanes = 0;
        if (known_empty && $urandom_range(0, 1) == 0) lanes = 2;
        else if (credits > 0 && $urandom_range(0, 99) < 30) lanes = 1;
        for (int l = 0; l < lanes; l++) begin
          int distances[4];
          bit bypassed;
          distances = '{3, 5, 40, 127};
          bypassed = $urandom_range(0, 99) < 25;
          s.train[l] = make_train(
              pc_pool[$urandom_range(
                  0, 14
              )],
              history_pool[$urandom_range(
                  0, 3
              )],
              $urandom_range(
                  0, 99
              ) < 75,
              distances[$urandom_range(
                  0, 3
              )],
              bypassed,
              $urandom_range(
                  0, 99) < 60
          );
        end
      end
      return s;
    endfunction

    // Directed lookup of up to three loads, fired at once
    function stimulus_t lookup_stimulus(obl_vaddr_t pc[3], obl_history_t history[3], int count);
      stimulus_t s;
      s       = idle_stimulus();
      s.valid = 1'b1;
      s.ready = 1'b1;
      for (int i = 0; i < count; i++) s.group[i] = make_op(OBL_KIND_LOAD, pc[i], history[i]);
      return s;
    endfunction

    // Direct result check against a literal expectation
    task expect_result(int slot, bit hit, bit path, int distance, int confidence, string what);
      obl_pred_result_t result;
      result = pred_ren_result_rn1[slot];
      if (result.hit !== hit || (hit && (result.path_sensitive !== path ||
          result.distance !== obl_dist_t'(distance) || result.confidence !== obl_conf_t'(confidence))))
      begin
        fail($sformatf(
             "%s: slot %0d got %0b/%0b/%0d/%0d, expected %0b/%0b/%0d/%0d",
             what,
             slot,
             result.hit,
             result.path_sensitive,
             result.distance,
             result.confidence,
             hit,
             path,
             distance,
             confidence
             ));
      end
    endtask

    task train_settle(obl_train_req_t request);
      stimulus_t s;
      s          = idle_stimulus();
      s.train[0] = request;
      step(s);
      idle(DRAIN);
    endtask

    // Look up one load and check the literal result in the next cycle
    task probe(obl_vaddr_t pc, obl_history_t history, bit hit, bit path, int distance,
               int confidence, string what);
      obl_vaddr_t pcs[3];
      obl_history_t histories[3];
      pcs[0]       = pc;
      histories[0] = history;
      step(lookup_stimulus(pcs, histories, 1));
      expect_result(0, hit, path, distance, confidence, what);
    endtask

    // Tests
    task test_sweep();
      obl_vaddr_t pcs[3];
      obl_history_t histories[3];
      apply_reset(1'b0);
      // Lookup in the first cycle after the sweep
      for (int n = 0; n < 300; n++) begin
        for (int i = 0; i < 3; i++) begin
          pcs[i]       = obl_vaddr_t'({$urandom, $urandom}) & ~obl_vaddr_t'(1);
          histories[i] = obl_history_t'($urandom);
        end
        step(lookup_stimulus(pcs, histories, 3));
        for (int i = 0; i < 3; i++) expect_result(i, 1'b0, 1'b0, 0, 0, "after sweep");
      end
    endtask

    task test_train();
      obl_vaddr_t   pc;
      obl_vaddr_t   other;
      obl_history_t history;
      pc      = make_pc(77, 12'h5a3, 10'h3);
      history = 16'h1234;
      apply_reset(1'b0);

      // Both tables hold the same entry, so the path-insensitive one answers until
      // the count saturates.
      train_settle(make_train(pc, history, 1'b1, 9, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 9, 0, "allocate");
      probe(pc, history ^ 16'h0101, 1'b1, 1'b0, 9, 0, "other path");
      probe(pc, history ^ 16'h0201, 1'b1, 1'b0, 9, 0, "other path in the same set");

      for (int n = 1; n <= 3; n++) begin
        train_settle(make_train(pc, history, 1'b1, 9, 1'b0, 1'b0));
        probe(pc, history, 1'b1, n == 3, 9, n, "raise");
      end
      cov_saturate++;

      // A correct bypass is not queued
      train_settle(make_train(pc, history, 1'b1, 9, 1'b1, 1'b1));
      probe(pc, history, 1'b1, 1'b1, 9, 3, "correct bypass");

      // A farther store keeps the distance and clears the count
      train_settle(make_train(pc, history, 1'b1, 20, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 9, 0, "farther store");
      for (int n = 0; n < 3; n++) train_settle(make_train(pc, history, 1'b1, 9, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b1, 9, 3, "saturated again");

      // A nearer store moves the entry there
      train_settle(make_train(pc, history, 1'b1, 4, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 4, 0, "nearer store");

      // Retiring loads with no dependence change nothing
      train_settle(make_train(pc, history, 1'b0, 0, 1'b0, 1'b0));
      train_settle(make_train(pc, history, 1'b0, 0, 1'b1, 1'b1));
      probe(pc, history, 1'b1, 1'b0, 4, 0, "no dependence");

      train_settle(make_train(pc, history, 1'b1, 4, 1'b0, 1'b0));
      train_settle(make_train(pc, history, 1'b1, 4, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 4, 2, "raise again");
      train_settle(make_train(pc, history, 1'b0, 0, 1'b1, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 4, 0, "wrong bypass lowers");
      train_settle(make_train(pc, history, 1'b0, 0, 1'b1, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 4, 0, "wrong bypass keeps the entry");
      cov_invalidate++;

      // From then on the entry only delays, however often its store repeats,
      // while a new entry beside it saturates as usual
      for (int n = 0; n < 3; n++) train_settle(make_train(pc, history, 1'b1, 4, 1'b0, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 4, 0, "delay only after a wrong bypass");
      other = make_pc(77, 12'h5a5, 10'h3);
      for (int n = 0; n < 4; n++) train_settle(make_train(other, history, 1'b1, 4, 1'b0, 1'b0));
      probe(other, history, 1'b1, 1'b1, 4, 3, "new entry in the same set");

      // A wrong bypass moves to a nearer store but never to a farther one
      train_settle(make_train(pc, history, 1'b1, 2, 1'b1, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 2, 0, "wrong bypass with a nearer store");
      train_settle(make_train(pc, history, 1'b1, 1, 1'b0, 1'b0));
      train_settle(make_train(pc, history, 1'b1, 1, 1'b0, 1'b0));
      train_settle(make_train(pc, history, 1'b1, 30, 1'b1, 1'b0));
      probe(pc, history, 1'b1, 1'b0, 1, 0, "wrong bypass with a farther store");
    endtask

    task test_replace();
      obl_vaddr_t pc[6];
      obl_history_t history;
      history = 16'h0000;
      apply_reset(1'b0);
      for (int i = 0; i < 6; i++) pc[i] = make_pc(200, 12'(16 * i + 1), 10'h1);

      // Free ways fill from way 0
      for (int i = 0; i < 4; i++)
        train_settle(make_train(pc[i], history, 1'b1, 10 + i, 1'b0, 1'b0));
      for (int i = 0; i < 4; i++) probe(pc[i], history, 1'b1, 1'b0, 10 + i, 0, "fill");

      // Round robin from way 0
      train_settle(make_train(pc[4], history, 1'b1, 14, 1'b0, 1'b0));
      train_settle(make_train(pc[5], history, 1'b1, 15, 1'b0, 1'b0));
      probe(pc[0], history, 1'b0, 1'b0, 0, 0, "victim way 0");
      probe(pc[1], history, 1'b0, 1'b0, 0, 0, "victim way 1");
      for (int i = 2; i < 6; i++) probe(pc[i], history, 1'b1, 1'b0, 10 + i, 0, "kept");

      // A hit does not move the victim pointer
      train_settle(make_train(pc[0], history, 1'b1, 7, 1'b0, 1'b0));
      probe(pc[2], history, 1'b0, 1'b0, 0, 0, "victim way 2");
      probe(pc[0], history, 1'b1, 1'b0, 7, 0, "refill");
      train_settle(make_train(pc[3], history, 1'b1, 13, 1'b0, 1'b0));
      probe(pc[3], history, 1'b1, 1'b0, 13, 1, "hit");
      train_settle(make_train(pc[1], history, 1'b1, 8, 1'b0, 1'b0));
      probe(pc[3], history, 1'b0, 1'b0, 0, 0, "victim way 3");
      probe(pc[1], history, 1'b1, 1'b0, 8, 0, "refill");
      for (int i = 4; i < 6; i++) probe(pc[i], history, 1'b1, 1'b0, 10 + i, 0, "kept");
    endtask

    // A load that hits in both tables with different distances
    task test_choice();
      obl_vaddr_t   pc;
      obl_vaddr_t   other;
      obl_history_t path_a;
      obl_history_t path_b;
      obl_history_t path_c;
      obl_history_t path_d;
      pc     = make_pc(123, 12'h0a5, 10'h7);
      path_a = 16'h1111;
      path_b = 16'h2222;
      path_c = 16'h4444;
      path_d = 16'h0808;
      apply_reset(1'b0);

      for (int n = 0; n < 4; n++) train_settle(make_train(pc, path_a, 1'b1, 10, 1'b0, 1'b0));
      probe(pc, path_a, 1'b1, 1'b1, 10, 3, "path-sensitive saturated");
      probe(pc, path_c, 1'b1, 1'b0, 10, 3, "path-insensitive saturated");

      // A farther store on path B clears only the path-insensitive count
      train_settle(make_train(pc, path_b, 1'b1, 12, 1'b0, 1'b0));
      probe(pc, path_a, 1'b1, 1'b1, 10, 3, "saturated path-sensitive wins");
      probe(pc, path_b, 1'b1, 1'b0, 10, 0, "nearer path-insensitive wins");

      // Four other loads of the set push the path-insensitive entry out
      for (int i = 1; i <= 4; i++) begin
        other = make_pc(123, 12'(12'h0a5 + 2 * i), 10'h7);
        train_settle(make_train(other, 16'h0, 1'b1, 50, 1'b0, 1'b0));
      end
      probe(pc, path_c, 1'b0, 1'b0, 0, 0, "path-insensitive entry replaced");
      train_settle(make_train(pc, path_c, 1'b1, 30, 1'b0, 1'b0));
      probe(pc, path_b, 1'b1, 1'b1, 12, 0, "nearer path-sensitive wins");
      probe(pc, path_a, 1'b1, 1'b1, 10, 3, "saturated path-sensitive wins");
      probe(pc, path_d, 1'b1, 1'b0, 30, 0, "path-insensitive only");
      train_settle(make_train(pc, path_a, 1'b1, 11, 1'b1, 1'b0));
      probe(pc, path_a, 1'b1, 1'b1, 10, 0, "nearer unsaturated path-sensitive wins");
      probe(pc, path_d, 1'b1, 1'b0, 11, 0, "wrong bypass moves the path-insensitive entry");
    endtask

    task test_slots();
      stimulus_t    s;
      obl_vaddr_t   pc[3];
      obl_history_t history;
      history = 16'hbeef;
      apply_reset(1'b0);
      for (int i = 0; i < 3; i++) begin
        pc[i] = make_pc(10 + i, 12'h100 + 12'(i), 10'h2);
        train_settle(make_train(pc[i], history, 1'b1, 30 + i, 1'b0, 1'b0));
      end

      // LR is never predicted, loads sit in any slot
      s          = idle_stimulus();
      s.valid    = 1'b1;
      s.ready    = 1'b1;
      s.group[0] = make_op(OBL_KIND_OTHER, pc[0], history);
      s.group[1] = make_op(OBL_KIND_LR, pc[0], history);
      s.group[2] = make_op(OBL_KIND_LOAD, pc[0], history);
      s.group[3] = make_op(OBL_KIND_STORE, pc[1], history);
      s.group[4] = make_op(OBL_KIND_LOAD, pc[1], history);
      s.group[5] = make_op(OBL_KIND_LOAD, pc[2], history);
      step(s);
      for (int k = 0; k < 2; k++) expect_result(k, 1'b0, 1'b0, 0, 0, "not a load");
      expect_result(2, 1'b1, 1'b0, 30, 0, "load in slot 2");
      expect_result(3, 1'b0, 1'b0, 0, 0, "store");
      expect_result(4, 1'b1, 1'b0, 31, 0, "load in slot 4");
      expect_result(5, 1'b1, 1'b0, 32, 0, "load in slot 5");

      // A group that is not taken has no result
      s.ready = 1'b0;
      step(s);
      for (int k = 0; k < RENAME_WIDTH; k++) expect_result(k, 1'b0, 1'b0, 0, 0, "not taken");

      // Disabled: no hit and no training
      s.ready  = 1'b1;
      s.enable = 1'b0;
      step(s);
      for (int k = 0; k < RENAME_WIDTH; k++) expect_result(k, 1'b0, 1'b0, 0, 0, "disabled");
      begin
        stimulus_t t;
        t          = idle_stimulus();
        t.enable   = 1'b0;
        t.train[0] = make_train(pc[0], history, 1'b1, 99, 1'b0, 1'b0);
        step(t);
      end
      enable_now = 1'b0;
      idle(DRAIN);
      enable_now = 1'b1;
      s.enable   = 1'b1;
      step(s);
      expect_result(2, 1'b1, 1'b0, 30, 0, "enabled again");
    endtask

    // Full queue with lookups in every cycle: the fifth and sixth requests are
    // dropped and rename does not stall
    task test_full();
      obl_vaddr_t   pc[QUEUE+2];
      obl_vaddr_t   look_pc[3];
      obl_history_t history[3];
      stimulus_t    s;
      apply_reset(1'b0);
      for (int i = 0; i < QUEUE + 2; i++) pc[i] = make_pc(400 + i, 12'h222, 10'h5);
      for (int i = 0; i < 3; i++) begin
        look_pc[i] = make_pc(100 + i, 12'h777, 10'h9);
        history[i] = 16'h0f0f;
      end

      for (int c = 0; c <= QUEUE / 2; c++) begin
        s                 = lookup_stimulus(look_pc, history, 3);
        s.explicit_accept = 1'b1;
        s.accept          = c < QUEUE / 2 ? 2'b11 : 2'b00;
        for (int l = 0; l < 2; l++)
        s.train[l] = make_train(pc[2*c+l], 16'h0, 1'b1, 50 + 2 * c + l, 1'b0, 1'b0);
        if (pred_ren_stall !== 1'b0) fail($sformatf("stall in burst cycle %0d", c));
        if (c == QUEUE / 2) cov_full_drop++;
        step(s);
      end
      idle(DRAIN);
      for (int i = 0; i < QUEUE + 2; i++) probe(pc[i], 16'h0, i < QUEUE, 1'b0, 50 + i, 0, "burst");
    endtask

    // Flush with a full queue: the flush request takes the place of the youngest
    task test_flush();
      obl_vaddr_t   pc           [QUEUE+2];
      obl_vaddr_t   look_pc      [      3];
      obl_history_t history      [      3];
      stimulus_t    s;
      int           stall_cycles;
      apply_reset(1'b0);
      for (int i = 0; i < QUEUE + 2; i++) pc[i] = make_pc(410 + i, 12'h333, 10'h6);
      for (int i = 0; i < 3; i++) begin
        look_pc[i] = make_pc(100 + i, 12'h777, 10'h9);
        history[i] = 16'h0f0f;
      end

      for (int c = 0; c < QUEUE / 2; c++) begin
        s = lookup_stimulus(look_pc, history, 3);
        for (int l = 0; l < 2; l++)
        s.train[l] = make_train(pc[2*c+l], 16'h0, 1'b1, 60 + 2 * c + l, 1'b0, 1'b0);
        step(s);
      end
      if (pred_ren_stall !== 1'b0) fail("stall with a full queue");
      s                 = idle_stimulus();
      s.flush           = 1'b1;
      s.train[0]        = make_train(pc[QUEUE], 16'h0, 1'b1, 60 + QUEUE, 1'b1, 1'b0);
      s.explicit_accept = 1'b1;
      s.accept          = 2'b01;
      s.replace         = 1'b1;
      step(s);

      // Rename stays stalled until every request is written
      stall_cycles = 0;
      while (pred_ren_stall === 1'b1 && stall_cycles <= DRAIN) begin
        stall_cycles++;
        step(idle_stimulus());
      end
      if (stall_cycles > DRAIN)
        fail($sformatf("stall lasts %0d cycles after the flush", stall_cycles));
      cov_drain++;
      model.settle();
      begin
        obl_vaddr_t   first[3];
        obl_history_t zero [3];
        first = '{pc[0], pc[QUEUE-2], pc[QUEUE]};
        zero  = '{16'h0, 16'h0, 16'h0};
        step(lookup_stimulus(first, zero, 3));
        expect_result(0, 1'b1, 1'b0, 60, 0, "flush drain");
        expect_result(1, 1'b1, 1'b0, 60 + QUEUE - 2, 0, "flush drain");
        expect_result(2, 1'b1, 1'b0, 60 + QUEUE, 0, "flush request kept");
      end
      probe(pc[QUEUE-1], 16'h0, 1'b0, 1'b0, 0, 0, "replaced request");
      for (int i = 1; i < QUEUE - 2; i++) probe(pc[i], 16'h0, 1'b1, 1'b0, 60 + i, 0, "flush drain");

      // Flush with room: one request, visible in the first cycle rename is free
      s          = idle_stimulus();
      s.flush    = 1'b1;
      s.train[1] = make_train(pc[QUEUE+1], 16'h0, 1'b1, 61 + QUEUE, 1'b0, 1'b0);
      step(s);
      if (pred_ren_stall !== 1'b1) fail("no stall after a flush with a request");
      stall_cycles = 0;
      while (pred_ren_stall === 1'b1 && stall_cycles <= DRAIN) begin
        stall_cycles++;
        step(idle_stimulus());
      end
      if (stall_cycles > DRAIN)
        fail($sformatf("stall lasts %0d cycles after the flush", stall_cycles));
      model.settle();
      probe(pc[QUEUE+1], 16'h0, 1'b1, 1'b0, 61 + QUEUE, 0, "flush request");

      // Flush without a request does not stall
      s       = idle_stimulus();
      s.flush = 1'b1;
      step(s);
      if (pred_ren_stall !== 1'b0) fail("stall after a flush with nothing queued");
    endtask

    // Queue with too little room. A lone request on a full queue is dropped. In a
    // flush cycle the younger request is the misspeculating load and is kept:
    // with room for one the older request is dropped, and with no room the
    // younger one takes the place of the youngest queued request.
    task test_squeeze();
      obl_vaddr_t   pc           [QUEUE+2];
      obl_vaddr_t   look_pc      [      3];
      obl_history_t history      [      3];
      stimulus_t    s;
      int           stall_cycles;
      for (int i = 0; i < 3; i++) begin
        look_pc[i] = make_pc(100 + i, 12'h777, 10'h9);
        history[i] = 16'h0f0f;
      end

      for (int room = 0; room <= 2; room++) begin
        int fill;
        apply_reset(1'b0);
        for (int i = 0; i < QUEUE + 2; i++) pc[i] = make_pc(420 + 10 * room + i, 12'h3a5, 10'h7);
        fill = room == 1 ? QUEUE - 1 : QUEUE;

        // Fill beside lookups, which keep the head waiting for its ports
        for (int c = 0; c < (fill + 1) / 2; c++) begin
          s                 = lookup_stimulus(look_pc, history, 3);
          s.explicit_accept = 1'b1;
          s.accept          = 2'b00;
          for (int l = 0; l < 2 && 2 * c + l < fill; l++) begin
            s.train[l]  = make_train(pc[2*c+l], 16'h0, 1'b1, 40 + 2 * c + l, 1'b0, 1'b0);
            s.accept[l] = 1'b1;
          end
          if (pred_ren_stall !== 1'b0) fail($sformatf("stall in fill cycle %0d", c));
          step(s);
        end

        s = idle_stimulus();
        s.explicit_accept = 1'b1;
        if (room == 0) begin
          s.train[1] = make_train(pc[QUEUE], 16'h0, 1'b1, 40 + QUEUE, 1'b0, 1'b0);
          s.accept   = 2'b00;
        end else begin
          s.flush    = 1'b1;
          s.train[0] = make_train(pc[QUEUE], 16'h0, 1'b1, 40 + QUEUE, 1'b0, 1'b0);
          s.train[1] = make_train(pc[QUEUE+1], 16'h0, 1'b1, 41 + QUEUE, 1'b1, 1'b0);
          s.accept   = 2'b10;
          s.replace  = room == 2;
        end
        step(s);

        stall_cycles = 0;
        while (pred_ren_stall === 1'b1 && stall_cycles <= DRAIN) begin
          stall_cycles++;
          step(idle_stimulus());
        end
        if (room != 0 && stall_cycles == 0) fail("no stall after a flush with requests");
        if (stall_cycles > DRAIN)
          fail($sformatf("stall lasts %0d cycles after the flush", stall_cycles));
        idle(DRAIN);
        model.settle();

        for (int i = 0; i < fill; i++) begin
          bit kept;
          kept = !(room == 2 && i == QUEUE - 1);
          probe(pc[i], 16'h0, kept, 1'b0, kept ? 40 + i : 0, 0, "queued request");
        end
        probe(pc[QUEUE], 16'h0, 1'b0, 1'b0, 0, 0, "dropped request");
        if (room != 0) begin
          probe(pc[QUEUE+1], 16'h0, 1'b1, 1'b0, 41 + QUEUE, 0, "misspeculating request kept");
          cov_drain++;
        end
        cov_full_drop++;
      end
    endtask

    // Three loads in every cycle on a warm predictor. Training takes the RAM
    // ports it needs without stalling rename and displaces a bounded number of
    // lookups, and a lookup of the set being trained is never displaced.
    task test_ports();
      obl_vaddr_t       pc          [3];
      obl_vaddr_t       look_pc     [3];
      obl_vaddr_t       cold;
      obl_history_t     history     [3];
      stimulus_t        s;
      obl_pred_result_t result;
      int unsigned      lost_before;
      bit               new_seen;
      apply_reset(1'b0);
      for (int i = 0; i < 3; i++) begin
        pc[i]      = make_pc(20 + i, 12'h444, 10'h4);
        history[i] = 16'h3c3c;
        for (int n = 0; n < 4; n++)
        train_settle(make_train(pc[i], history[i], 1'b1, 5, 1'b0, 1'b0));
      end
      cold = make_pc(300, 12'h555, 10'h4);

      // Lookups alone
      for (int c = 0; c < 400; c++) begin
        if (pred_ren_stall !== 1'b0) fail("stall with lookups alone");
        step(lookup_stimulus(pc, history, 3));
        for (int i = 0; i < 3; i++) expect_result(i, 1'b1, 1'b1, 5, 3, "warm lookup");
      end

      // Training of a load that is not looked up takes the ports by force
      for (int r = 0; r < 8; r++) begin
        lost_before = lost_results;
        s = lookup_stimulus(pc, history, 3);
        s.train[0] = make_train(cold, 16'h0, 1'b1, 60 - r, 1'b0, 1'b0);
        step(s);
        for (int c = 0; c < 2 * REQUEST_CYCLES; c++) begin
          if (pred_ren_stall !== 1'b0) fail("stall while training beside lookups");
          step(lookup_stimulus(pc, history, 3));
        end
        if (lost_results - lost_before > 2 * (RENAME_LOADS + 1))
          fail($sformatf("%0d lookups lost for one request", lost_results - lost_before));
        look_pc    = pc;
        look_pc[0] = cold;
        step(lookup_stimulus(look_pc, history, 3));
        expect_result(0, 1'b1, 1'b0, 60 - r, 0, "trained beside lookups");
        for (int i = 1; i < 3; i++) expect_result(i, 1'b1, 1'b1, 5, 3, "warm lookup");
      end
      if (lost_results == 0) fail("no lookup was displaced");

      // Training of a load looked up in slot 0 shares its read and its write
      s          = lookup_stimulus(pc, history, 3);
      s.train[0] = make_train(pc[0], history[0], 1'b1, 5, 1'b1, 1'b0);
      step(s);
      new_seen = 1'b0;
      for (int c = 0; c < 2 * REQUEST_CYCLES; c++) begin
        step(lookup_stimulus(pc, history, 3));
        result = pred_ren_result_rn1[0];
        if (result.hit !== 1'b1 || result.distance !== obl_dist_t'(5))
          fail($sformatf(
               "slot 0 of the trained set lost or wrong: %0b/%0b/%0d/%0d",
               result.hit,
               result.path_sensitive,
               result.distance,
               result.confidence
               ));
        if (result.confidence == '0) new_seen = 1'b1;
        else if (new_seen) fail("slot 0 went back to the old row");
        // Both tables write in the cycle that displaces slots 1 and 2, and the
        // lookup of slot 0 reads the set being written then.
        for (int i = 1; i < 3; i++) begin
          if (pred_ren_result_rn1[i].hit && pred_ren_result_rn1[i].distance == '0 && !new_seen)
            fail("a lookup of the set being written did not see the new row");
        end
      end
      if (!new_seen) fail("training of a looked-up set never became visible");
      idle(DRAIN);
      probe(pc[0], history[0], 1'b1, 1'b0, 5, 0, "after shared training");
    endtask

    // Random traffic with flushes and resets in the middle
    task test_random();
      int draining;
      apply_reset(1'b0);
      draining = 0;
      for (int n = 0; n < RANDOM_CYCLES; n++) begin
        stimulus_t s;
        if (n % 9000 == 4500) begin
          cov_reset_traffic++;
          apply_reset(1'b1);
          draining = 0;
        end
        if (draining != 0) begin
          s = idle_stimulus();
          if (!pred_ren_stall) begin
            model.settle();
            draining = 0;
            s = random_stimulus(1'b0);
          end else if (++draining > DRAIN + 1) begin
            fail("stall after a flush past the bound");
            draining = 0;
          end
        end else if ($urandom_range(0, 199) == 0) begin
          s       = random_stimulus(1'b0);
          s.valid = 1'b0;
          s.ready = 1'b0;
          s.flush = 1'b1;
          if (credits > 0 && $urandom_range(0, 1) == 1) begin
            s.train[0] = make_train(
                pc_pool[$urandom_range(
                    0, 14
                )],
                history_pool[$urandom_range(
                    0, 3
                )],
                1'b1,
                $urandom_range(
                    0, 127
                ),
                1'b1,
                1'b0
            );
          end
          draining = 1;
          cov_drain++;
        end else if (n % 300 < DRAIN + 2) begin
          // Quiet stretch: groups without loads, so both queues empty and the check is exact
          s = random_stimulus(1'b0);
          for (int k = 0; k < RENAME_WIDTH; k++) begin
            if (s.group[k].attr.kind == OBL_KIND_LOAD) s.group[k].attr.kind = OBL_KIND_OTHER;
          end
        end else begin
          s = random_stimulus(1'b1);
        end
        if ($urandom_range(0, 999) == 0) s.enable = !enable_now;
        if (pred_ren_stall && draining == 0) fail("stall without a flush");
        step(s);
      end
    endtask

    task run_test(string name);
      int unsigned errors_before;
      int unsigned checks_before;
      test_name = name;
      errors_before    = errors;
      checks_before    = checks;
      enable_now = 1'b1;
      case (name)
        "sweep":   test_sweep();
        "train":   test_train();
        "replace": test_replace();
        "slots":   test_slots();
        "full": begin
          ran_full = 1'b1;
          test_full();
        end
        "flush":   test_flush();
        "squeeze": begin
          ran_full = 1'b1;
          test_squeeze();
        end
        "choice":  test_choice();
        "ports":   test_ports();
        "random":  test_random();
        default:   fail($sformatf("unknown test %s", name));
      endcase
      idle(2);
      if (errors == errors_before) begin
        tests_passed++;
        $display("PASS %s (%0d checks)", name, checks - checks_before);
      end else begin
        tests_failed++;
        $display("FAIL %s (%0d errors)", name, errors - errors_before);
      end
    endtask

    // Coverage goals and the closing line
    function bit report(bit with_coverage);
      if (with_coverage) begin
        if (cov_sensitive_hit == 0) begin
          $display("FAIL coverage: path-sensitive hit");
          tests_failed++;
        end
        if (cov_insensitive_hit == 0) begin
          $display("FAIL coverage: path-insensitive hit");
          tests_failed++;
        end
        if (model.replacements == 0) begin
          $display("FAIL coverage: victim replaced");
          tests_failed++;
        end
        // Only the directed test fills a queue, because the random run keeps room
        // to know which requests were taken.
        if (ran_full && cov_full_drop == 0) begin
          $display("FAIL coverage: request dropped by a full queue");
          tests_failed++;
        end
        if (lost_results == 0) begin
          $display("FAIL coverage: lookup displaced by training");
          tests_failed++;
        end
        if (cov_drain == 0) begin
          $display("FAIL coverage: drain after flush");
          tests_failed++;
        end
        if (cov_dual_push == 0) begin
          $display("FAIL coverage: two requests in one cycle");
          tests_failed++;
        end
        if (cov_reset_traffic == 0) begin
          $display("FAIL coverage: reset in traffic");
          tests_failed++;
        end
        $display(
            "coverage: %0d path-sensitive hits, %0d path-insensitive hits, %0d replacements, %0d full drops, %0d lost lookups, %0d drains, %0d dual pushes, %0d exact checks",
            cov_sensitive_hit, cov_insensitive_hit, model.replacements, cov_full_drop,
            lost_results, cov_drain, cov_dual_push, exact_checks);
      end
      if (checks == 0) begin
        $display("FAIL no result was checked");
        tests_failed++;
      end

      if (tests_failed == 0 && errors == 0) begin
        $display("PASS tb_bypass_pred: %0d tests, %0d checks", tests_passed, checks);
        return 1'b1;
      end
      $display("FAIL tb_bypass_pred: %0d tests failed, %0d errors", tests_failed, errors);
      return 1'b0;
    endfunction
  endclass

  pred_bench bench;

  string names[] = '{
      "sweep",
      "train",
      "replace",
      "slots",
      "full",
      "flush",
      "squeeze",
      "choice",
      "ports",
      "random"
  };

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    void'($urandom(seed));
    $display("tb_bypass_pred seed %0d test %s", seed, test);

    rst_ni                    = 1'b0;
    core_lsu_rename_valid_rn0 = 1'b0;
    core_lsu_rename_group_rn0 = '0;
    ren_ssn_fire_rn0          = 1'b0;
    cmt_pred_train_c8         = '0;
    cmt_all_flush_c8          = '0;
    csr_all_ctrl              = '0;
    bench                     = new();
    @(negedge clk_i);

    if (test == "all") begin
      foreach (names[i]) bench.run_test(names[i]);
    end else begin
      bench.run_test(test);
    end

    if (bench.report(test == "all" || test == "random")) $finish;
    else $fatal(1);
  end

  // Cycle watchdog
  initial begin
    #(2.5 * 400000);
    $display("FAIL watchdog: simulation did not finish");
    $fatal(1);
  end

endmodule
