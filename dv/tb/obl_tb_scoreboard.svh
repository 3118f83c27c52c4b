// Counts that the engine's registers and the tests are checked against

class obl_tb_scoreboard;
  // Since the last reset, as the counters see them
  longint loads_retired;
  longint stores_retired;
  longint flushes;
  longint flush_cause[8];
  longint replays;
  longint rename_stalls;
  longint loads_entered;
  longint loads_since_reset;
  longint deferred_since_reset;
  // Loads that verify never re-executes: split loads with a destination and loads without one
  longint unfiltered_since_reset;

  // Whole run
  longint total_retired;
  longint total_loads;
  longint total_stores;
  longint total_flushes;
  longint total_flush_cause[8];
  longint squashes;
  longint squashed_ops;
  longint wrong_path_ops;
  longint load_faults;
  longint load_hits;
  longint refetch_completions;
  longint deferred_entered;
  longint deferred_retired;
  longint replay_cause[4];
  longint resets;

  // Load outcomes at RN2, and those seen in a flush cycle, which the counters may leave out
  longint outcome_seen[4];
  longint outcome_wrong_path[4];
  longint outcome_in_flush[4];
  longint outcome_retired[4];
  longint outcome_since_reset[4];
  longint outcome_flush_since_reset[4];
  longint outcome_holds;
  longint orphan_frees;
  longint unexplained_stalls;
  longint flush_stalls;
  longint flush_stall_longest;
  longint pred_stalls;
  longint pred_stall_runs;
  longint pred_stall_longest;
  longint outcome_killed[4];
  longint flush_from_outcome[4][8];
  longint bypass_killed_by[8];

  // Reservation as the specification defines it, apart from the L1's own choices. An LR sets it
  // on its line, and an SC, a report of the line or an LR of another line ends it. A drain write
  // of this core to the line leaves either outcome allowed.
  bit              sc_reserved;
  longint unsigned sc_line;
  bit              sc_drained_since;
  longint          sc_succeeded;
  longint          sc_failed_reserved;
  longint          sc_failed_unreserved;
  longint          sc_succeeded_after_drain;
  longint          sc_drains_to_line;
  longint          sc_drain_clears;

  function void sc_reserve(longint unsigned line);
    sc_reserved = 1;
    sc_line = line;
    sc_drained_since = 0;
  endfunction

  function void sc_report(longint unsigned line);
    if (sc_reserved && sc_line == line) sc_reserved = 0;
  endfunction

  function void sc_drain(longint unsigned line, bit cleared);
    if (!sc_reserved || sc_line != line) return;
    sc_drained_since = 1;
    sc_drains_to_line++;
    if (cleared) sc_drain_clears++;
  endfunction

  // A failed SC is always allowed. A successful one needs the reservation on its own line.
  function void sc_performed(obl_tb_dyn d, longint unsigned line, bit failed);
    bit held;
    held = sc_reserved && sc_line == line;
    if (!failed && !held)
      tb_error($sformatf("%s succeeded without a reservation on line %0h (%s)", d.describe(), line,
                         sc_reserved ? $sformatf("the reservation is on line %0h", sc_line) :
                                       "no LR since the last SC or report of the line"));
    if (!failed) begin
      sc_succeeded++;
      if (sc_drained_since) sc_succeeded_after_drain++;
    end else if (held) sc_failed_reserved++;
    else sc_failed_unreserved++;
    sc_reserved = 0;
  endfunction

  function void reset_counters();
    loads_retired = 0;
    stores_retired = 0;
    flushes = 0;
    foreach (flush_cause[i]) flush_cause[i] = 0;
    replays = 0;
    rename_stalls = 0;
    loads_entered = 0;
    loads_since_reset = 0;
    deferred_since_reset = 0;
    unfiltered_since_reset = 0;
    foreach (outcome_since_reset[i]) begin
      outcome_since_reset[i] = 0;
      outcome_flush_since_reset[i] = 0;
    end
  endfunction

  function void count_outcome(obl_outcome_e outcome, bit flushing, bit wrong_path);
    outcome_seen[outcome]++;
    if (wrong_path) outcome_wrong_path[outcome]++;
    if (flushing) begin
      outcome_in_flush[outcome]++;
      outcome_flush_since_reset[outcome]++;
    end else begin
      outcome_since_reset[outcome]++;
    end
  endfunction

  function void count_retired_outcome(obl_outcome_e outcome);
    outcome_retired[outcome]++;
  endfunction

  function void count_flush(obl_flush_cause_e cause);
    flushes++;
    total_flushes++;
    flush_cause[cause]++;
    total_flush_cause[cause]++;
  endfunction

  function void report();
    tb_info($sformatf("retired %0d ops (%0d loads, %0d stores), %0d flushes (misspec %0d, reexec %0d, exception %0d, interrupt %0d, tlb %0d), %0d squashes killing %0d ops, %0d wrong-path ops",
                      total_retired, total_loads, total_stores, total_flushes,
                      total_flush_cause[OBL_FLUSH_MISSPEC], total_flush_cause[OBL_FLUSH_REEXEC],
                      total_flush_cause[OBL_FLUSH_EXCEPTION], total_flush_cause[OBL_FLUSH_INTERRUPT],
                      total_flush_cause[OBL_FLUSH_TLB_MISS], squashes, squashed_ops, wrong_path_ops));
    tb_info($sformatf("load pipe: %0d hits, %0d faults, %0d refetched loads completed deferred, replays %0d l1 / %0d tlb / %0d other, %0d resets",
                      load_hits, load_faults, refetch_completions, replay_cause[OBL_REPLAY_L1_MISS],
                      replay_cause[OBL_REPLAY_TLB_MISS],
                      replay_cause[OBL_REPLAY_DLB_FULL] + replay_cause[OBL_REPLAY_PORT], resets));
    tb_info($sformatf("loads performed at commit: %0d entered C1 deferred, %0d retired", deferred_entered,
                      deferred_retired));
    tb_info($sformatf("load outcomes at rename: normal %0d, delayed %0d, direct %0d, extract %0d; wrong path: delayed %0d, direct %0d, extract %0d; retired: normal %0d, delayed %0d, direct %0d, extract %0d; %0d rename holds for an outcome, %0d tags returned after a discarded bypass, %0d predictor stalls past the bound",
                      outcome_seen[OBL_OUTCOME_NORMAL], outcome_seen[OBL_OUTCOME_DELAYED],
                      outcome_seen[OBL_OUTCOME_DIRECT], outcome_seen[OBL_OUTCOME_EXTRACT],
                      outcome_wrong_path[OBL_OUTCOME_DELAYED], outcome_wrong_path[OBL_OUTCOME_DIRECT],
                      outcome_wrong_path[OBL_OUTCOME_EXTRACT],
                      outcome_retired[OBL_OUTCOME_NORMAL], outcome_retired[OBL_OUTCOME_DELAYED],
                      outcome_retired[OBL_OUTCOME_DIRECT], outcome_retired[OBL_OUTCOME_EXTRACT],
                      outcome_holds, orphan_frees, unexplained_stalls));
    tb_info($sformatf("predictor stalls with room in the SRQ: %0d cycles within %0d of a flush (longest run %0d), %0d cycles in %0d runs elsewhere (longest run %0d, bound %0d)",
                      flush_stalls, FLUSH_TRAIN_CYCLES, flush_stall_longest, pred_stalls, pred_stall_runs,
                      pred_stall_longest, PRED_STALL_BOUND));
    tb_info($sformatf("correct-path loads discarded by a flush: normal %0d, delayed %0d, direct %0d, extract %0d; flushes raised by a direct load: misspec %0d, exception %0d, other %0d; by an extract load: misspec %0d, exception %0d, other %0d",
                      outcome_killed[OBL_OUTCOME_NORMAL], outcome_killed[OBL_OUTCOME_DELAYED],
                      outcome_killed[OBL_OUTCOME_DIRECT], outcome_killed[OBL_OUTCOME_EXTRACT],
                      flush_from_outcome[OBL_OUTCOME_DIRECT][OBL_FLUSH_MISSPEC],
                      flush_from_outcome[OBL_OUTCOME_DIRECT][OBL_FLUSH_EXCEPTION],
                      other_flushes(OBL_OUTCOME_DIRECT),
                      flush_from_outcome[OBL_OUTCOME_EXTRACT][OBL_FLUSH_MISSPEC],
                      flush_from_outcome[OBL_OUTCOME_EXTRACT][OBL_FLUSH_EXCEPTION],
                      other_flushes(OBL_OUTCOME_EXTRACT)));
    tb_info($sformatf("correct-path bypass loads discarded by flush cause: misspec %0d, reexec %0d, exception %0d, interrupt %0d, tlb %0d",
                      bypass_killed_by[OBL_FLUSH_MISSPEC], bypass_killed_by[OBL_FLUSH_REEXEC],
                      bypass_killed_by[OBL_FLUSH_EXCEPTION], bypass_killed_by[OBL_FLUSH_INTERRUPT],
                      bypass_killed_by[OBL_FLUSH_TLB_MISS]));
    tb_info($sformatf("SC outcomes: %0d succeeded (%0d after a drain write to the reserved line), %0d failed with the reservation held, %0d failed without one; %0d drain writes to a reserved line, %0d of them cleared it",
                      sc_succeeded, sc_succeeded_after_drain, sc_failed_reserved, sc_failed_unreserved,
                      sc_drains_to_line, sc_drain_clears));
  endfunction

  function longint other_flushes(obl_outcome_e outcome);
    longint n;
    n = 0;
    foreach (flush_from_outcome[outcome][c])
      if (c != OBL_FLUSH_MISSPEC && c != OBL_FLUSH_EXCEPTION) n += flush_from_outcome[outcome][c];
    return n;
  endfunction
endclass
