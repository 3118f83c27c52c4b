// Scheduler and load-pipe checker: issue, wake-up, replay, completion

typedef enum int {
  PIPE_PENDING,
  PIPE_HIT,
  PIPE_REPLAY,
  PIPE_FAULT,
  PIPE_PARKED,
  PIPE_DEFERRED,
  PIPE_IGNORE
} obl_tb_pipe_outcome_e;

class obl_tb_pipe_rec;
  obl_tb_dyn            dyn;
  longint               issue_cycle;
  logic [63:0]          base_val;
  logic [63:0]          vaddr;
  obl_tlb_resp_t        tlb;
  obl_l1_load_resp_t    l1;
  obl_ssn_t             ssn_ld1;
  obl_ssn_t             ssn_alt;
  obl_ssn_t             ssn_commit_ld1;
  bit                   ssn_alt_valid;
  obl_evt_t             evt_ld1;
  obl_tb_pipe_outcome_e outcome = PIPE_PENDING;
  logic [4:0]           fault_cause;
  bit                   extract;
  bit                   from_dlb;

  // Issued with the refetch id, so it makes no request and completes deferred
  bit                   refetch;

  // Younger parked loads of the same address that may have been the one to leave
  obl_tb_dyn            alts[$];

  // A departure is checked against the loads parked with it and SSN_drained as seen then,
  // again when a later result names another load as the one that left
  obl_tb_dyn            depart_pool[$];
  obl_ssn_t             depart_views[$];

  // Set while the ready after the departure leaves open whether the leaving load crosses
  bit                   cross_open;

  // Set while the leaving load may still be named as an earlier departure
  bit                   order_pending;

  // A load that crosses a granule passes LD1 twice, the high half one cycle after the low half
  bit                   split;
  bit                   crosses;
  logic [63:0]          vaddr_high;
  obl_tlb_resp_t        tlb_high;
  obl_l1_load_resp_t    l1_high;
  obl_ssn_t             ssn_high;
  obl_ssn_t             ssn_commit_high;
  obl_ssn_t             ssn_alt_high;
  bit                   ssn_alt_high_valid;
  obl_evt_t             evt_high;
endclass

localparam int RING = 8;

typedef enum int {
  DLB_TAKE,
  DLB_PUSH,
  DLB_REPLAY,
  DLB_GONE
} obl_tb_dlb_act_e;

// One cycle of the delayed-load buffer: the loads parked at its start, what each pipe's parking
// load did, and the load that left in it. The leaving load is named a cycle later, in its LD1.
class obl_tb_dlb_cycle;
  longint          cycle = -1;
  obl_tb_dyn       held[$];
  bit              acted[LOAD_PIPES];
  obl_tb_dlb_act_e act[LOAD_PIPES];
  obl_tb_dyn       parker[LOAD_PIPES];
  obl_tb_dyn       victim[LOAD_PIPES];
  bit              low_halves;
  bit              left;
  obl_tb_dyn       leaver;
  obl_tb_dyn       leaver_alts[$];
endclass

class obl_tb_sched;
  virtual obl_tb_if vif;
  obl_tb_cfg        cfg;
  obl_tb_rand       rnd;
  obl_tb_core       core;
  obl_tb_prf        prf;
  obl_tb_refmem     mem;
  obl_tb_l1         l1;
  obl_tb_tlb        tlb;
  obl_tb_scoreboard sb;
  obl_tb_env        env;

  obl_tb_pipe_rec ring[LOAD_PIPES][RING];
  obl_tb_dyn      offered[LOAD_PIPES];
  obl_prf_write_t writes[$];

  // Delayed-load buffer as the testbench sees it, and the pipes whose ready was low
  obl_tb_dyn      parked[$];
  longint         ready_low[LOAD_PIPES];
  bit             ready_seen;
  longint         unparks;
  longint         parks;
  longint         split_passes;
  longint         push_outs;
  longint         split_hits;
  longint         extracts;

  // Refetch id of the load pipes, held from the cycle after a MISSPEC or REEXEC flush
  bit             refetch_valid;
  obl_rob_id_t    refetch_id;

  // SSN_drained views of the last cycles, because a parked load becomes ready a cycle late
  obl_ssn_t       views_at[4][$];

  obl_tb_dlb_cycle dlb_log[RING];
  longint          dlb_push_checks;
  longint          dlb_replay_checks;
  longint          dlb_due_younger;

  function new(virtual obl_tb_if vif, obl_tb_cfg cfg, obl_tb_rand rnd, obl_tb_core core,
               obl_tb_prf prf, obl_tb_refmem mem, obl_tb_l1 l1, obl_tb_tlb tlb,
               obl_tb_scoreboard sb);
    this.vif = vif;
    this.cfg = cfg;
    this.rnd = rnd;
    this.core = core;
    this.prf = prf;
    this.mem = mem;
    this.l1 = l1;
    this.tlb = tlb;
    this.sb = sb;
    clear();
  endfunction

  function void clear();
    foreach (ring[p, s]) ring[p][s] = null;
    foreach (offered[p]) offered[p] = null;
    foreach (ready_low[p]) ready_low[p] = -1;
    foreach (dlb_log[i]) dlb_log[i] = null;
    parked.delete();
    ready_seen = 0;
    refetch_valid = 0;
  endfunction

  // Any other full flush clears the refetch id, and one of these causes replaces it
  function void note_flush(obl_flush_t f);
    refetch_valid = f.cause inside {OBL_FLUSH_MISSPEC, OBL_FLUSH_REEXEC};
    refetch_id = f.rob_id;
  endfunction

  // An extract op waits for its source, every other load for its base
  function obl_preg_t source_of(obl_tb_dyn d);
    return d.is_extract() ? d.src_tag : d.rn.base_tag;
  endfunction

  function bit eligible(obl_tb_dyn d, longint cycle);
    if (d.is_extract() && cycle < d.rn2_cycle + cfg.extract_hold) return 0;
    if (d.is_extract() && cfg.extract_after_retire && !d.op.wrong_path && core.next_retire_seq < d.op.seq)
      return 0;
    return d.is_load() && d.taken && d.rn2_seen && !d.is_direct() && !d.in_pipe && !d.done &&
           !d.killed && d.issue_ok_cycle <= cycle && prf.ready_at[source_of(d)] <= cycle;
  endfunction

  function void drive(longint cycle);
    obl_issue_t [LOAD_PIPES-1:0] issue;
    obl_tb_dyn cands[$];
    obl_tb_dyn d;
    issue = '0;
    foreach (core.rob[i]) if (eligible(core.rob[i], cycle)) cands.push_back(core.rob[i]);
    for (int p = 0; p < LOAD_PIPES; p++) begin
      offered[p] = null;
      if (cands.size() == 0) continue;
      if (cands.size() > 1 && rnd.chance(cfg.pct_issue_random)) begin
        int k;
        k = rnd.range(0, cands.size() - 1);
        d = cands[k];
        cands.delete(k);
      end else begin
        d = cands.pop_front();
      end
      offered[p] = d;
      issue[p].valid = 1'b1;
      issue[p].rob_id = d.rob_id;
      issue[p].attr = d.rn.attr;
      issue[p].imm = d.rn.imm;
      issue[p].src_tag = source_of(d);
      issue[p].dest_tag = d.rn.dest_tag;
      if (d.is_extract()) begin
        issue[p].is_extract = 1'b1;
        issue[p].extract_shift = d.payload.bypass_shift;
      end
      if (d.outcome == OBL_OUTCOME_DELAYED) begin
        issue[p].delayed = 1'b1;
        issue[p].pred_ssn = d.payload.pred_ssn;
      end
    end
    vif.core_lsu_issue_ld0 = issue;
  endfunction

  static function logic [63:0] extend(logic [63:0] granule, int offset, int n, bit is_unsigned, bit is_fp);
    return obl_tb_extend(granule, offset, n, is_unsigned, is_fp);
  endfunction

  function obl_tb_pipe_rec at(int p, longint cycle);
    obl_tb_pipe_rec rec;
    if (cycle < 0) return null;
    rec = ring[p][cycle % RING];
    if (rec != null && rec.issue_cycle != cycle) return null;
    return rec;
  endfunction

  // Load pipes before the models answer this cycle's requests
  function void sample(longint cycle);
    obl_tb_pipe_rec rec;
    obl_tb_dyn d;
    record_views(cycle);
    for (int p = 0; p < LOAD_PIPES; p++) decide_crossing(p, cycle);
    for (int p = 0; p < LOAD_PIPES; p++) resolve_results(p, cycle);
    settle_orders();
    dlb_begin(cycle);
    for (int p = 0; p < LOAD_PIPES; p++) begin
      // LD0: issue transfer. A departure still unsettled when its record is dropped is checked
      // under the name it has.
      rec = ring[p][cycle % RING];
      if (rec != null && rec.order_pending) order_check(rec);
      ring[p][cycle % RING] = null;
      if (offered[p] != null && vif.lsu_core_issue_ready_ld0[p]) begin
        d = offered[p];
        rec = new();
        rec.dyn = d;
        rec.issue_cycle = cycle;
        ring[p][cycle % RING] = rec;
        rec.extract = d.is_extract();
        rec.refetch = refetch_valid && d.rob_id == refetch_id && !d.is_extract();
        d.in_pipe = 1;
        d.issues++;
        if (d.is_extract()) extracts++;
        if (d.first_issue < 0) d.first_issue = cycle;
        if (vif.lsu_prf_load_read_tag_ld0[p] != source_of(d))
          tb_error($sformatf("pipe %0d reads tag %0d in LD0 for %s, its source tag is %0d", p,
                             vif.lsu_prf_load_read_tag_ld0[p], d.describe(), source_of(d)));
        if (env != null) env.hook_issue(d, p, cycle);
      end

      // A parked load leaves the buffer into LD1 of a pipe whose ready was low a cycle earlier,
      // unless the ready was low for the high half of a split load
      if (ready_low[p] == cycle - 1 && at(p, cycle - 1) == null && !split_at(p, cycle - 2)) unpark(p, cycle);

      // LD1: address, DTLB and L1 requests. A squash silences the requests from its own cycle on.
      rec = at(p, cycle - 1);
      if (rec != null && !rec.extract) begin
        logic [63:0] va;
        va = rec.from_dlb ? rec.dyn.park_vaddr : prf.load_read_next[p] + core.sext12(rec.dyn.rn.imm);
        rec.crosses = int'(va[2:0]) + rec.dyn.op.nbytes() > 8;
      end
      if (rec != null && !rec.dyn.killed && rec.extract) begin
        rec.base_val = prf.load_read_next[p];
        if (vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid)
          tb_error($sformatf("pipe %0d LD1 makes an L1 or DTLB request for extract op %s", p, rec.dyn.describe()));
        rec = null;
      end
      if (rec != null && !rec.dyn.killed && rec.dyn.outcome == OBL_OUTCOME_DELAYED && !rec.from_dlb &&
          !rec.refetch && park_check(p, rec, cycle))
        rec = null;
      if (rec != null && !rec.dyn.killed && rec.refetch) begin
        rec.base_val = prf.load_read_next[p];
        rec.vaddr = rec.base_val + core.sext12(rec.dyn.rn.imm);
        rec.split = int'(rec.vaddr[2:0]) + rec.dyn.op.nbytes() > 8;
        rec.vaddr_high = {rec.vaddr[63:3] + 61'd1, 3'b000};
        if (vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid)
          tb_error($sformatf("pipe %0d LD1 L1 read %0b DTLB lookup %0b for %s, issued with the refetch id", p,
                             vif.lsu_l1_load_req_ld1[p].valid, vif.lsu_tlb_load_req_ld1[p].valid, rec.dyn.describe()));
        rec = null;
      end
      if (rec != null && rec.dyn.squashed && rec.dyn.kill_cycle <= cycle &&
          (vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid))
        tb_error($sformatf("pipe %0d LD1 L1 or DTLB request for %s, squashed in cycle %0d", p,
                           rec.dyn.describe(), rec.dyn.kill_cycle));
      if (rec != null && !rec.dyn.killed) begin
        rec.base_val = prf.load_read_next[p];
        rec.vaddr = rec.from_dlb ? rec.dyn.park_vaddr : rec.base_val + core.sext12(rec.dyn.rn.imm);
        rec.ssn_ld1 = mem.ssn_drained;
        rec.ssn_commit_ld1 = core.ssn_commit_start;
        rec.ssn_alt = mem.absorbable_ssn(rec.ssn_alt_valid);
        rec.evt_ld1 = l1.evt_count;
        rec.split = int'(rec.vaddr[2:0]) + rec.dyn.op.nbytes() > 8;
        rec.vaddr_high = {rec.vaddr[63:3] + 61'd1, 3'b000};
        if (!vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_l1_load_req_ld1[p].vaddr != rec.vaddr)
          tb_error($sformatf("pipe %0d LD1 L1 read valid %0b vaddr %0h for %s, expected %0h", p,
                             vif.lsu_l1_load_req_ld1[p].valid, vif.lsu_l1_load_req_ld1[p].vaddr,
                             rec.dyn.describe(), rec.vaddr));
        if (!vif.lsu_tlb_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].vpn != rec.vaddr[63:12])
          tb_error($sformatf("pipe %0d LD1 DTLB lookup valid %0b vpn %0h for %s, expected %0h", p,
                             vif.lsu_tlb_load_req_ld1[p].valid, vif.lsu_tlb_load_req_ld1[p].vpn,
                             rec.dyn.describe(), rec.vaddr[63:12]));
      end

      // LD1 of the high half
      rec = at(p, cycle - 2);
      if (rec != null && rec.split && rec.refetch && !rec.dyn.killed) begin
        if (vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid)
          tb_error($sformatf("pipe %0d high-half L1 read %0b DTLB lookup %0b for split %s, issued with the refetch id",
                             p, vif.lsu_l1_load_req_ld1[p].valid, vif.lsu_tlb_load_req_ld1[p].valid,
                             rec.dyn.describe()));
        split_passes++;
      end else if (rec != null && rec.split && rec.outcome == PIPE_PENDING && !rec.dyn.killed) begin
        rec.ssn_high = mem.ssn_drained;
        rec.ssn_commit_high = core.ssn_commit_start;
        rec.ssn_alt_high = mem.absorbable_ssn(rec.ssn_alt_high_valid);
        rec.evt_high = l1.evt_count;
        if (!vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_l1_load_req_ld1[p].vaddr != rec.vaddr_high)
          tb_error($sformatf("pipe %0d high-half L1 read valid %0b vaddr %0h for split %s, expected %0h", p,
                             vif.lsu_l1_load_req_ld1[p].valid, vif.lsu_l1_load_req_ld1[p].vaddr,
                             rec.dyn.describe(), rec.vaddr_high));
        if (!vif.lsu_tlb_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].vpn != rec.vaddr_high[63:12])
          tb_error($sformatf("pipe %0d high-half DTLB lookup valid %0b vpn %0h for split %s, expected %0h", p,
                             vif.lsu_tlb_load_req_ld1[p].valid, vif.lsu_tlb_load_req_ld1[p].vpn,
                             rec.dyn.describe(), rec.vaddr_high[63:12]));
        split_passes++;
      end else if (rec != null && rec.split && rec.dyn.squashed && rec.dyn.kill_cycle <= cycle &&
                   (vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid)) begin
        tb_error($sformatf("pipe %0d high-half request for %s, squashed in cycle %0d", p, rec.dyn.describe(),
                           rec.dyn.kill_cycle));
      end

      check_ld2(p, cycle);
      check_ld3(p, cycle);
    end

    mark_low_halves(cycle);
    dlb_check(cycle - 1);

    // The completion of the load that the refetch id names clears it
    for (int p = 0; p < LOAD_PIPES; p++)
      if (refetch_valid && vif.lsu_core_complete_ld3[p].valid && vif.lsu_core_complete_ld3[p].rob_id == refetch_id)
        refetch_valid = 0;
  endfunction

  // Both LD1 slots hold a low half, so no load can leave in this cycle
  function void mark_low_halves(longint cycle);
    obl_tb_pipe_rec rec;
    if (dlb_at(cycle) == null) return;
    dlb_at(cycle).low_halves = 1;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      rec = at(p, cycle - 1);
      if (rec == null || rec.extract || !rec.crosses) dlb_at(cycle).low_halves = 0;
    end
  endfunction

  // The load taken in this cycle crossed a granule, so the pipe's ready is low in the next even
  // when the load parks or is removed then, unless a squash or flush dropped it in this cycle
  function bit split_at(int p, longint cycle);
    obl_tb_pipe_rec rec;
    rec = at(p, cycle);
    return rec != null && !rec.extract && rec.crosses && !(rec.dyn.killed && rec.dyn.kill_cycle <= cycle);
  endfunction

  // After the DTLB and L1 models computed the responses for the LD1 requests
  function void capture_responses(longint cycle);
    obl_tb_pipe_rec rec;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      rec = at(p, cycle - 2);
      if (rec != null && rec.split) begin
        rec.tlb_high = tlb.load_next[p];
        rec.l1_high = l1.load_next[p];
      end
      rec = at(p, cycle - 1);
      if (rec == null) continue;
      rec.tlb = tlb.load_next[p];
      rec.l1 = l1.load_next[p];
    end
  endfunction

  function void check_ld2(int p, longint cycle);
    obl_tb_pipe_rec rec;
    obl_tb_dyn d;
    obl_wakeup_t wake;
    obl_replay_t rep;
    int n;
    bit crosses;
    bit fault_page;
    bit l1_ok;
    bit may_hit;
    bit may_fault;
    bit may_replay;
    wake = vif.lsu_core_wakeup_ld2[p];
    rep = vif.lsu_core_replay_ld2[p];
    if (rep.valid) sb.replays++;

    // The LD2 cycle of a split load's high half gives its one result
    rec = at(p, cycle - 3);
    if (rec != null && rec.split && rec.outcome == PIPE_PENDING && !rec.extract) begin
      check_split_ld2(p, rec, wake, rep, cycle);
      return;
    end
    rec = at(p, cycle - 2);
    if (rec != null && rec.split && rec.outcome == PIPE_PENDING && !rec.extract && !rec.dyn.killed) begin
      if (wake.valid || rep.valid)
        tb_error($sformatf("pipe %0d LD2 wake-up %0b replay %0b in the low-half LD2 cycle of split %s", p,
                           wake.valid, rep.valid, rec.dyn.describe()));
      return;
    end

    if (rec == null || rec.dyn.dead_before(cycle)) begin
      if (wake.valid || rep.valid)
        tb_error($sformatf("pipe %0d LD2 wake-up %0b replay %0b without a live load issued two cycles earlier%s",
                           p, wake.valid, rep.valid, rec == null ? "" : {": ", rec.dyn.describe()}));
      if (rec != null) rec.outcome = PIPE_IGNORE;
      return;
    end
    d = rec.dyn;
    if (wake.valid && rep.valid) tb_error($sformatf("pipe %0d wakes up and replays %s in one cycle", p, d.describe()));
    if (d.killed) begin
      if (rec.outcome == PIPE_PARKED) dlb_act(p, DLB_GONE, d, null, cycle);
      rec.outcome = PIPE_IGNORE;
      return;
    end
    if (rec.refetch) begin
      if (wake.valid || rep.valid)
        tb_error($sformatf("pipe %0d LD2 wake-up %0b replay %0b for %s, issued with the refetch id", p, wake.valid,
                           rep.valid, d.describe()));
      rec.outcome = PIPE_DEFERRED;
      return;
    end
    if (rec.extract) begin
      if (!wake.valid || wake.tag != d.rn.dest_tag || rep.valid)
        tb_error($sformatf("pipe %0d LD2 wake-up %0b tag %0d replay %0b for extract op %s, expected a wake-up of tag %0d",
                           p, wake.valid, wake.tag, rep.valid, d.describe(), d.rn.dest_tag));
      rec.outcome = PIPE_HIT;
      if (prf.ready_at[d.rn.dest_tag] > cycle + 2) prf.ready_at[d.rn.dest_tag] = cycle + 2;
      return;
    end
    if (rec.outcome == PIPE_PARKED) begin
      if (wake.valid) tb_error($sformatf("pipe %0d wakes up parked %s", p, d.describe()));
      if (rep.valid && rep.cause == OBL_REPLAY_DLB_FULL && rep.rob_id != d.rob_id) begin
        push_out(p, d, rep.rob_id, cycle);
        sb.replay_cause[rep.cause]++;
      end else if (rep.valid) begin
        if (rep.cause != OBL_REPLAY_DLB_FULL)
          tb_error($sformatf("pipe %0d replays parked %s with cause %0d", p, d.describe(), rep.cause));
        else
          dlb_act(p, DLB_REPLAY, d, null, cycle);
        sb.replay_cause[rep.cause]++;
        foreach (parked[i]) if (parked[i] == d) begin
          parked.delete(i);
          break;
        end
        d.parked = 0;
        d.in_pipe = 0;
        d.issue_ok_cycle = cycle + rnd.range(1, cfg.replay_delay_max);
        rec.outcome = PIPE_REPLAY;
      end else begin
        dlb_act(p, DLB_TAKE, d, null, cycle);
      end
      return;
    end

    n = d.op.nbytes();
    crosses = 0;
    fault_page = rec.tlb.hit && (rec.tlb.page_fault || rec.tlb.access_fault);
    l1_ok = rec.l1.hit && rec.l1.ppn == rec.tlb.ppn;
    if (rec.tlb.page_fault) rec.fault_cause = OBL_EXC_LOAD_PAGE;
    else rec.fault_cause = OBL_EXC_LOAD_ACCESS;
    may_fault = fault_page;
    may_replay = !rec.tlb.hit || !l1_ok;
    may_hit = !may_fault && !may_replay;

    if (wake.valid) begin
      if (!may_hit)
        tb_error($sformatf("pipe %0d wakes up %s, expected %s (dtlb hit %0b fault %0b, l1 hit %0b ppn %0h/%0h, crosses %0b)",
                           p, d.describe(), may_fault ? "a fault" : "a replay", rec.tlb.hit, fault_page,
                           rec.l1.hit, rec.l1.ppn, rec.tlb.ppn, crosses));
      if (wake.tag != d.rn.dest_tag)
        tb_error($sformatf("pipe %0d wakes up tag %0d for %s, destination %0d", p, wake.tag, d.describe(), d.rn.dest_tag));
      rec.outcome = PIPE_HIT;
      if (prf.ready_at[d.rn.dest_tag] > cycle + 2) prf.ready_at[d.rn.dest_tag] = cycle + 2;
    end else if (rep.valid) begin
      if (!may_replay)
        tb_error($sformatf("pipe %0d replays %s (cause %0d), expected %s", p, d.describe(), rep.cause,
                           may_fault ? "a fault" : "a hit"));
      if (rep.rob_id != d.rob_id)
        tb_error($sformatf("pipe %0d replays rob %0d, issued %s", p, rep.rob_id, d.describe()));
      if (!rec.tlb.hit && rec.l1.hit && rec.l1.ppn == tlb.translate(rec.vaddr) >> 12 &&
          rep.cause != OBL_REPLAY_TLB_MISS)
        tb_error($sformatf("pipe %0d replays %s with cause %0d after a DTLB miss", p, d.describe(), rep.cause));
      if (rec.tlb.hit && !l1_ok && rep.cause != OBL_REPLAY_L1_MISS)
        tb_error($sformatf("pipe %0d replays %s with cause %0d after an L1 miss", p, d.describe(), rep.cause));
      sb.replay_cause[rep.cause]++;
      rec.outcome = PIPE_REPLAY;
      d.in_pipe = 0;
      d.issue_ok_cycle = cycle + rnd.range(1, cfg.replay_delay_max);
    end else begin
      if (!may_fault)
        tb_error($sformatf("pipe %0d gives %s neither wake-up nor replay, expected a %s", p, d.describe(),
                           may_replay ? "replay" : "hit"));
      rec.outcome = PIPE_FAULT;
    end
  endfunction

  // The parking load took the entry of a younger parked load, which replays under its own rob_id
  function void push_out(int p, obl_tb_dyn d, obl_rob_id_t victim_id, longint cycle);
    int at_index;
    obl_tb_dyn victim;
    at_index = -1;
    foreach (parked[i]) if (!parked[i].killed && parked[i].rob_id == victim_id && parked[i] != d) at_index = i;
    if (at_index < 0) begin
      tb_error($sformatf("pipe %0d parks %s and replays rob %0d, which is not a parked load", p, d.describe(), victim_id));
      return;
    end
    victim = parked[at_index];
    if (victim.id < d.id)
      tb_error($sformatf("pipe %0d parks %s by pushing out the older %s", p, d.describe(), victim.describe()));
    dlb_act(p, DLB_PUSH, d, victim, cycle);
    parked.delete(at_index);
    victim.parked = 0;
    victim.in_pipe = 0;
    victim.issue_ok_cycle = cycle + rnd.range(1, cfg.replay_delay_max);
    push_outs++;
  endfunction

  // Delayed-load buffer placement

  function obl_tb_dlb_cycle dlb_at(longint cycle);
    obl_tb_dlb_cycle r;
    if (cycle < 0) return null;
    r = dlb_log[cycle % RING];
    if (r == null || r.cycle != cycle) return null;
    return r;
  endfunction

  function void dlb_begin(longint cycle);
    obl_tb_dlb_cycle r;
    r = new();
    r.cycle = cycle;
    r.held = parked;
    dlb_log[cycle % RING] = r;
  endfunction

  function void dlb_act(int p, obl_tb_dlb_act_e act, obl_tb_dyn d, obl_tb_dyn victim, longint cycle);
    obl_tb_dlb_cycle r;
    r = dlb_at(cycle);
    if (r == null) return;
    r.acted[p] = 1;
    r.act[p] = act;
    r.parker[p] = d;
    r.victim[p] = victim;
  endfunction

  static function bit holds(obl_tb_dyn list[$], obl_tb_dyn d);
    foreach (list[i]) if (list[i] == d) return 1;
    return 0;
  endfunction

  // Loads held at the start of the cycle younger than `than`, leaving aside the one due to
  // leave. When the testbench cannot tell which of several loads was due, one of them is left
  // aside. Loads in `unsure` may have left a cycle earlier and are not counted.
  function int younger_held(obl_tb_dyn held[$], obl_tb_dyn due[$], obl_tb_dyn unsure[$], obl_tb_dyn than,
                            output bit due_skipped);
    int definite;
    int due_count;
    definite = 0;
    due_count = 0;
    foreach (held[i]) begin
      if (held[i] == than || held[i].id < than.id || holds(unsure, held[i])) continue;
      if (holds(due, held[i])) due_count++;
      else definite++;
    end
    due_skipped = due_count > 0;
    return definite + (due_count > 0 ? due_count - 1 : 0);
  endfunction

  // Checked a cycle late, once the load that left in `cycle` is named by its LD1 address
  function void dlb_check(longint cycle);
    obl_tb_dlb_cycle r;
    obl_tb_dlb_cycle earlier;
    obl_tb_dyn held[$];
    obl_tb_dyn due[$];
    obl_tb_dyn unsure[$];
    obl_ssn_t views[$];
    obl_tb_dyn d;
    longint oldest_ready;
    bit due_skipped;
    bit other_pushed;
    int free_min;
    int free_max;
    int younger;
    int q;
    r = dlb_at(cycle);
    if (r == null) return;
    earlier = dlb_at(cycle - 1);

    // Occupied at the start of the cycle: parked in an earlier LD2, not removed or left before
    foreach (r.held[i]) begin
      d = r.held[i];
      if (d.park_cycle > cycle - 2 || (d.killed && d.kill_cycle < cycle) || d.unpark_cycle == cycle) continue;
      held.push_back(d);
    end

    // A load that left a cycle earlier and was squashed before its LD1 is not named, and one that
    // shares its address with a younger parked load may not be named yet
    if (earlier != null && earlier.left && earlier.leaver == null)
      foreach (held[i]) if (held[i].killed && held[i].kill_cycle == cycle) unsure.push_back(held[i]);
    if (earlier != null && earlier.leaver_alts.size() > 0) begin
      unsure = earlier.leaver_alts;
      unsure.push_back(earlier.leaver);
      foreach (unsure[i]) if (!holds(held, unsure[i])) held.push_back(unsure[i]);
    end

    // The load due to leave: the one seen leaving, else the oldest ready one when both LD1 slots
    // held a low half. A ready load never stays otherwise.
    if (r.left && r.leaver != null) begin
      if (holds(held, r.leaver)) due.push_back(r.leaver);
      foreach (r.leaver_alts[i]) if (holds(held, r.leaver_alts[i])) due.push_back(r.leaver_alts[i]);
    end else if (r.left) begin
      foreach (held[i]) if (held[i].killed && held[i].kill_cycle <= cycle + 1) due.push_back(held[i]);
    end else if (r.low_halves) begin
      views = views_at[(cycle - 1) % 4];
      oldest_ready = -1;
      foreach (held[i])
        if (ready_by(held[i], views, 1) && (oldest_ready < 0 || held[i].id < oldest_ready)) oldest_ready = held[i].id;
      foreach (held[i])
        if (ready_by(held[i], views, 0) && (oldest_ready < 0 || held[i].id <= oldest_ready)) due.push_back(held[i]);
    end

    free_max = int'(DLB_ENTRIES) - (held.size() - (unsure.size() > 0 ? 1 : 0));
    free_min = int'(DLB_ENTRIES) - held.size();

    for (int p = 0; p < LOAD_PIPES; p++) begin
      int taken_min;
      int taken_max;
      if (!r.acted[p] || r.act[p] == DLB_GONE) continue;
      d = r.parker[p];
      q = 1 - p;

      // Pipe 0 is served first, and a pipe 0 load squashed in this cycle may have taken an entry
      taken_min = 0;
      taken_max = 0;
      if (p == 1 && r.acted[0] && r.act[0] == DLB_TAKE) begin
        taken_min = 1;
        taken_max = 1;
      end else if (p == 1 && r.acted[0] && r.act[0] == DLB_GONE) begin
        taken_max = 1;
      end

      case (r.act[p])
        DLB_TAKE: begin
          if (free_max - taken_min <= 0) begin
            younger = 0;
            foreach (held[i]) if (held[i].killed && held[i].kill_cycle == cycle && held[i].id > d.id) younger++;
            if (younger == 0)
              tb_error($sformatf("pipe %0d parks %s in cycle %0d into a full delayed-load buffer (%0d loads) without pushing one out",
                                 p, d.describe(), cycle, held.size()));
          end
        end
        DLB_PUSH: begin
          dlb_push_checks++;
          if (free_min - taken_max > 0)
            tb_error($sformatf("pipe %0d pushes out %s for %s in cycle %0d, but the buffer held only %0d loads",
                               p, r.victim[p].describe(), d.describe(), cycle, held.size()));
          if (holds(due, r.victim[p]) && due.size() == 1)
            tb_error($sformatf("pipe %0d pushes out %s in cycle %0d, the load due to leave in that cycle", p,
                               r.victim[p].describe(), cycle));
          younger = younger_held(held, due, unsure, r.victim[p], due_skipped);
          if (due_skipped) dlb_due_younger++;
          if (younger > 0)
            tb_error($sformatf("pipe %0d pushes out %s for %s in cycle %0d while %0d younger loads were parked",
                               p, r.victim[p].describe(), d.describe(), cycle, younger));
          if (p == 1 && r.acted[0] && r.act[0] == DLB_PUSH)
            tb_error($sformatf("both pipes push out a parked load in cycle %0d", cycle));
        end
        DLB_REPLAY: begin
          dlb_replay_checks++;
          if (free_min - taken_max > 0)
            tb_error($sformatf("pipe %0d replays %s in cycle %0d on a delayed-load buffer holding only %0d loads",
                               p, d.describe(), cycle, held.size()));
          younger = younger_held(held, due, unsure, d, due_skipped);
          if (due_skipped) dlb_due_younger++;
          if (younger > 0) begin
            // Only the older of two loads that could push out does so. A take by the other pipe is
            // a push-out of a squashed load when it found no free entry.
            other_pushed = r.acted[q] && (r.act[q] == DLB_PUSH || (r.act[q] == DLB_TAKE && (q == 1 || free_max <= 0)));
            if (!(other_pushed && r.parker[q].id < d.id))
              tb_error($sformatf("pipe %0d replays %s in cycle %0d on a full delayed-load buffer that holds %0d younger parked loads",
                                 p, d.describe(), cycle, younger));
          end
        end
        default: ;
      endcase
    end
  endfunction

  // One result for both halves, by the first row that matches
  function void check_split_ld2(int p, obl_tb_pipe_rec rec, obl_wakeup_t wake, obl_replay_t rep, longint cycle);
    obl_tb_dyn d;
    obl_tb_pipe_outcome_e want;
    obl_replay_cause_e want_cause;
    d = rec.dyn;
    if (d.dead_before(cycle)) begin
      if (wake.valid || rep.valid)
        tb_error($sformatf("pipe %0d LD2 wake-up %0b replay %0b for split %s, discarded before", p, wake.valid,
                           rep.valid, d.describe()));
      rec.outcome = PIPE_IGNORE;
      return;
    end
    if (d.killed) begin
      rec.outcome = PIPE_IGNORE;
      return;
    end
    if (rec.refetch) begin
      if (wake.valid || rep.valid)
        tb_error($sformatf("pipe %0d split %s: wake-up %0b replay %0b, issued with the refetch id", p, d.describe(),
                           wake.valid, rep.valid));
      rec.outcome = PIPE_DEFERRED;
      return;
    end
    want_cause = OBL_REPLAY_L1_MISS;
    if (!rec.tlb.hit) begin
      want = PIPE_REPLAY;
      want_cause = OBL_REPLAY_TLB_MISS;
    end else if (rec.tlb.page_fault || rec.tlb.access_fault) begin
      want = PIPE_FAULT;
      rec.fault_cause = rec.tlb.page_fault ? OBL_EXC_LOAD_PAGE : OBL_EXC_LOAD_ACCESS;
    end else if (!rec.tlb_high.hit) begin
      want = PIPE_REPLAY;
      want_cause = OBL_REPLAY_TLB_MISS;
    end else if (rec.tlb_high.page_fault || rec.tlb_high.access_fault) begin
      want = PIPE_FAULT;
      rec.fault_cause = rec.tlb_high.page_fault ? OBL_EXC_LOAD_PAGE : OBL_EXC_LOAD_ACCESS;
    end else if (!rec.l1.hit || rec.l1.ppn != rec.tlb.ppn || !rec.l1_high.hit || rec.l1_high.ppn != rec.tlb_high.ppn) begin
      want = PIPE_REPLAY;
    end else begin
      want = PIPE_HIT;
    end

    case (want)
      PIPE_HIT: begin
        if (!wake.valid || wake.tag != d.rn.dest_tag || rep.valid)
          tb_error($sformatf("pipe %0d split %s: wake-up %0b tag %0d replay %0b, expected a wake-up of tag %0d", p,
                             d.describe(), wake.valid, wake.tag, rep.valid, d.rn.dest_tag));
        if (prf.ready_at[d.rn.dest_tag] > cycle + 2) prf.ready_at[d.rn.dest_tag] = cycle + 2;
        split_hits++;
      end
      PIPE_REPLAY: begin
        if (!rep.valid || wake.valid || rep.rob_id != d.rob_id || rep.cause != want_cause)
          tb_error($sformatf("pipe %0d split %s: wake-up %0b replay %0b rob %0d cause %0d, expected a replay with cause %0d",
                             p, d.describe(), wake.valid, rep.valid, rep.rob_id, rep.cause, want_cause));
        if (rep.valid) sb.replay_cause[rep.cause]++;
        d.in_pipe = 0;
        d.issue_ok_cycle = cycle + rnd.range(1, cfg.replay_delay_max);
      end
      default: begin
        if (wake.valid || rep.valid)
          tb_error($sformatf("pipe %0d split %s: wake-up %0b replay %0b, expected fault %0d", p, d.describe(),
                             wake.valid, rep.valid, rec.fault_cause));
      end
    endcase
    rec.outcome = want;
  endfunction

  function void check_ld3(int p, longint cycle);
    obl_tb_pipe_rec rec;
    obl_tb_dyn d;
    obl_complete_t comp;
    obl_prf_write_t wr;
    logic [63:0] expected;
    comp = vif.lsu_core_complete_ld3[p];
    wr = vif.lsu_prf_load_write_ld3[p];
    if (wr.valid) writes.push_back(wr);

    // A split load completes one cycle later than a load that does not cross a granule
    rec = at(p, cycle - 4);
    if (rec == null || !rec.split || rec.extract || rec.outcome == PIPE_PARKED) rec = at(p, cycle - 3);
    if (rec != null && rec.split && !rec.extract && rec.issue_cycle == cycle - 3 && rec.outcome != PIPE_PARKED) begin
      if (comp.valid || wr.valid)
        tb_error($sformatf("pipe %0d LD3 completion %0b write %0b three cycles after split %s was taken, expected one cycle later",
                           p, comp.valid, wr.valid, rec.dyn.describe()));
      return;
    end

    if (rec == null || rec.outcome == PIPE_IGNORE || rec.dyn.dead_before(cycle)) begin
      if (comp.valid || wr.valid)
        tb_error($sformatf("pipe %0d LD3 completion %0b write %0b without a live load issued three cycles earlier%s",
                           p, comp.valid, wr.valid, rec == null ? "" : {": ", rec.dyn.describe()}));
      return;
    end
    d = rec.dyn;
    if (d.killed) return;

    case (rec.outcome)
      PIPE_PARKED: begin
        if (comp.valid || wr.valid)
          tb_error($sformatf("pipe %0d LD3 completion %0b write %0b for parked %s", p, comp.valid, wr.valid, d.describe()));
        return;
      end
      PIPE_HIT: begin
        if (rec.extract)
          expected = extend(rec.base_val, int'(d.payload.bypass_shift), d.op.nbytes(), d.op.is_unsigned, d.op.is_fp);
        else if (rec.split)
          expected = extend(64'({rec.l1_high.data, rec.l1.data} >> (8 * int'(rec.vaddr[2:0]))), 0, d.op.nbytes(),
                            d.op.is_unsigned, d.op.is_fp);
        else
          expected = extend(rec.l1.data, int'(rec.vaddr[2:0]), d.op.nbytes(), d.op.is_unsigned, d.op.is_fp);
        if (!wr.valid || wr.tag != d.rn.dest_tag || wr.data != expected)
          tb_error($sformatf("pipe %0d LD3 write valid %0b tag %0d data %016h for %s, expected tag %0d data %016h",
                             p, wr.valid, wr.tag, wr.data, d.describe(), d.rn.dest_tag, expected));
        if (!comp.valid || comp.rob_id != d.rob_id || comp.fault || comp.deferred)
          tb_error($sformatf("pipe %0d LD3 completion valid %0b rob %0d fault %0b deferred %0b for %s", p, comp.valid,
                             comp.rob_id, comp.fault, comp.deferred, d.describe()));
        sb.load_hits++;
      end
      PIPE_FAULT: begin
        if (wr.valid) tb_error($sformatf("pipe %0d writes a register for faulting %s", p, d.describe()));
        if (!comp.valid || comp.rob_id != d.rob_id || !comp.fault || !comp.deferred)
          tb_error($sformatf("pipe %0d LD3 completion valid %0b rob %0d fault %0b deferred %0b for faulting %s, expected fault and deferred",
                             p, comp.valid, comp.rob_id, comp.fault, comp.deferred, d.describe()));
        else if (comp.cause != rec.fault_cause)
          tb_error($sformatf("pipe %0d fault cause %0d for %s, expected %0d", p, comp.cause, d.describe(), rec.fault_cause));
        sb.load_faults++;
      end
      PIPE_DEFERRED: begin
        if (wr.valid) tb_error($sformatf("pipe %0d writes a register for %s, issued with the refetch id", p, d.describe()));
        if (!comp.valid || comp.rob_id != d.rob_id || comp.fault || !comp.deferred)
          tb_error($sformatf("pipe %0d LD3 completion valid %0b rob %0d fault %0b deferred %0b for %s, issued with the refetch id, expected deferred without fault",
                             p, comp.valid, comp.rob_id, comp.fault, comp.deferred, d.describe()));
        else sb.refetch_completions++;
      end
      default: begin
        if (comp.valid || wr.valid)
          tb_error($sformatf("pipe %0d LD3 completion %0b write %0b for replayed %s", p, comp.valid, wr.valid, d.describe()));
        return;
      end
    endcase

    if (!comp.valid) return;

    // ref_ssn and ref_evt of a deferred completion carry no meaning
    if (rec.extract || rec.refetch || comp.deferred) begin
      complete(d, comp, cycle);
      return;
    end
    if (comp.ref_evt != rec.evt_ld1)
      tb_error($sformatf("%s completes with ref_evt %0d, the event count in its LD1 was %0d", d.describe(),
                         comp.ref_evt, rec.evt_ld1));
    // SSN_drained is SSN_commit while the SB is empty, else the last drained SSN
    if (comp.ref_ssn != rec.ssn_ld1 && comp.ref_ssn != rec.ssn_commit_ld1 &&
        !(rec.ssn_alt_valid && comp.ref_ssn == rec.ssn_alt))
      tb_error($sformatf("%s completes with ref_ssn %0d, in its LD1 the last drained SSN was %0d and SSN_commit %0d",
                         d.describe(), comp.ref_ssn, rec.ssn_ld1, rec.ssn_commit_ld1));
    complete(d, comp, cycle);
  endfunction

  function void complete(obl_tb_dyn d, obl_complete_t comp, longint cycle);
    d.completed = 1;
    d.done = 1;
    d.in_pipe = 0;
    d.fault_seen = comp.fault;
    d.deferred = comp.deferred;
    d.ref_ssn = comp.ref_ssn;
    d.ref_evt = comp.ref_evt;
    d.ready = 1;
    d.ready_cycle = cycle + 1;
    if (env != null) env.hook_complete(d, cycle);
  endfunction

  // SSN_drained is known here only to within the values the ref_ssn check accepts
  function void drained_views(output obl_ssn_t views[$]);
    bit alt_valid;
    obl_ssn_t alt;
    views.delete();
    views.push_back(mem.ssn_drained);
    views.push_back(core.ssn_commit_start);
    alt = mem.absorbable_ssn(alt_valid);
    if (alt_valid) views.push_back(alt);
  endfunction

  // A delayed load parks in LD1 when its store has not drained. Returns 1 when it parked.
  function bit park_check(int p, obl_tb_pipe_rec rec, longint cycle);
    obl_ssn_t views[$];
    bit requested;
    bit may_park;
    bit may_go;
    requested = vif.lsu_l1_load_req_ld1[p].valid || vif.lsu_tlb_load_req_ld1[p].valid;
    drained_views(views);
    may_park = 0;
    may_go = 0;
    foreach (views[i]) begin
      if (obl_ssn_newer(rec.dyn.payload.pred_ssn, views[i])) may_park = 1;
      else may_go = 1;
    end
    if (requested) begin
      if (!may_go)
        tb_error($sformatf("pipe %0d delayed %s reads L1 with pred_ssn %0d, SSN_drained is %0d", p,
                           rec.dyn.describe(), rec.dyn.payload.pred_ssn, mem.ssn_drained));
      return 0;
    end
    if (!may_park)
      tb_error($sformatf("pipe %0d delayed %s makes no request, but its store %0d has drained (SSN_drained %0d)",
                         p, rec.dyn.describe(), rec.dyn.payload.pred_ssn, mem.ssn_drained));
    rec.dyn.park_vaddr = prf.load_read_next[p] + core.sext12(rec.dyn.rn.imm);
    rec.outcome = PIPE_PARKED;
    rec.split = int'(rec.dyn.park_vaddr[2:0]) + rec.dyn.op.nbytes() > 8;
    rec.dyn.parked = 1;
    rec.dyn.park_cycle = cycle;
    parked.push_back(rec.dyn);
    parks++;
    return 1;
  endfunction

  function void record_views(longint cycle);
    drained_views(views_at[cycle % 4]);
  endfunction

  function bit ready_by(obl_tb_dyn d, obl_ssn_t views[$], bit every);
    bit any_ready;
    bit all_ready;
    any_ready = 0;
    all_ready = 1;
    foreach (views[v]) begin
      if (obl_ssn_newer(d.payload.pred_ssn, views[v])) all_ready = 0;
      else any_ready = 1;
    end
    return every ? all_ready : any_ready;
  endfunction

  // The load in LD1 now left the buffer last cycle, so it was chosen by SSN_drained two cycles ago
  function void unpark(int p, longint cycle);
    obl_tb_pipe_rec rec;
    obl_tb_dyn d;
    obl_ssn_t views[$];
    logic [63:0] vaddr;
    bit may_be_ready;
    int pick;
    if (!vif.lsu_l1_load_req_ld1[p].valid) return;
    vaddr = vif.lsu_l1_load_req_ld1[p].vaddr;
    views = views_at[(cycle - 2) % 4];
    pick = -1;
    foreach (parked[i]) begin
      d = parked[i];
      if (d.killed || d.park_cycle > cycle - 2) continue;
      may_be_ready = ready_by(d, views, 0);
      if (!may_be_ready) continue;
      if (d.park_vaddr == vaddr && (pick < 0 || d.id < parked[pick].id)) pick = i;
    end
    if (pick < 0) begin
      tb_error($sformatf("pipe %0d LD1 reads %0h after its ready was low, and no ready parked load has that address",
                         p, vaddr));
      return;
    end
    d = parked[pick];
    rec = new();
    rec.dyn = d;
    rec.issue_cycle = cycle - 1;
    rec.depart_views = views;
    foreach (parked[i])
      if (!(parked[i].killed && parked[i].kill_cycle < cycle) && parked[i].park_cycle <= cycle - 2)
        rec.depart_pool.push_back(parked[i]);
    if (named_open(d)) rec.order_pending = 1;
    else order_check(rec);

    // The address does not tell which of two parked loads of one address left when the older one
    // may not have been ready. The LD2 or LD3 result names it later.
    if (!ready_by(d, views, 1))
      foreach (parked[i])
        if (i != pick && !parked[i].killed && parked[i].park_cycle <= cycle - 2 && parked[i].id > d.id &&
            parked[i].park_vaddr == vaddr && ready_by(parked[i], views, 0))
          rec.alts.push_back(parked[i]);
    parked.delete(pick);
    d.parked = 0;
    d.unpark_cycle = cycle;
    if (dlb_at(cycle - 1) != null) begin
      dlb_at(cycle - 1).leaver = d;
      dlb_at(cycle - 1).leaver_alts = rec.alts;
    end
    unparks++;
    rec.from_dlb = 1;
    ring[p][(cycle - 1) % RING] = rec;
  endfunction

  // The oldest ready parked load leaves. A load counts as ready only when every value that
  // SSN_drained may have had in the cycle before the departure has reached its pred_ssn.
  function void order_check(obl_tb_pipe_rec rec);
    rec.order_pending = 0;
    foreach (rec.depart_pool[i])
      if (rec.depart_pool[i] != rec.dyn && rec.depart_pool[i].id < rec.dyn.id &&
          !(rec.depart_pool[i].killed && rec.depart_pool[i].kill_cycle <= rec.issue_cycle) &&
          ready_by(rec.depart_pool[i], rec.depart_views, 1))
        tb_error($sformatf("parked %s leaves the buffer ahead of the older ready %s", rec.dyn.describe(),
                           rec.depart_pool[i].describe()));
  endfunction

  // A parked load that an earlier departure may yet turn out to have been
  function bit named_open(obl_tb_dyn d);
    foreach (ring[q, k])
      if (ring[q][k] != null && ring[q][k].from_dlb && holds(ring[q][k].alts, d)) return 1;
    return 0;
  endfunction

  // Departures whose names are settled now
  function void settle_orders();
    foreach (ring[q, k])
      if (ring[q][k] != null && ring[q][k].order_pending && !named_open(ring[q][k].dyn)) order_check(ring[q][k]);
  endfunction

  function void swap_leaver(obl_tb_pipe_rec rec, obl_tb_dyn left);
    // A later departure of the same address may have been named as this one
    if (!left.parked) begin
      foreach (ring[q, k])
        if (ring[q][k] != null && ring[q][k] != rec && ring[q][k].from_dlb && ring[q][k].dyn == left) begin
          ring[q][k].dyn = rec.dyn;
          rec.dyn.unpark_cycle = left.unpark_cycle;
          left.unpark_cycle = rec.issue_cycle + 1;
          if (dlb_at(ring[q][k].issue_cycle) != null) dlb_at(ring[q][k].issue_cycle).leaver = rec.dyn;
          if (dlb_at(rec.issue_cycle) != null) dlb_at(rec.issue_cycle).leaver = left;
          rec.dyn = left;
          order_check(ring[q][k]);
          order_check(rec);
          return;
        end
      return;
    end
    foreach (parked[k]) if (parked[k] == left) begin
      parked.delete(k);
      break;
    end
    left.parked = 0;
    left.unpark_cycle = rec.dyn.unpark_cycle;
    rec.dyn.parked = 1;
    rec.dyn.unpark_cycle = -1;
    parked.push_back(rec.dyn);
    rec.dyn = left;
    if (dlb_at(rec.issue_cycle) != null) dlb_at(rec.issue_cycle).leaver = left;
    order_check(rec);
  endfunction

  function bit crosses_at(obl_tb_pipe_rec rec, obl_tb_dyn d);
    return int'(rec.vaddr[2:0]) + d.op.nbytes() > 8;
  endfunction

  // Keeps the candidates for the departure whose crossing is `crosses`, naming one of them
  function void settle_crossing(obl_tb_pipe_rec rec, bit crosses);
    obl_tb_dyn keep[$];
    obl_tb_dyn left;
    left = null;
    if (crosses_at(rec, rec.dyn) != crosses)
      foreach (rec.alts[i])
        if (!rec.alts[i].killed && crosses_at(rec, rec.alts[i]) == crosses) begin
          left = rec.alts[i];
          break;
        end
    if (left != null) swap_leaver(rec, left);
    foreach (rec.alts[i])
      if (rec.alts[i] != rec.dyn && crosses_at(rec, rec.alts[i]) == crosses) keep.push_back(rec.alts[i]);
    rec.alts = keep;
    rec.crosses = crosses_at(rec, rec.dyn);
    rec.split = rec.crosses;
    if (dlb_at(rec.issue_cycle) != null) dlb_at(rec.issue_cycle).leaver_alts = keep;
    mark_low_halves(rec.issue_cycle + 1);
  endfunction

  // The ready after a departure tells apart parked loads of one address and different sizes. It
  // is low when the leaving load crosses a granule, and it is also low when the next departure
  // goes to the same pipe, which happens only while the other pipe's LD1 holds a low half. In
  // that case the next LD1 address or the LD2 result decides, a cycle later.
  function void resolve_crossing(int p, longint cycle);
    obl_tb_pipe_rec rec;
    bit crosses;
    bit any_cross;
    bit any_straight;
    rec = at(p, cycle - 1);
    if (rec == null || !rec.from_dlb || rec.alts.size() == 0 || rec.dyn.killed) return;
    crosses = !vif.lsu_core_issue_ready_ld0[p];
    any_cross = crosses_at(rec, rec.dyn);
    any_straight = !any_cross;
    foreach (rec.alts[i])
      if (!rec.alts[i].killed) begin
        if (crosses_at(rec, rec.alts[i])) any_cross = 1;
        else any_straight = 1;
      end
    if (crosses && !any_cross) return;
    if (crosses && any_straight && split_at(1 - p, cycle - 1)) begin
      rec.cross_open = 1;
      rec.crosses = 0;
      rec.split = 0;
      return;
    end
    settle_crossing(rec, crosses);
  endfunction

  // Two cycles after an open departure, the pipe's LD1 holds either the high half of a crossing
  // leaver or the next departure, and a load that does not cross gives its LD2 result now
  function void decide_crossing(int p, longint cycle);
    obl_tb_pipe_rec rec;
    obl_l1_load_req_t req;
    obl_ssn_t views[$];
    bit result;
    bit high;
    bit other;
    bit live;
    rec = at(p, cycle - 2);
    if (rec == null || !rec.cross_open) return;
    rec.cross_open = 0;
    req = vif.lsu_l1_load_req_ld1[p];
    result = vif.lsu_core_wakeup_ld2[p].valid || vif.lsu_core_replay_ld2[p].valid;
    high = req.valid && req.vaddr == rec.vaddr_high;
    other = 0;
    views = views_at[(cycle - 2) % 4];
    foreach (parked[i])
      if (!parked[i].killed && parked[i].park_cycle <= cycle - 2 && parked[i].park_vaddr == req.vaddr &&
          ready_by(parked[i], views, 0))
        other = req.valid;
    live = !rec.dyn.killed;
    foreach (rec.alts[i]) if (!rec.alts[i].killed) live = 1;
    if (result || (other && !high)) begin
      settle_crossing(rec, 0);
      return;
    end
    if (live && !(high && !other))
      tb_error($sformatf("pipe %0d cannot tell whether the load that left the buffer in cycle %0d crosses a granule (%s)",
                         p, rec.issue_cycle, rec.dyn.describe()));
    settle_crossing(rec, 1);
    ready_low[p] = -1;
    if (dlb_at(cycle - 1) != null) dlb_at(cycle - 1).left = 0;
  endfunction

  // LD2 and LD3 results of loads that left the buffer, before this cycle's departures are named
  function void resolve_results(int p, longint cycle);
    obl_tb_pipe_rec rec;
    obl_wakeup_t wake;
    obl_replay_t rep;
    obl_complete_t comp;
    wake = vif.lsu_core_wakeup_ld2[p];
    rep = vif.lsu_core_replay_ld2[p];
    comp = vif.lsu_core_complete_ld3[p];
    rec = at(p, cycle - 2);
    if (rec != null && !rec.split) resolve_leaver(rec, wake.valid, wake.tag, rep.valid, rep.rob_id);
    rec = at(p, cycle - 3);
    if (rec != null && rec.split) resolve_leaver(rec, wake.valid, wake.tag, rep.valid, rep.rob_id);
    if (rec != null && !rec.split) resolve_leaver(rec, 0, '0, comp.valid, comp.rob_id);
    rec = at(p, cycle - 4);
    if (rec != null && rec.split) resolve_leaver(rec, 0, '0, comp.valid, comp.rob_id);
  endfunction

  // The load that left is the one whose destination tag or rob_id the pipe reports. The other
  // goes back to the buffer.
  function void resolve_leaver(obl_tb_pipe_rec rec, bit by_tag, obl_preg_t tag, bit by_rob, obl_rob_id_t rob_id);
    obl_tb_dyn left;
    if (rec == null || rec.alts.size() == 0) return;
    if (!by_tag && !by_rob) return;
    if ((by_tag && rec.dyn.rn.dest_tag == tag) || (by_rob && rec.dyn.rob_id == rob_id)) begin
      rec.alts.delete();
      if (dlb_at(rec.issue_cycle) != null) dlb_at(rec.issue_cycle).leaver_alts.delete();
      return;
    end
    foreach (rec.alts[i]) begin
      left = rec.alts[i];
      if (left.killed) continue;
      if (!((by_tag && left.rn.dest_tag == tag) || (by_rob && left.rob_id == rob_id))) continue;
      swap_leaver(rec, left);
      break;
    end
    rec.alts.delete();
    if (dlb_at(rec.issue_cycle) != null) dlb_at(rec.issue_cycle).leaver_alts.delete();
  endfunction

  // Issue readies: low only in reset, one cycle after it, or for a load leaving the buffer
  function void sample_ready(longint cycle, bit out_of_reset);
    for (int p = 0; p < LOAD_PIPES; p++) if (out_of_reset) resolve_crossing(p, cycle);
    settle_orders();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (!out_of_reset) continue;
      if (vif.lsu_core_issue_ready_ld0[p]) begin
        ready_seen = 1;
        continue;
      end
      if (!ready_seen) continue;
      if (split_at(p, cycle - 1)) continue;
      ready_low[p] = cycle;
      if (dlb_at(cycle) != null) dlb_at(cycle).left = 1;
      if (parked.size() == 0)
        tb_error($sformatf("pipe %0d issue ready low with no parked load and no split load taken in the cycle before", p));
    end
    foreach (parked[i]) if (parked[i].killed) begin
      parked.delete(i);
      break;
    end
  endfunction

  function void apply_writes(longint cycle);
    foreach (writes[i]) prf.write(writes[i].tag, writes[i].data, cycle);
    writes.delete();
  endfunction
endclass
