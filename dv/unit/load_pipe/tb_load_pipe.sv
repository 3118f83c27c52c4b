// Load pipe unit testbench with a cycle model of the interface specification

// check_eq takes values of any width up to 128 bits, zero-extended
/* verilator lint_off WIDTHEXPAND */

module tb_load_pipe;
  import obl_pkg::*;

  localparam int unsigned ADDRESS_TAGS = PREG_COUNT / 2;
  localparam int unsigned PAGE_SET = 16;
  localparam int unsigned WINDOW_LIMIT = 200;
  localparam int unsigned DRAIN_LIMIT = 4000;

  typedef enum int {
    OP_WAITING,
    OP_IN_FLIGHT,
    OP_DONE,
    OP_DEAD
  } op_state_e;

  // One load or extract op as the scheduler knows it
  typedef struct {
    obl_rob_id_t                 rob_id;
    bit                          is_extract;
    obl_size_e                   size;
    bit                          is_unsigned;
    bit                          is_fp;
    obl_preg_t                   src_tag;
    obl_preg_t                   dest_tag;
    obl_imm_t                    imm;
    bit                          delayed;
    obl_ssn_t                    pred_ssn;
    logic [GRANULE_OFFSET_W-1:0] extract_shift;
    op_state_e                   state;
    longint                      ready_cycle;
  } op_t;

  // Model contents of one stage
  typedef struct {
    bit             valid;
    int             id;
    bit             reentry;
    bit             high;
    bit             split_low;
    obl_vaddr_t     vaddr;
    obl_data_t      source;
    bit             park;
    obl_ssn_t       ref_ssn;
    obl_evt_t       ref_evt;
    bit             fault;
    obl_exc_cause_e cause;
    bit             refetch;
    bit             deferred;
    obl_data_t      result;
  } stage_t;

  typedef struct {
    int         id;
    obl_vaddr_t vaddr;
  } parked_t;

  // Low half of a split load as its LD2 saw it
  typedef struct {
    bit             tlb_miss;
    bit             fault;
    obl_exc_cause_e cause;
    bit             l1_miss;
    obl_data_t      data;
  } low_half_t;

  // What the pipes did with one op, for the directed checks
  typedef struct {
    longint issue_cycle;
    longint done_cycle;
    bit     deferred;
    bit     fault;
    bit     wrote;
    bit     woken;
    int     lookups;
  } seen_t;

  // Profile knobs, percent per cycle or per response
  typedef struct {
    int issue_rate;
    int extract_rate;
    int delayed_rate;
    int tlb_miss_rate;
    int fault_rate;
    int l1_miss_rate;
    int ppn_mismatch_rate;
    int squash_rate;
    int flush_rate;
    int reset_rate;
    int drain_rate;
    int split_rate;
    int page_cross_rate;
  } profile_t;

  logic                               clk;

  // The design resets asynchronously and the checkers sample reset in disable iff
  /* verilator lint_off SYNCASYNCNET */
  logic                               rst_n;
  /* verilator lint_on SYNCASYNCNET */

  obl_issue_t        [LOAD_PIPES-1:0] issue;
  logic              [LOAD_PIPES-1:0] issue_ready;
  obl_wakeup_t       [LOAD_PIPES-1:0] wakeup;
  obl_replay_t       [LOAD_PIPES-1:0] replay;
  obl_complete_t     [LOAD_PIPES-1:0] complete;
  obl_preg_t         [LOAD_PIPES-1:0] read_tag;
  obl_data_t         [LOAD_PIPES-1:0] read_data;
  obl_prf_write_t    [LOAD_PIPES-1:0] prf_write;
  obl_tlb_req_t      [LOAD_PIPES-1:0] tlb_req;
  obl_tlb_resp_t     [LOAD_PIPES-1:0] tlb_resp;
  obl_l1_load_req_t  [LOAD_PIPES-1:0] l1_req;
  obl_l1_load_resp_t [LOAD_PIPES-1:0] l1_resp;
  obl_ssn_t                           drained_ssn;
  obl_evt_t                           event_count;
  obl_squash_t                        squash;
  obl_flush_t                         flush;
  logic              [           1:0] replays;

  obl_load_pipe dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .core_lsu_issue_ld0        (issue),
      .lsu_core_issue_ready_ld0  (issue_ready),
      .lsu_core_wakeup_ld2       (wakeup),
      .lsu_core_replay_ld2       (replay),
      .lsu_core_complete_ld3     (complete),
      .lsu_prf_load_read_tag_ld0 (read_tag),
      .prf_lsu_load_read_data_ld1(read_data),
      .lsu_prf_load_write_ld3    (prf_write),
      .lsu_tlb_load_req_ld1      (tlb_req),
      .tlb_lsu_load_resp_ld2     (tlb_resp),
      .lsu_l1_load_req_ld1       (l1_req),
      .l1_lsu_load_resp_ld2      (l1_resp),
      .sb_drained_ssn            (drained_ssn),
      .svw_event_count           (event_count),
      .core_lsu_squash           (squash),
      .cmt_all_flush_c8          (flush),
      .ld_csr_replays            (replays)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Scheduler and neighbour state
  op_t              ops                     [         $];
  int               active                  [         $];
  obl_data_t        prf                     [PREG_COUNT];
  obl_vpn_t         pages                   [  PAGE_SET];
  obl_rob_id_t      next_rob;
  profile_t         prof;
  string            test_name;
  longint           cycle;
  int               errors;
  bit               draining;
  int               pending_drain;
  bit               in_order;
  obl_flush_t       pending_flush;
  obl_squash_t      pending_squash;
  seen_t            seen                    [int];
  longint           cycles_left;
  event             cycles_done;

  // Model state
  stage_t           ld1                     [LOAD_PIPES];
  stage_t           ld2                     [LOAD_PIPES];
  stage_t           ld3                     [LOAD_PIPES];
  parked_t          dlb                     [         $];
  low_half_t        low_half                [LOAD_PIPES];
  int               pipe_pref;
  bit               enable_q;
  bit               refetch_valid;
  obl_rob_id_t      refetch_rob;
  bit               after_reset;
  obl_ssn_t         drained_prev;
  int               issued_id               [LOAD_PIPES];

  // Outputs of the previous cycle that the neighbours answer
  obl_preg_t        read_tag_prev           [LOAD_PIPES];
  bit               read_valid_prev         [LOAD_PIPES];
  obl_tlb_req_t     tlb_req_prev            [LOAD_PIPES];
  obl_l1_load_req_t l1_req_prev             [LOAD_PIPES];

  // Scenario counters, each must be reached by the profile that targets it
  int               count_complete;
  int               count_hit;
  int               count_extract;
  int               count_fault             [         3];
  int               count_replay            [         4];
  int               count_park;
  int               count_reentry;
  int               count_kill_same_cycle;
  int               count_issue_killed;
  int               count_flush;
  int               count_reset;
  int               count_first_issue;
  int               count_size              [         4];
  int               count_fp_box;
  int               count_signed_neg;
  int               count_dlb_full_cycles;
  int               count_split_hit;
  int               count_split_page;
  int               count_split_page_hit;
  int               count_split_fault_low;
  int               count_split_fault_high;
  int               count_split_replay;
  int               count_split_park;
  int               count_split_reentry;
  int               count_split_ready_low;
  int               count_reentry_redirect;
  int               count_reentry_blocked;
  int               count_push_out;
  int               count_two_park_last;
  int               count_park_drained;
  int               count_squash_partial;
  int               count_flush_parked;
  int               count_oldest_wait;
  int               count_fault_deferred    [         2];
  int               count_refetch_issue;
  int               count_refetch_done;
  int               count_refetch_split;
  int               count_refetch_delayed;
  int               count_refetch_killed;
  int               count_refetch_extract;
  int               count_refetch_unrelated;
  int               count_refetch_cleared;
  int               count_directed_checks;

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  function automatic bit killed(obl_rob_id_t rob_id);
    return flush.valid || (squash.valid && obl_rob_older(squash.rob_id, rob_id));
  endfunction

  function automatic obl_rob_id_t rob_distance(obl_rob_id_t older, obl_rob_id_t younger);
    return younger - older;
  endfunction

  // Expected register value of a load or extract
  // raw holds the high granule above the low one
  function automatic obl_data_t expect_value(logic [2*XLEN-1:0] raw, int shift, obl_size_e size,
                                             bit is_unsigned, bit is_fp);
    int        bytes;
    obl_data_t value;
    obl_data_t mask;
    bit        sign;
    bytes = 1 << int'(size);
    value = XLEN'(raw >> (8 * shift));
    if (bytes == 8) return value;
    mask  = (64'd1 << (8 * bytes)) - 64'd1;
    value = value & mask;
    sign  = value[8*bytes-1];
    if (is_fp || (!is_unsigned && sign)) value = value | ~mask;
    return value;
  endfunction

  function automatic obl_ppn_t page_frame(obl_vpn_t vpn);
    return obl_ppn_t'(vpn * 64'h9E37_79B9) ^ obl_ppn_t'(vpn >> 7);
  endfunction

  function automatic stage_t empty_stage(int id);
    stage_t s;
    s.valid     = 1'b1;
    s.id        = id;
    s.reentry   = 1'b0;
    s.high      = 1'b0;
    s.split_low = 1'b0;
    s.vaddr     = '0;
    s.source    = '0;
    s.park      = 1'b0;
    s.ref_ssn   = '0;
    s.ref_evt   = '0;
    s.fault     = 1'b0;
    s.cause     = OBL_EXC_LOAD_MISALIGNED;
    s.refetch   = 1'b0;
    s.deferred  = 1'b0;
    s.result    = '0;
    return s;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic check_eq(string what, logic [127:0] got, logic [127:0] want);
    if (got !== want) fail($sformatf("%s got %0h want %0h", what, got, want));
  endtask

  // Profiles
  task automatic set_profile(string name);
    prof = '{
        issue_rate: 70,
        extract_rate: 15,
        delayed_rate: 0,
        tlb_miss_rate: 5,
        fault_rate: 2,
        l1_miss_rate: 10,
        ppn_mismatch_rate: 2,
        squash_rate: 0,
        flush_rate: 0,
        reset_rate: 0,
        drain_rate: 60,
        split_rate: 5,
        page_cross_rate: 20
    };
    case (name)
      "basic": begin
        prof.tlb_miss_rate     = 0;
        prof.fault_rate        = 0;
        prof.l1_miss_rate      = 0;
        prof.ppn_mismatch_rate = 0;
        prof.issue_rate        = 95;
      end
      "replay": begin
        prof.tlb_miss_rate     = 20;
        prof.fault_rate        = 10;
        prof.l1_miss_rate      = 25;
        prof.ppn_mismatch_rate = 10;
      end
      "squash": begin
        prof.squash_rate  = 8;
        prof.flush_rate   = 2;
        prof.delayed_rate = 20;
      end
      "delayed": begin
        prof.delayed_rate = 60;
        prof.drain_rate   = 15;
        prof.split_rate   = 10;
      end
      "split": begin
        prof.split_rate        = 40;
        prof.page_cross_rate   = 30;
        prof.delayed_rate      = 20;
        prof.tlb_miss_rate     = 8;
        prof.fault_rate        = 4;
        prof.drain_rate        = 30;
        prof.ppn_mismatch_rate = 3;
      end
      "starve": begin
        prof.issue_rate        = 0;
        prof.drain_rate        = 0;
        prof.tlb_miss_rate     = 0;
        prof.fault_rate        = 0;
        prof.l1_miss_rate      = 0;
        prof.ppn_mismatch_rate = 0;
      end
      "reset": begin
        prof.reset_rate   = 1;
        prof.delayed_rate = 20;
        prof.squash_rate  = 3;
      end
      "directed": begin
        prof.issue_rate        = 0;
        prof.tlb_miss_rate     = 0;
        prof.fault_rate        = 0;
        prof.l1_miss_rate      = 0;
        prof.ppn_mismatch_rate = 0;
      end
      "mixed": begin
        prof.delayed_rate = 25;
        prof.squash_rate  = 3;
        prof.flush_rate   = 1;
        prof.reset_rate   = 0;
      end
      "fault": begin
        prof.fault_rate      = 25;
        prof.split_rate      = 30;
        prof.page_cross_rate = 30;
        prof.delayed_rate    = 20;
      end
      "refetch": begin
        prof.flush_rate   = 4;
        prof.squash_rate  = 3;
        prof.delayed_rate = 30;
        prof.split_rate   = 20;
        prof.drain_rate   = 40;
      end
      default: begin
        $display("ERROR unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Live window of the scheduler, oldest op that can still reach the pipes
  function automatic obl_rob_id_t oldest_live();
    obl_rob_id_t oldest;
    oldest = next_rob;
    foreach (active[i]) begin
      if (obl_rob_older(ops[active[i]].rob_id, oldest)) oldest = ops[active[i]].rob_id;
    end
    return oldest;
  endfunction

  task automatic new_op();
    op_t op;
    op.rob_id = next_rob;
    op.is_extract = chance(prof.extract_rate);
    op.size = obl_size_e'($urandom_range(3));
    op.is_unsigned = op.size != OBL_SIZE_D && chance(50);
    op.is_fp = !op.is_unsigned && (op.size == OBL_SIZE_W || op.size == OBL_SIZE_D) && chance(20);
    op.src_tag = op.is_extract ? obl_preg_t'($urandom_range(PREG_COUNT - 1, ADDRESS_TAGS)) :
        obl_preg_t'($urandom_range(ADDRESS_TAGS - 1));
    op.dest_tag = obl_preg_t'($urandom_range(PREG_COUNT - 1));
    op.imm = obl_imm_t'($urandom);
    if (chance(60)) op.imm[GRANULE_OFFSET_W-1:0] = '0;
    if (!op.is_extract && chance(prof.split_rate)) begin
      obl_data_t base;
      int        offset;
      if (op.size == OBL_SIZE_B) op.size = obl_size_e'($urandom_range(3, 1));
      if (op.is_unsigned && op.size == OBL_SIZE_D) op.is_unsigned = 1'b0;
      base   = prf[op.src_tag];
      offset = $urandom_range(7, 9 - (1 << int'(op.size)));
      if (chance(prof.page_cross_rate)) begin
        op.imm = obl_imm_t'(12'hFF8 + 12'(offset) - base[IMM_W-1:0]);
      end else begin
        op.imm[GRANULE_OFFSET_W-1:0] = 3'(offset) - base[GRANULE_OFFSET_W-1:0];
      end
    end
    op.delayed       = !op.is_extract && chance(prof.delayed_rate);
    op.pred_ssn      = drained_ssn + obl_ssn_t'($urandom_range(24)) - obl_ssn_t'(4);
    op.extract_shift = 3'($urandom_range(8 - (1 << int'(op.size))));
    op.state         = OP_WAITING;
    op.ready_cycle   = cycle;
    active.push_back(ops.size());
    ops.push_back(op);
    next_rob++;
  endtask

  // Pick one waiting op per pipe
  task automatic schedule();
    int candidates[$];
    int pick;
    issue = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      issued_id[p] = -1;
      if (!draining && int'(rob_distance(
              oldest_live(), next_rob
          )) < WINDOW_LIMIT && chance(
              prof.issue_rate
          )) begin
        if (chance(30)) next_rob++;
        new_op();
      end
      candidates = {};
      foreach (active[i]) begin
        if (ops[active[i]].state == OP_WAITING && ops[active[i]].ready_cycle <= cycle
            && !(p == 1 && issued_id[0] == active[i])) begin
          candidates.push_back(active[i]);
        end
      end
      if (candidates.size() == 0) continue;
      pick = candidates[$urandom_range(candidates.size()-1)];
      if ((active.size() > 48 && chance(50)) || in_order) pick = candidates[0];
      issued_id[p]              = pick;
      issue[p].valid            = 1'b1;
      issue[p].rob_id           = ops[pick].rob_id;
      issue[p].is_extract       = ops[pick].is_extract;
      issue[p].attr             = '0;
      issue[p].attr.kind        = OBL_KIND_LOAD;
      issue[p].attr.size        = ops[pick].size;
      issue[p].attr.is_unsigned = ops[pick].is_unsigned;
      issue[p].attr.is_fp       = ops[pick].is_fp;
      issue[p].imm              = ops[pick].imm;
      issue[p].src_tag          = ops[pick].src_tag;
      issue[p].dest_tag         = ops[pick].dest_tag;
      issue[p].delayed          = ops[pick].delayed;
      issue[p].pred_ssn         = ops[pick].pred_ssn;
      issue[p].extract_shift    = ops[pick].extract_shift;
    end
  endtask

  // Neighbour answers to the previous cycle
  task automatic drive_neighbours();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      read_data[p] = read_valid_prev[p] ? prf[read_tag_prev[p]] : {$urandom, $urandom};

      tlb_resp[p]  = '0;
      if (tlb_req_prev[p].valid) begin
        tlb_resp[p].valid = 1'b1;
        tlb_resp[p].hit   = draining || !chance(prof.tlb_miss_rate);
        tlb_resp[p].ppn   = page_frame(tlb_req_prev[p].vpn);
        if (tlb_resp[p].hit && !draining && chance(prof.fault_rate)) begin
          tlb_resp[p].page_fault   = chance(50);
          tlb_resp[p].access_fault = !tlb_resp[p].page_fault || chance(30);
        end
        if (!tlb_resp[p].hit) tlb_resp[p].ppn = obl_ppn_t'({$urandom, $urandom});
      end

      l1_resp[p]      = '0;
      l1_resp[p].data = {$urandom, $urandom};
      if (l1_req_prev[p].valid) begin
        l1_resp[p].valid = 1'b1;
        l1_resp[p].hit   = draining || !chance(prof.l1_miss_rate);
        l1_resp[p].ppn   = page_frame(l1_req_prev[p].vaddr[VA_W-1:PAGE_OFFSET_W]);
        if (!draining && chance(prof.ppn_mismatch_rate)) l1_resp[p].ppn[0] = ~l1_resp[p].ppn[0];
      end
    end
  endtask

  task automatic kill_scheduler_ops(bit all, obl_rob_id_t point);
    foreach (active[i]) begin
      if (all || obl_rob_older(point, ops[active[i]].rob_id)) ops[active[i]].state = OP_DEAD;
    end
  endtask

  task automatic clear_model();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      ld1[p].valid = 1'b0;
      ld2[p].valid = 1'b0;
      ld3[p].valid = 1'b0;
      read_valid_prev[p] = 1'b0;
      tlb_req_prev[p] = '0;
      l1_req_prev[p] = '0;
    end
    dlb           = {};
    pipe_pref     = 0;
    enable_q      = 1'b0;
    after_reset   = 1'b1;
    refetch_valid = 1'b0;
  endtask

  // Split rule of the specification, on the low address bits
  function automatic bit crosses(logic [GRANULE_OFFSET_W-1:0] offset, obl_size_e size);
    return int'(offset) + (1 << int'(size)) > GRANULE_BYTES;
  endfunction

  function automatic obl_ssn_t older_ssn(obl_ssn_t a, obl_ssn_t b);
    return obl_ssn_newer(a, b) ? b : a;
  endfunction

  function automatic obl_vaddr_t address_of(stage_t s, obl_data_t base);
    op_t op;
    op = ops[s.id];
    if (s.reentry) return s.vaddr;
    return base + {{(XLEN - IMM_W) {op.imm[IMM_W-1]}}, op.imm};
  endfunction

  // One cycle of the model: compare every output, then advance
  task automatic model_cycle();
    stage_t            next1             [LOAD_PIPES];
    stage_t            next2             [LOAD_PIPES];
    stage_t            next3             [LOAD_PIPES];
    bit                busy              [LOAD_PIPES];
    bit                want_ready        [LOAD_PIPES];
    bit                want_wake         [LOAD_PIPES];
    bit                want_replay       [LOAD_PIPES];
    obl_replay_cause_e want_cause        [LOAD_PIPES];
    obl_rob_id_t       want_rob          [LOAD_PIPES];
    bit                park_req          [LOAD_PIPES];
    bit                granted           [LOAD_PIPES];
    bit                can_push          [LOAD_PIPES];
    parked_t           kept              [         $];
    int                pick;
    int                victim;
    int                push_pipe;
    int                reentry_pipe;
    int                free_count;
    int                expected_replays;
    int                killed_parked;
    bit                refetch_completed;

    if (!rst_n) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        check_eq($sformatf("ready[%0d] in reset", p), issue_ready[p], 0);
        check_eq("wakeup in reset", wakeup[p].valid, 0);
        check_eq("replay in reset", replay[p].valid, 0);
        check_eq("complete in reset", complete[p].valid, 0);
        check_eq("prf write in reset", prf_write[p].valid, 0);
        check_eq("tlb req in reset", tlb_req[p].valid, 0);
        check_eq("l1 req in reset", l1_req[p].valid, 0);
      end
      clear_model();
      return;
    end

    // A pipe whose LD1 holds the low half of a split load needs LD1 next cycle
    for (int p = 0; p < LOAD_PIPES; p++) begin
      obl_vaddr_t address;
      busy[p] = 1'b0;
      if (ld1[p].valid && !ld1[p].high && !ops[ld1[p].id].is_extract) begin
        address = address_of(ld1[p], read_data[p]);
        busy[p] = crosses(address[GRANULE_OFFSET_W-1:0], ops[ld1[p].id].size);
      end
    end

    // Re-entry pick: oldest parked load whose store had drained last cycle
    pick = -1;
    foreach (dlb[i]) begin
      if (!obl_ssn_newer(
              ops[dlb[i].id].pred_ssn, drained_prev
          ) && (pick < 0 || obl_rob_older(
              ops[dlb[i].id].rob_id, ops[dlb[pick].id].rob_id
          ))) begin
        pick = i;
      end
    end
    reentry_pipe = -1;
    if (enable_q && pick >= 0) begin
      if (!busy[pipe_pref]) reentry_pipe = pipe_pref;
      else if (!busy[1-pipe_pref]) reentry_pipe = 1 - pipe_pref;
      if (busy[pipe_pref]) count_reentry_redirect++;
      if (reentry_pipe < 0) count_reentry_blocked++;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      want_ready[p] = enable_q && p != reentry_pipe && !busy[p];
      check_eq($sformatf("ready[%0d]", p), issue_ready[p], want_ready[p]);
      if (busy[p]) count_split_ready_low++;
    end
    if (reentry_pipe >= 0) pipe_pref = 1 - reentry_pipe;
    if (dlb.size() == DLB_ENTRIES) count_dlb_full_cycles++;

    // LD0
    if (enable_q && after_reset) begin
      if (count_reset > 0 && ((issue[0].valid && issue_ready[0]) || (issue[1].valid && issue_ready[1])))
        count_first_issue++;
      after_reset = 1'b0;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      next1[p].valid = 1'b0;
      if (issue[p].valid) check_eq($sformatf("read tag[%0d]", p), read_tag[p], issue[p].src_tag);
      if (issue[p].valid && issue_ready[p]) begin
        if (killed(issue[p].rob_id)) begin
          count_issue_killed++;
        end else begin
          next1[p] = empty_stage(issued_id[p]);
          next1[p].refetch = refetch_valid && issue[p].rob_id == refetch_rob
              && !issue[p].is_extract;
          if (next1[p].refetch) count_refetch_issue++;
          else if (refetch_valid && !issue[p].is_extract) count_refetch_unrelated++;
          else if (refetch_valid && issue[p].rob_id == refetch_rob) count_refetch_extract++;
        end
        ops[issued_id[p]].state = OP_IN_FLIGHT;
        seen[issued_id[p]] = '{
            issue_cycle: cycle,
            done_cycle: -1,
            deferred: 0,
            fault: 0,
            wrote: 0,
            woken: 0,
            lookups: 0
        };
      end else if (p == reentry_pipe) begin
        if (!killed(ops[dlb[pick].id].rob_id)) begin
          next1[p]         = empty_stage(dlb[pick].id);
          next1[p].reentry = 1'b1;
          next1[p].vaddr   = dlb[pick].vaddr;
          count_reentry++;
          if (crosses(dlb[pick].vaddr[GRANULE_OFFSET_W-1:0], ops[dlb[pick].id].size))
            count_split_reentry++;
        end
      end
    end

    // LD1. The high half of a split load reads the granule after its address.
    for (int p = 0; p < LOAD_PIPES; p++) begin
      bit         want_access;
      obl_vaddr_t request;
      next2[p].valid = 1'b0;
      want_access = 1'b0;
      if (ld1[p].valid) begin
        stage_t s;
        op_t    op;
        s  = ld1[p];
        op = ops[s.id];
        if (s.high) begin
          request = {s.vaddr[VA_W-1:GRANULE_OFFSET_W] + 1'b1, GRANULE_OFFSET_W'(0)};
        end else begin
          s.vaddr  = address_of(s, read_data[p]);
          s.source = read_data[p];
          request  = s.vaddr;
        end
        s.park = !s.high && op.delayed && !s.reentry && !s.refetch &&
            obl_ssn_newer(op.pred_ssn, drained_ssn);
        if (killed(op.rob_id)) begin
          count_kill_same_cycle++;
          if (s.refetch) count_refetch_killed++;
        end else begin
          want_access = !op.is_extract && !s.park && !s.refetch;
          if (s.refetch && !s.high && op.delayed && obl_ssn_newer(op.pred_ssn, drained_ssn))
            count_refetch_delayed++;
          if (s.high) begin
            s.ref_ssn = older_ssn(s.ref_ssn, drained_ssn);
            s.ref_evt = older_ssn(s.ref_evt, event_count);
          end else begin
            s.ref_ssn = drained_ssn;
            s.ref_evt = event_count;
          end
          s.split_low = !s.high && !op.is_extract && !s.park &&
              crosses(s.vaddr[GRANULE_OFFSET_W-1:0], op.size);
          if (s.split_low && s.refetch) count_refetch_split++;
          next2[p] = s;
          if (want_access) begin
            check_eq("tlb vpn", tlb_req[p].vpn, request[VA_W-1:PAGE_OFFSET_W]);
            check_eq("tlb is_store", tlb_req[p].is_store, 0);
            check_eq("l1 vaddr", l1_req[p].vaddr, request);
          end
          if (s.split_low) begin
            if (next1[p].valid) fail($sformatf("pipe %0d took an op into the high half's LD1", p));
            next1[p]           = s;
            next1[p].high      = 1'b1;
            next1[p].split_low = 1'b0;
            if (s.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] == '1) count_split_page++;
          end
        end
      end
      if (ld1[p].valid && tlb_req[p].valid) seen[ld1[p].id].lookups++;
      check_eq($sformatf("tlb req valid[%0d]", p), tlb_req[p].valid, want_access);
      check_eq($sformatf("l1 req valid[%0d]", p), l1_req[p].valid, want_access);
    end

    // LD2 of each pipe
    for (int p = 0; p < LOAD_PIPES; p++) begin
      want_wake[p]   = 1'b0;
      want_replay[p] = 1'b0;
      want_cause[p]  = OBL_REPLAY_L1_MISS;
      want_rob[p]    = '0;
      park_req[p]    = 1'b0;
      next3[p].valid = 1'b0;
      if (ld2[p].valid) begin
        stage_t         s;
        op_t            op;
        int             offset;
        bit             tlb_miss;
        bit             tlb_fault;
        obl_exc_cause_e tlb_cause;
        bit             l1_miss;
        s           = ld2[p];
        op          = ops[s.id];
        want_rob[p] = op.rob_id;
        offset      = int'(s.vaddr[GRANULE_OFFSET_W-1:0]);
        s.fault     = 1'b0;
        tlb_miss    = !(tlb_resp[p].valid && tlb_resp[p].hit);
        tlb_fault   = tlb_resp[p].page_fault || tlb_resp[p].access_fault;
        tlb_cause   = tlb_resp[p].page_fault ? OBL_EXC_LOAD_PAGE : OBL_EXC_LOAD_ACCESS;
        l1_miss     = !(l1_resp[p].valid && l1_resp[p].hit) || l1_resp[p].ppn != tlb_resp[p].ppn;
        if (killed(op.rob_id)) begin
          count_kill_same_cycle++;
          if (s.refetch) count_refetch_killed++;
          s.valid = 1'b0;
        end else if (op.is_extract) begin
          want_wake[p] = 1'b1;
          s.result = expect_value({64'd0, s.source}, int'(op.extract_shift), op.size,
                                  op.is_unsigned, op.is_fp);
          count_extract++;
        end else if (s.park) begin
          park_req[p] = 1'b1;
          s.valid     = 1'b0;
        end else if (s.split_low) begin
          low_half[p] = '{
              tlb_miss: tlb_miss,
              fault: tlb_fault,
              cause: tlb_cause,
              l1_miss: l1_miss,
              data: l1_resp[p].data
          };
          s.valid = 1'b0;
        end else if (s.refetch) begin
          s.deferred = 1'b1;
        end else if (s.high && low_half[p].tlb_miss) begin
          want_replay[p] = 1'b1;
          want_cause[p]  = OBL_REPLAY_TLB_MISS;
          count_split_replay++;
        end else if (s.high && low_half[p].fault) begin
          s.fault = 1'b1;
          s.cause = low_half[p].cause;
          count_split_fault_low++;
        end else if (tlb_miss) begin
          want_replay[p] = 1'b1;
          want_cause[p]  = OBL_REPLAY_TLB_MISS;
          if (s.high) count_split_replay++;
        end else if (tlb_fault) begin
          s.fault = 1'b1;
          s.cause = tlb_cause;
          if (s.high) count_split_fault_high++;
          else count_fault[tlb_resp[p].page_fault?1 : 2]++;
        end else if (l1_miss || (s.high && low_half[p].l1_miss)) begin
          want_replay[p] = 1'b1;
          want_cause[p]  = OBL_REPLAY_L1_MISS;
          if (s.high) count_split_replay++;
        end else begin
          want_wake[p] = 1'b1;
          if (s.high) begin
            s.result = expect_value({l1_resp[p].data, low_half[p].data}, offset, op.size,
                                    op.is_unsigned, op.is_fp);
            count_split_hit++;
            if (s.vaddr[PAGE_OFFSET_W-1:GRANULE_OFFSET_W] == '1) count_split_page_hit++;
          end else begin
            s.result =
                expect_value({64'd0, l1_resp[p].data}, offset, op.size, op.is_unsigned, op.is_fp);
          end
          count_hit++;
          count_size[op.size]++;
          if (op.is_fp && op.size == OBL_SIZE_W) count_fp_box++;
          if (!op.is_unsigned && !op.is_fp && s.result[XLEN-1] && op.size != OBL_SIZE_D)
            count_signed_neg++;
        end
        if (s.fault) s.deferred = 1'b1;
        if (s.valid && (want_wake[p] || s.deferred)) next3[p] = s;
        if (want_replay[p]) begin
          count_replay[want_cause[p]]++;
          ops[s.id].state       = OP_WAITING;
          ops[s.id].ready_cycle = cycle + longint'($urandom_range(12, 1));
        end
      end
    end

    // Parking: free entries first, pipe 0 first, then one push-out of the
    // youngest entry other than the pick, by the older parking load
    free_count = DLB_ENTRIES - dlb.size();
    if (park_req[0] && park_req[1] && free_count == 1) count_two_park_last++;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      granted[p] = park_req[p] && free_count > 0;
      if (granted[p]) free_count--;
    end
    victim = -1;
    foreach (dlb[i]) begin
      if (i != pick && (victim < 0 || obl_rob_older(
              ops[dlb[victim].id].rob_id, ops[dlb[i].id].rob_id
          ))) begin
        victim = i;
      end
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      can_push[p] = park_req[p] && !granted[p] && victim >= 0 &&
          obl_rob_older(ops[ld2[p].id].rob_id, ops[dlb[victim].id].rob_id);
    end
    push_pipe = -1;
    if (can_push[0] && can_push[1]) begin
      push_pipe = obl_rob_older(ops[ld2[0].id].rob_id, ops[ld2[1].id].rob_id) ? 0 : 1;
    end else if (can_push[0]) begin
      push_pipe = 0;
    end else if (can_push[1]) begin
      push_pipe = 1;
    end
    if (push_pipe >= 0) granted[push_pipe] = 1'b1;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (park_req[p] && granted[p]) begin
        count_park++;
        if (!obl_ssn_newer(ops[ld2[p].id].pred_ssn, drained_ssn)) count_park_drained++;
        if (crosses(ld2[p].vaddr[GRANULE_OFFSET_W-1:0], ops[ld2[p].id].size)) count_split_park++;
      end else if (park_req[p]) begin
        want_replay[p] = 1'b1;
        want_cause[p]  = OBL_REPLAY_DLB_FULL;
        count_replay[OBL_REPLAY_DLB_FULL]++;
        ops[ld2[p].id].state       = OP_WAITING;
        ops[ld2[p].id].ready_cycle = cycle + longint'($urandom_range(12, 1));
      end
    end
    if (push_pipe >= 0 && !killed(ops[dlb[victim].id].rob_id)) begin
      want_replay[push_pipe] = 1'b1;
      want_cause[push_pipe]  = OBL_REPLAY_DLB_FULL;
      want_rob[push_pipe]    = ops[dlb[victim].id].rob_id;
      count_push_out++;
      ops[dlb[victim].id].state       = OP_WAITING;
      ops[dlb[victim].id].ready_cycle = cycle + longint'($urandom_range(12, 1));
    end

    expected_replays = 0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (ld2[p].valid && wakeup[p].valid) seen[ld2[p].id].woken = 1'b1;
      check_eq($sformatf("wakeup valid[%0d]", p), wakeup[p].valid, want_wake[p]);
      if (want_wake[p]) check_eq("wakeup tag", wakeup[p].tag, ops[ld2[p].id].dest_tag);
      check_eq($sformatf("replay valid[%0d]", p), replay[p].valid, want_replay[p]);
      if (want_replay[p]) begin
        check_eq($sformatf("replay rob_id[%0d]", p), replay[p].rob_id, want_rob[p]);
        check_eq($sformatf("replay cause[%0d]", p), replay[p].cause, want_cause[p]);
        expected_replays++;
      end
    end
    check_eq("replay count", replays, expected_replays);

    // LD3
    refetch_completed = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      bit want_complete;
      bit want_write;
      want_complete = 1'b0;
      want_write    = 1'b0;
      if (ld3[p].valid) begin
        op_t op;
        op = ops[ld3[p].id];
        if (killed(op.rob_id)) begin
          count_kill_same_cycle++;
          if (ld3[p].refetch) count_refetch_killed++;
        end else begin
          want_complete = 1'b1;
          want_write    = !ld3[p].deferred;
          check_eq("complete rob_id", complete[p].rob_id, op.rob_id);
          check_eq("complete fault", complete[p].fault, ld3[p].fault);
          check_eq($sformatf("complete deferred rob %0h", op.rob_id), complete[p].deferred,
                   ld3[p].deferred);
          if (ld3[p].fault) check_eq("complete cause", complete[p].cause, ld3[p].cause);
          if (!ld3[p].deferred) begin
            check_eq("complete ref_ssn", complete[p].ref_ssn, ld3[p].ref_ssn);
            check_eq("complete ref_evt", complete[p].ref_evt, ld3[p].ref_evt);
          end
          if (ld3[p].fault && complete[p].deferred)
            count_fault_deferred[ld3[p].cause==OBL_EXC_LOAD_PAGE]++;
          if (ld3[p].refetch && complete[p].deferred) count_refetch_done++;
          if (refetch_valid && op.rob_id == refetch_rob) refetch_completed = 1'b1;
          seen[ld3[p].id].done_cycle = cycle;
          seen[ld3[p].id].deferred   = complete[p].deferred;
          seen[ld3[p].id].fault      = complete[p].fault;
          seen[ld3[p].id].wrote      = prf_write[p].valid;
          if (want_write) begin
            check_eq("write tag", prf_write[p].tag, op.dest_tag);
            check_eq($sformatf("write data rob %0h size %0d", op.rob_id, op.size),
                     prf_write[p].data, ld3[p].result);
          end
          ops[ld3[p].id].state = OP_DONE;
          count_complete++;
        end
      end
      check_eq($sformatf("complete valid[%0d]", p), complete[p].valid, want_complete);
      check_eq($sformatf("write valid[%0d]", p), prf_write[p].valid, want_write);
    end

    // Buffer update: the departing, pushed-out and killed entries go, parks arrive
    killed_parked = 0;
    foreach (dlb[i]) begin
      if (killed(ops[dlb[i].id].rob_id)) killed_parked++;
      else if (!(i == pick && reentry_pipe >= 0) && !(i == victim && push_pipe >= 0))
        kept.push_back(dlb[i]);
    end
    if (squash.valid && killed_parked > 0 && killed_parked < dlb.size()) count_squash_partial++;
    if (flush.valid && dlb.size() > 0) count_flush_parked++;
    dlb = kept;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (park_req[p] && granted[p]) dlb.push_back('{id: ld2[p].id, vaddr: ld2[p].vaddr});
    end
    if (dlb.size() > DLB_ENTRIES) fail("model buffer overflow");

    for (int p = 0; p < LOAD_PIPES; p++) begin
      ld1[p]             = next1[p];
      ld2[p]             = next2[p];
      ld3[p]             = next3[p];
      read_tag_prev[p]   = read_tag[p];
      read_valid_prev[p] = issue[p].valid;
      tlb_req_prev[p]    = tlb_req[p];
      l1_req_prev[p]     = l1_req[p];
    end
    drained_prev = drained_ssn;
    enable_q     = 1'b1;

    // Refetch id for the next cycle
    if (flush.valid) begin
      if (refetch_valid && !(flush.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC}))
        count_refetch_cleared++;
      refetch_valid = flush.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC};
      refetch_rob   = flush.rob_id;
    end else if (refetch_completed) begin
      refetch_valid = 1'b0;
    end

    if (flush.valid) begin
      kill_scheduler_ops(1'b1, '0);
      next_rob = flush.rob_id;
      count_flush++;
    end else if (squash.valid) begin
      kill_scheduler_ops(1'b0, squash.rob_id);
      next_rob = squash.rob_id + 1'b1;
    end
    for (int i = active.size() - 1; i >= 0; i--) begin
      if (ops[active[i]].state == OP_DONE || ops[active[i]].state == OP_DEAD) active.delete(i);
    end
  endtask

  // Squash, flush and ordering references for this cycle
  task automatic drive_control();
    obl_rob_id_t oldest;
    squash         = pending_squash;
    flush          = pending_flush;
    pending_squash = '0;
    pending_flush  = '0;
    if (draining || squash.valid || flush.valid) return;
    oldest = oldest_live();
    if (chance(prof.flush_rate)) begin
      flush.valid  = 1'b1;
      flush.cause  = obl_flush_cause_e'($urandom_range(OBL_FLUSH_TLB_MISS));
      flush.rob_id = oldest - 1'b1;
    end else if (chance(prof.squash_rate) && oldest != next_rob) begin
      squash.valid   = 1'b1;
      squash.rob_id  = oldest + obl_rob_id_t'($urandom_range(int'(rob_distance(oldest, next_rob))));
      squash.rob_id  = squash.rob_id - 1'b1;
      squash.ckpt_id = obl_ckpt_t'($urandom);
    end
  endtask

  // A directed drain is applied where the random ones are, after the clock edge
  task automatic advance_references();
    drained_ssn   = drained_ssn + obl_ssn_t'(pending_drain);
    pending_drain = 0;
    if (chance(draining ? 100 : prof.drain_rate)) begin
      drained_ssn = drained_ssn + obl_ssn_t'($urandom_range(2, 1));
    end
    if (chance(20)) event_count = event_count + 1'b1;
  endtask

  function automatic int live_ops();
    int n;
    n = 0;
    foreach (active[i])
    if (ops[active[i]].state == OP_WAITING || ops[active[i]].state == OP_IN_FLIGHT) n++;
    return n;
  endfunction

  // Directed: park a full buffer in scrambled age order and watch the order
  // in which the loads come back
  task automatic directed_buffer_order();
    obl_rob_id_t base_rob;
    int          order    [DLB_ENTRIES + 1];
    base_rob = next_rob;
    for (int i = 0; i <= DLB_ENTRIES; i++) order[i] = i;
    order.shuffle();
    for (int i = 0; i <= DLB_ENTRIES; i++) begin
      op_t op;
      op = '{
          rob_id: base_rob + obl_rob_id_t'(order[i]),
          is_extract: 0,
          size: OBL_SIZE_D,
          is_unsigned: 0,
          is_fp: 0,
          src_tag: obl_preg_t'(i),
          dest_tag: obl_preg_t'(i + 1),
          imm: '0,
          delayed: 1,
          pred_ssn: drained_ssn + 16'd40,
          extract_shift: '0,
          state: OP_WAITING,
          ready_cycle: cycle + 2 * i
      };
      active.push_back(ops.size());
      ops.push_back(op);
    end
    next_rob = base_rob + obl_rob_id_t'(DLB_ENTRIES + 1);
  endtask

  function automatic op_t delayed_op(obl_rob_id_t rob_id, obl_ssn_t pred_ssn, int tag);
    return
    '{
        rob_id: rob_id,
        is_extract: 0,
        size: OBL_SIZE_D,
        is_unsigned: 0,
        is_fp: 0,
        src_tag: obl_preg_t'(tag),
        dest_tag: obl_preg_t'(tag + 1),
        imm: '0,
        delayed: 1,
        pred_ssn: pred_ssn,
        extract_shift: '0,
        state: OP_WAITING,
        ready_cycle: cycle
    }
    ;
  endfunction

  // Directed: eight younger loads fill the buffer behind stores that cannot
  // drain before the oldest load commits. The oldest load then arrives,
  // delayed on a store that drains two cycles later, and must complete.
  task automatic directed_starve();
    obl_rob_id_t base_rob;
    int          oldest;
    longint      start;
    base_rob = next_rob;
    for (int i = 1; i <= DLB_ENTRIES; i++) begin
      active.push_back(ops.size());
      ops.push_back(delayed_op(base_rob + obl_rob_id_t'(i), drained_ssn + 16'd1000, 2 * i));
    end
    next_rob = base_rob + obl_rob_id_t'(DLB_ENTRIES + 1);
    run_cycles(40);
    if (dlb.size() != DLB_ENTRIES)
      fail($sformatf("%0d loads parked, want a full buffer", dlb.size()));

    oldest = ops.size();
    active.push_back(oldest);
    ops.push_back(delayed_op(base_rob, drained_ssn + 16'd2, 40));
    run_cycles(20);
    pending_drain = 2;
    start = cycle;
    while (ops[oldest].state != OP_DONE && cycle - start < 200) run_cycles(1);
    count_oldest_wait = int'(cycle - start);
    if (ops[oldest].state != OP_DONE) fail("the oldest load never completed");

    // Ready in the next cycle, one cycle lost at most to a split in the
    // receiving pipe, one more for its own high half, then LD1 to LD3
    if (count_oldest_wait > 7)
      fail($sformatf("the oldest load took %0d cycles", count_oldest_wait));
  endtask

  // Hand-worked values guard the model itself
  task automatic check_model();
    check_eq("model lb", expect_value(64'h80_00000000000000, 7, OBL_SIZE_B, 0, 0),
             64'hFFFF_FFFF_FFFF_FF80);
    check_eq("model lbu", expect_value(64'h80_00000000000000, 7, OBL_SIZE_B, 1, 0), 64'h80);
    check_eq("model lh", expect_value(64'h8001_0000_0000_0000, 6, OBL_SIZE_H, 0, 0),
             64'hFFFF_FFFF_FFFF_8001);
    check_eq("model lwu", expect_value(64'h0000_0000_8000_0000, 0, OBL_SIZE_W, 1, 0),
             64'h8000_0000);
    check_eq("model lw", expect_value(64'h1234_5678_8000_0000, 0, OBL_SIZE_W, 0, 0),
             64'hFFFF_FFFF_8000_0000);
    check_eq("model flw", expect_value(64'h3F80_0000_0000_0000, 4, OBL_SIZE_W, 0, 1),
             64'hFFFF_FFFF_3F80_0000);
    check_eq("model ld", expect_value(64'h0123_4567_89AB_CDEF, 0, OBL_SIZE_D, 0, 0),
             64'h0123_4567_89AB_CDEF);
    check_eq("model extract", expect_value(64'h0000_00FF_0000_0000, 4, OBL_SIZE_B, 1, 0), 64'hFF);
    check_eq("model split lw", expect_value(
             {64'h0000_0000_0000_DDCC, 64'hBBAA_0000_0000_0000}, 6, OBL_SIZE_W, 0, 0),
             64'hFFFF_FFFF_DDCC_BBAA);
    check_eq("model split ld", expect_value(
             {64'h0000_0000_0000_0099, 64'h8877_6655_4433_2211}, 1, OBL_SIZE_D, 0, 0),
             64'h9988_7766_5544_3322);
    check_eq("model split lhu", expect_value(
             {64'h0000_0000_0000_007F, 64'h8000_0000_0000_0000}, 7, OBL_SIZE_H, 1, 0), 64'h7F80);
    check_eq("model split flw", expect_value(
             {64'h0000_0000_0000_3F80, 64'h0000_0000_0000_0000}, 6, OBL_SIZE_W, 0, 1),
             64'hFFFF_FFFF_3F80_0000);
  endtask

  // Directed: every size, offset, sign and FP box on both pipes, then every
  // extract shift, all hitting
  task automatic directed_alignment();
    int tag;
    tag = 0;
    for (int size = 0; size < 4; size++) begin
      for (int offset = 0; offset < GRANULE_BYTES; offset++) begin
        for (int kind = 0; kind < 3; kind++) begin
          op_t op;
          if (kind == 2 && size < 2) continue;
          op = '{
              rob_id: next_rob,
              is_extract: 0,
              size: obl_size_e'(size),
              is_unsigned: kind == 1 && size < 3,
              is_fp: kind == 2,
              src_tag: obl_preg_t'(tag),
              dest_tag: obl_preg_t'(tag + 100),
              imm: '0,
              delayed: 0,
              pred_ssn: '0,
              extract_shift: '0,
              state: OP_WAITING,
              ready_cycle: cycle
          };
          prf[tag] = {pages[tag%PAGE_SET], 9'(tag), 3'(offset)};
          if (kind == 0) op.imm = 12'hFF8;
          if (kind == 0) prf[tag] = prf[tag] + 64'd8;
          active.push_back(ops.size());
          ops.push_back(op);
          next_rob++;
          tag = (tag + 1) % ADDRESS_TAGS;
        end
      end
    end
    for (int size = 0; size < 4; size++) begin
      for (int shift = 0; shift + (1 << size) <= GRANULE_BYTES; shift++) begin
        for (int is_unsigned = 0; is_unsigned < 2; is_unsigned++) begin
          op_t op;
          op = '{
              rob_id: next_rob,
              is_extract: 1,
              size: obl_size_e'(size),
              is_unsigned: is_unsigned == 1,
              is_fp: 0,
              src_tag: obl_preg_t'(ADDRESS_TAGS + shift * 8 + size * 2 + is_unsigned),
              dest_tag: obl_preg_t'(shift),
              imm: '0,
              delayed: 0,
              pred_ssn: '0,
              extract_shift: 3'(shift),
              state: OP_WAITING,
              ready_cycle: cycle
          };
          active.push_back(ops.size());
          ops.push_back(op);
          next_rob++;
        end
      end
    end
  endtask

  // Directed refetch and fault scenarios. The model checks every cycle, and
  // check_done adds the fixed facts of each op: lookups, wake-up, write,
  // deferred and latency.
  function automatic int add_op(op_t op);
    active.push_back(ops.size());
    ops.push_back(op);
    return ops.size() - 1;
  endfunction

  function automatic bit op_crosses(op_t op);
    obl_vaddr_t address;
    address = prf[op.src_tag] + {{(XLEN - IMM_W) {op.imm[IMM_W-1]}}, op.imm};
    return !op.is_extract && crosses(address[GRANULE_OFFSET_W-1:0], op.size);
  endfunction

  function automatic bit refetch_cause(obl_flush_cause_e cause);
    return cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC};
  endfunction

  function automatic obl_flush_cause_e any_refetch_cause();
    return chance(50) ? OBL_FLUSH_MISSPEC : OBL_FLUSH_REEXEC;
  endfunction

  // A load placed in its granule so that it splits or not, sometimes across
  // a page. A delayed one waits on a store far from draining.
  function automatic op_t test_load(obl_rob_id_t rob_id, bit split, bit delayed);
    op_t       op;
    obl_data_t base;
    int        offset;
    op.rob_id      = rob_id;
    op.is_extract  = 1'b0;
    op.size        = obl_size_e'($urandom_range(3, split ? 1 : 0));
    op.is_unsigned = op.size != OBL_SIZE_D && chance(50);
    op.is_fp       = 1'b0;
    op.src_tag     = obl_preg_t'($urandom_range(ADDRESS_TAGS - 1));
    op.dest_tag    = obl_preg_t'($urandom_range(PREG_COUNT - 1));
    base           = prf[op.src_tag];
    if (split) offset = $urandom_range(7, 9 - (1 << int'(op.size)));
    else offset = $urandom_range(8 - (1 << int'(op.size)));
    op.imm = obl_imm_t'($urandom);
    if (split && chance(30)) op.imm = obl_imm_t'(12'hFF8 + 12'(offset) - base[IMM_W-1:0]);
    else op.imm[GRANULE_OFFSET_W-1:0] = 3'(offset) - base[GRANULE_OFFSET_W-1:0];
    op.delayed       = delayed;
    op.pred_ssn      = drained_ssn + 16'd1000;
    op.extract_shift = '0;
    op.state         = OP_WAITING;
    op.ready_cycle   = cycle;
    return op;
  endfunction

  function automatic op_t test_extract(obl_rob_id_t rob_id);
    op_t op;
    op               = test_load(rob_id, 1'b0, 1'b0);
    op.is_extract    = 1'b1;
    op.src_tag       = obl_preg_t'($urandom_range(PREG_COUNT - 1, ADDRESS_TAGS));
    op.extract_shift = 3'($urandom_range(8 - (1 << int'(op.size))));
    return op;
  endfunction

  task automatic wait_idle();
    for (int n = 0; n < 400 && live_ops() > 0; n++) run_cycles(1);
    if (live_ops() > 0) fail($sformatf("%0d directed ops never completed", live_ops()));
    run_cycles(2);
  endtask

  task automatic flush_at(obl_rob_id_t rob_id, obl_flush_cause_e cause);
    pending_flush             = '0;
    pending_flush.valid       = 1'b1;
    pending_flush.cause       = cause;
    pending_flush.rob_id      = rob_id;
    pending_flush.redirect_pc = {$urandom, $urandom};
    run_cycles(1);
  endtask

  task automatic squash_at(obl_rob_id_t rob_id);
    pending_squash         = '0;
    pending_squash.valid   = 1'b1;
    pending_squash.rob_id  = rob_id;
    pending_squash.ckpt_id = obl_ckpt_t'($urandom);
    run_cycles(1);
  endtask

  // A deferred load made no lookup, woke nothing, wrote nothing and kept the
  // timing of a hit. Any other load here hits.
  task automatic check_done(int id, bit want_deferred, string what);
    op_t   op;
    seen_t got;
    op = ops[id];
    count_directed_checks++;
    if (op.state != OP_DONE || !seen.exists(id) || seen[id].done_cycle < 0) begin
      fail($sformatf("%s rob %0h never completed", what, op.rob_id));
      return;
    end
    got  = seen[id];
    what = $sformatf("%s rob %0h", what, op.rob_id);
    check_eq({what, " deferred"}, got.deferred, want_deferred);
    check_eq({what, " fault"}, got.fault, 0);
    check_eq({what, " register write"}, got.wrote, !want_deferred);
    check_eq({what, " wake-up"}, got.woken, !want_deferred);
    if (want_deferred || op.is_extract) check_eq({what, " lookups"}, got.lookups, 0);
    else check_eq({what, " lookups"}, got.lookups, 1 + int'(op_crosses(op)));
    if (want_deferred || !op.delayed)
      check_eq({what, " latency"}, got.done_cycle - got.issue_cycle, 3 + int'(op_crosses(op)));
  endtask

  task automatic check_killed(int id, string what);
    count_directed_checks++;
    if (ops[id].state != OP_DEAD) fail($sformatf("%s was not removed", what));
    if (seen.exists(id) && seen[id].done_cycle >= 0) fail($sformatf("%s completed", what));
    if (seen.exists(id)) check_eq({what, " lookups"}, seen[id].lookups, 0);
  endtask

  // The load named by a flush is issued 0 to 3 cycles after it, sometimes
  // next to a load with the following id in the other pipe. Once it has
  // completed, the same id given out again after a squash is a plain load.
  task automatic directed_refetch(obl_flush_cause_e cause, bit split, bit delayed, bit neighbour);
    obl_rob_id_t rob_id;
    longint      ready;
    int          load;
    int          other;
    int          again;
    rob_id = next_rob + obl_rob_id_t'($urandom_range(3));
    flush_at(rob_id, cause);
    ready = cycle + longint'($urandom_range(3));
    other = -1;
    if (neighbour && chance(50)) other = add_op(test_load(rob_id + 1'b1, chance(50), 1'b0));
    load = add_op(test_load(rob_id, split, delayed));
    if (neighbour && other < 0) other = add_op(test_load(rob_id + 1'b1, chance(50), 1'b0));
    ops[load].ready_cycle = ready;
    if (other >= 0) ops[other].ready_cycle = ready;
    next_rob = rob_id + 2'd2;
    wait_idle();
    check_done(load, refetch_cause(cause), "refetched load");
    if (other >= 0) check_done(other, 1'b0, "load next to the refetched one");

    if (refetch_cause(cause)) begin
      squash_at(rob_id - 1'b1);
      again    = add_op(test_load(rob_id, split, 1'b0));
      next_rob = rob_id + 1'b1;
      wait_idle();
      check_done(again, 1'b0, "load given the id of a completed refetch");
    end
  endtask

  // A full flush of another cause forgets the id, and a new MISSPEC or
  // REEXEC flush replaces it. The second flush point is at or before the
  // first, and the loads from it up to the first id are issued at once.
  task automatic directed_refetch_clear(obl_flush_cause_e cause);
    obl_rob_id_t rob_id;
    obl_rob_id_t new_rob_id;
    int          first;
    int          count;
    rob_id = next_rob + obl_rob_id_t'($urandom_range(3));
    flush_at(rob_id, any_refetch_cause());
    run_cycles($urandom_range(3));
    new_rob_id = rob_id - obl_rob_id_t'($urandom_range(2));
    flush_at(new_rob_id, cause);
    first = ops.size();
    count = int'(rob_id - new_rob_id) + 1;
    for (int i = 0; i < count; i++)
      void'(add_op(test_load(new_rob_id + obl_rob_id_t'(i), chance(30), 1'b0)));
    next_rob = rob_id + 1'b1;
    wait_idle();
    for (int i = 0; i < count; i++) begin
      check_done(first + i, refetch_cause(cause) && i == 0, $sformatf(
                 "load after a flush with cause %0d", cause));
    end
  endtask

  // A squash or flush removes the refetched load in LD0 to LD3 (LD1 twice
  // when split). A squash leaves the id held, and a flush sets or clears it
  // by its cause, so the load given out again is checked against both.
  task automatic directed_refetch_kill(bit by_flush, int stage, bit split);
    obl_rob_id_t      rob_id;
    obl_flush_cause_e cause;
    longint           start;
    int               load;
    int               again;
    bit               want_deferred;
    rob_id = next_rob + obl_rob_id_t'($urandom_range(3));
    flush_at(rob_id, any_refetch_cause());
    load     = add_op(test_load(rob_id, split, chance(50)));
    next_rob = rob_id + 1'b1;
    start    = cycle;
    run_cycles(stage);
    if (by_flush) begin
      cause = obl_flush_cause_e'($urandom_range(OBL_FLUSH_TLB_MISS));
      flush_at(rob_id, cause);
      want_deferred = refetch_cause(cause);
    end else begin
      squash_at(rob_id - 1'b1);
      want_deferred = 1'b1;
    end
    if (!seen.exists(load) || seen[load].issue_cycle != start)
      fail("refetched load was not issued in the cycle after the flush");
    wait_idle();
    check_killed(load, $sformatf("refetched load killed %0d cycles after issue", stage));

    again    = add_op(test_load(rob_id, split, 1'b0));
    next_rob = rob_id + 1'b1;
    wait_idle();
    check_done(again, want_deferred, by_flush ? "load after a flush" : "load after a squash");
  endtask

  // While the id is held, loads with later ids (split, parked or not) and an
  // extract op with the id itself are not deferred, and the refetched load
  // issued after them still is.
  task automatic directed_refetch_unrelated();
    obl_rob_id_t rob_id;
    int          first;
    int          count;
    int          load;
    bit          extract;
    rob_id = next_rob + obl_rob_id_t'($urandom_range(3));
    flush_at(rob_id, any_refetch_cause());
    count = $urandom_range(8, 3);
    first = ops.size();
    for (int i = 1; i <= count; i++) begin
      op_t op;
      op = chance(20) ? test_extract(rob_id + obl_rob_id_t'(i)) :
          test_load(rob_id + obl_rob_id_t'(i), chance(30), chance(30));
      op.pred_ssn = drained_ssn + obl_ssn_t'($urandom_range(12, 2));
      void'(add_op(op));
    end
    extract = chance(30);
    load = add_op(extract ? test_extract(rob_id) : test_load(rob_id, chance(30), chance(30)));
    ops[load].ready_cycle = cycle + 20;
    next_rob = rob_id + obl_rob_id_t'(count + 1);
    wait_idle();
    for (int i = 0; i < count; i++) check_done(first + i, 1'b0, "load with another id");
    check_done(load, !extract, extract ? "extract op with the refetch id" : "refetched load");
  endtask

  // Every lookup faults: the load completes with fault and deferred, in
  // LD3 of its single or high pass
  task automatic directed_fault();
    int first;
    int count;
    prof.fault_rate = 100;
    first = ops.size();
    count = 24;
    for (int i = 0; i < count; i++) begin
      void'(add_op(test_load(next_rob, chance(40), 1'b0)));
      next_rob++;
    end
    wait_idle();
    for (int i = 0; i < count; i++) begin
      op_t   op;
      seen_t got;
      op = ops[first+i];
      count_directed_checks++;
      if (op.state != OP_DONE || !seen.exists(first + i) || seen[first+i].done_cycle < 0) begin
        fail($sformatf("faulting load rob %0h never completed", op.rob_id));
        continue;
      end
      got = seen[first+i];
      check_eq("faulting load fault", got.fault, 1);
      check_eq("faulting load deferred", got.deferred, 1);
      check_eq("faulting load register write", got.wrote, 0);
      check_eq("faulting load wake-up", got.woken, 0);
      check_eq("faulting load lookups", got.lookups, 1 + int'(op_crosses(op)));
      check_eq("faulting load latency", got.done_cycle - got.issue_cycle, 3 + int'(op_crosses(op)));
    end
    prof.fault_rate = 0;
  endtask

  task automatic run_directed(string name);
    in_order = 1'b1;
    for (int n = 0; n < 20 && !(rst_n && enable_q); n++) run_cycles(1);
    if (!(rst_n && enable_q)) fail("reset was not released");
    case (name)
      "fault": directed_fault();
      "refetch_misspec", "refetch_reexec": begin
        for (int i = 0; i < 40; i++) begin
          directed_refetch(name == "refetch_misspec" ? OBL_FLUSH_MISSPEC : OBL_FLUSH_REEXEC, chance(
                           30), chance(30), chance(50));
        end
      end
      "refetch_clear": begin
        for (int i = 0; i < 10; i++) begin
          directed_refetch_clear(OBL_FLUSH_INTERRUPT);
          directed_refetch_clear(OBL_FLUSH_EXCEPTION);
          directed_refetch_clear(OBL_FLUSH_TLB_MISS);
          directed_refetch_clear(any_refetch_cause());
        end
      end
      "refetch_split": begin
        for (int i = 0; i < 40; i++) begin
          directed_refetch(any_refetch_cause(), 1'b1, chance(30), chance(50));
        end
      end
      "refetch_delayed": begin
        for (int i = 0; i < 40; i++) begin
          directed_refetch(any_refetch_cause(), chance(30), 1'b1, chance(50));
        end
      end
      "refetch_kill": begin
        for (int i = 0; i < 4; i++) begin
          for (int stage = 0; stage < 5; stage++) begin
            directed_refetch_kill(1'b0, stage, stage == 4 || chance(30));
            directed_refetch_kill(1'b1, stage, stage == 4 || chance(30));
          end
        end
      end
      "refetch_unrelated": begin
        for (int i = 0; i < 30; i++) directed_refetch_unrelated();
      end
      default: ;
    endcase
    in_order = 1'b0;
  endtask

  // The cycle body lives in one process and run_cycles only waits for it.
  // Tasks are inlined at every call site, and the directed scenarios call
  // run_cycles from many places, so a body in run_cycles would be compiled
  // once per call site.
  always begin
    @(posedge clk);
    if (cycles_left > 0) begin
      #1;
      if (!draining && prof.reset_rate > 0 && rst_n && chance(prof.reset_rate)) begin
        rst_n = 1'b0;
        count_reset++;
        kill_scheduler_ops(1'b1, '0);
        drained_ssn = '0;
      end else if (!rst_n && chance(40)) begin
        rst_n = 1'b1;
      end
      drive_control();
      advance_references();
      schedule();
      drive_neighbours();
      #2;
      model_cycle();
      cycle++;
      cycles_left--;
      if (cycles_left == 0)->cycles_done;
    end
  end

  task automatic run_cycles(longint count);
    if (count <= 0) return;
    cycles_left = count;
    @(cycles_done);
  endtask

  initial begin
    longint cycles;
    int     seed;
    bit     directed_first;
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    directed_first = test_name == "fault" || test_name.substr(0, 7) == "refetch_";
    set_profile(directed_first ? "directed" : test_name);

    foreach (pages[i]) pages[i] = obl_vpn_t'({$urandom, $urandom});
    pages[0] = '1;
    pages[1] = '0;
    foreach (prf[i]) begin
      if (i < ADDRESS_TAGS) begin
        prf[i] = {pages[$urandom_range(PAGE_SET-1)], 12'($urandom)};
        if (chance(80)) prf[i][GRANULE_OFFSET_W-1:0] = '0;
      end else prf[i] = {$urandom, $urandom};
    end
    if (chance(50)) prf[0] = 64'hFFFF_FFFF_FFFF_FFF8;

    errors         = 0;
    cycle          = 0;
    next_rob       = obl_rob_id_t'($urandom);
    drained_ssn    = 16'hFFC0;
    event_count    = 16'hFFF0;
    squash         = '0;
    flush          = '0;
    pending_squash = '0;
    pending_flush  = '0;
    issue          = '0;
    draining       = 1'b0;
    in_order       = test_name == "directed";
    cycles_left    = 0;
    clear_model();
    drained_prev = drained_ssn;

    // Reset is released from inside the cycle loop, so the model sees it
    rst_n = 1'b0;
    repeat (3) @(posedge clk);

    check_model();
    if (test_name == "delayed") directed_buffer_order();
    if (test_name == "directed") directed_alignment();
    if (test_name == "starve") directed_starve();
    if (directed_first) begin
      run_directed(test_name);
      set_profile(test_name == "fault" ? "fault" : "refetch");
    end
    run_cycles(cycles);

    // Drain: no new work, every store drains, every lookup hits
    draining = 1'b1;
    for (int n = 0; n < DRAIN_LIMIT && live_ops() > 0; n++) run_cycles(1);
    if (live_ops() > 0) fail($sformatf("%0d ops never completed", live_ops()));
    run_cycles(8);

    $display("test %s seed %0d cycles %0d", test_name, seed, cycle);
    $display("  completions %0d hits %0d extracts %0d reentries %0d parks %0d", count_complete,
             count_hit, count_extract, count_reentry, count_park);
    $display("  faults page %0d access %0d", count_fault[1], count_fault[2]);
    $display("  split hits %0d (page %0d of %0d) faults low %0d high %0d replays %0d",
             count_split_hit, count_split_page_hit, count_split_page, count_split_fault_low,
             count_split_fault_high, count_split_replay);
    $display("  split parks %0d re-entries %0d ready-low cycles %0d re-entries redirected %0d",
             count_split_park, count_split_reentry, count_split_ready_low, count_reentry_redirect);
    $display("  re-entries held back by splits in both pipes %0d", count_reentry_blocked);
    $display("  push-outs %0d two parks into the last entry %0d parks with the store drained %0d",
             count_push_out, count_two_park_last, count_park_drained);
    $display("  squashes of part of the buffer %0d flushes of parked loads %0d",
             count_squash_partial, count_flush_parked);
    $display("  replays l1 %0d tlb %0d dlb_full %0d", count_replay[OBL_REPLAY_L1_MISS],
             count_replay[OBL_REPLAY_TLB_MISS], count_replay[OBL_REPLAY_DLB_FULL]);
    $display("  killed same cycle %0d issue killed %0d flushes %0d resets %0d first-issue %0d",
             count_kill_same_cycle, count_issue_killed, count_flush, count_reset,
             count_first_issue);
    $display("  sizes %0d %0d %0d %0d fp boxed %0d signed negative %0d full-buffer cycles %0d",
             count_size[0], count_size[1], count_size[2], count_size[3], count_fp_box,
             count_signed_neg, count_dlb_full_cycles);
    $display("  deferred faults page %0d access %0d", count_fault_deferred[1],
             count_fault_deferred[0]);
    $display("  refetch issues %0d deferred %0d split %0d unparked %0d killed %0d",
             count_refetch_issue, count_refetch_done, count_refetch_split, count_refetch_delayed,
             count_refetch_killed);
    $display("  other loads while held %0d extract ops with the id %0d ids cleared by a flush %0d",
             count_refetch_unrelated, count_refetch_extract, count_refetch_cleared);
    $display("  directed checks %0d", count_directed_checks);

    // Each profile must have reached what it is for
    if (test_name != "starve") begin
      if (count_complete < 100) fail("too few completions");
      if (count_size[0] == 0 || count_size[1] == 0 || count_size[2] == 0 || count_size[3] == 0
          || count_fp_box == 0 || count_signed_neg == 0 || count_extract == 0)
        fail("alignment cases not reached");
    end
    case (test_name)
      "replay":
      if (count_fault[1] == 0 || count_fault[2] == 0
            || count_replay[OBL_REPLAY_L1_MISS] == 0 || count_replay[OBL_REPLAY_TLB_MISS] == 0)
        fail("replay and fault cases not reached");
      "squash":
      if (count_kill_same_cycle == 0 || count_issue_killed == 0 || count_flush == 0
            || count_squash_partial == 0 || count_flush_parked == 0)
        fail("kill cases not reached");
      "delayed":
      if (count_replay[OBL_REPLAY_DLB_FULL] == 0 || count_reentry == 0
            || count_dlb_full_cycles == 0 || count_push_out == 0 || count_two_park_last == 0
            || count_park_drained == 0)
        fail("buffer cases not reached");
      "reset": if (count_reset == 0 || count_first_issue == 0) fail("reset cases not reached");
      "split":
      if (count_split_hit == 0 || count_split_page_hit == 0 || count_split_fault_low == 0
            || count_split_fault_high == 0 || count_split_replay == 0 || count_split_park == 0
            || count_split_reentry == 0 || count_reentry_redirect == 0
            || count_reentry_blocked == 0)
        fail("split cases not reached");
      "starve": begin
        $display("  oldest load completed %0d cycles after its store drained", count_oldest_wait);
        if (count_push_out == 0) fail("no load was pushed out");
      end
      "fault":
      if (count_fault_deferred[0] == 0 || count_fault_deferred[1] == 0
            || count_split_fault_low == 0 || count_split_fault_high == 0)
        fail("deferred fault cases not reached");
      default: ;
    endcase
    if (directed_first && count_directed_checks == 0) fail("no directed check ran");
    if (test_name.substr(
            0, 7
        ) == "refetch_" && (count_refetch_done == 0 || count_refetch_split == 0 ||
                            count_refetch_delayed == 0 || count_refetch_killed == 0 ||
                            count_refetch_unrelated == 0 || count_refetch_cleared == 0))
      fail("refetch cases not reached");

    if (errors != 0) $fatal(1, "FAIL %s with %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
