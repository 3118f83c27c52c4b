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
  longint replay_cause[4];
  longint resets;

  function void reset_counters();
    loads_retired = 0;
    stores_retired = 0;
    flushes = 0;
    foreach (flush_cause[i]) flush_cause[i] = 0;
    replays = 0;
    rename_stalls = 0;
    loads_entered = 0;
    loads_since_reset = 0;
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
    tb_info($sformatf("load pipe: %0d hits, %0d faults, replays %0d l1 / %0d tlb / %0d other, %0d resets",
                      load_hits, load_faults, replay_cause[OBL_REPLAY_L1_MISS],
                      replay_cause[OBL_REPLAY_TLB_MISS],
                      replay_cause[OBL_REPLAY_DLB_FULL] + replay_cause[OBL_REPLAY_PORT], resets));
  endfunction
endclass
