// Random source and run knobs

// xorshift64*, kept apart from $urandom so that a run depends on its seed only
class obl_tb_rand;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 1;
    void'(next());
  endfunction

  function longint unsigned next();
    state = state ^ (state >> 12);
    state = state ^ (state << 25);
    state = state ^ (state >> 27);
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // Inclusive range
  function int range(int lo, int hi);
    longint unsigned span;
    if (hi <= lo) return lo;
    span = longint'(hi - lo) + 1;
    return lo + int'(next() % span);
  endfunction

  function bit chance(int pct);
    return range(0, 99) < pct;
  endfunction

  function bit chance_pm(int per_mille);
    return range(0, 999) < per_mille;
  endfunction
endclass

typedef enum int {
  PAGE_NORMAL,
  PAGE_FAULT,
  PAGE_ACCESS,
  PAGE_READ_ONLY
} obl_tb_page_kind_e;

class obl_tb_cfg;
  string       test_name;
  int unsigned seed;

  // Program
  bit directed = 0;
  int num_ops = 2000;
  int pct_load = 30;
  int pct_store = 20;
  int pct_branch = 8;
  int pct_fence = 1;
  int pct_exc = 0;
  int pct_mispredict = 25;
  int pct_fp = 10;
  int pct_unsigned = 50;
  int pct_base_rewrite = 4;
  int pct_misaligned = 0;
  int pct_inner_misaligned = 0;
  int pct_fault = 0;
  int pct_atomic = 0;
  int pct_split = 0;
  int pct_pattern = 30;
  int alu_delay_max = 6;
  int branch_delay_min = 2;
  int branch_delay_max = 16;
  int group_min = 1;
  int group_max = 6;
  bit wrong_path = 1;

  // Random programs repeat a body of this many ops with its PCs, so the predictor trains
  int loop_body = 0;

  // Extract ops are held this many cycles after rename before they may issue, and optionally
  // until every older op has retired
  int extract_hold = 0;
  bit extract_after_retire = 0;

  // Footprint: page 0 holds the hot lines that most accesses share
  int normal_pages = 3;
  bit fault_pages = 1;
  int hot_lines = 2;
  int hot_granules = 2;
  int pct_hot = 80;
  int lines_per_page = 16;

  // L1
  int pct_l1_present = 70;
  int fill_min = 3;
  int fill_max = 30;
  int pct_ppn_mismatch = 1;
  int evict_pm = 4;
  int ext_write_pm = 4;
  int pct_drain_ready = 70;
  bit refill_after_inval = 0;
  bit l1_take_back = 0;

  // DTLB
  int pct_tlb_present = 90;
  int tlb_fill_min = 3;
  int tlb_fill_max = 20;
  int tlb_evict_pm = 2;

  // Scheduler
  int replay_delay_max = 10;
  int pct_issue_random = 30;

  // Interrupts, registers, resets
  int irq_pm = 0;
  bit reexec_all = 1;
  int csr_read_pm = 5;
  int resets = 0;

  // Run limits
  int     watchdog_cycles = 5000;
  longint max_cycles = 400000;

  // Pages, one base register each (x1 upwards)
  longint unsigned   page_vpn[$];
  obl_tb_page_kind_e page_kind[$];

  function void build_pages();
    page_vpn.delete();
    page_kind.delete();
    for (int i = 0; i < normal_pages; i++) begin
      page_vpn.push_back(64'h40000 + 64'(i) * 64'h11);
      page_kind.push_back(PAGE_NORMAL);
    end
    if (fault_pages) begin
      page_vpn.push_back(64'h50000);
      page_kind.push_back(PAGE_FAULT);
      page_vpn.push_back(64'h50023);
      page_kind.push_back(PAGE_ACCESS);
      page_vpn.push_back(64'h50045);
      page_kind.push_back(PAGE_READ_ONLY);
    end
    if (page_vpn.size() > 6) $fatal(1, "at most six pages have a base register");
  endfunction

  function longint unsigned page_base(int index);
    return page_vpn[index] << 12;
  endfunction

  // Base registers point at the middle of their page so that a 12-bit offset reaches all of it
  function longint unsigned base_value(int index);
    return page_base(index) + 64'h800;
  endfunction

  function int page_of(longint unsigned vaddr);
    foreach (page_vpn[i]) if (page_vpn[i] == (vaddr >> 12)) return i;
    return -1;
  endfunction

  function void apply_plusargs();
    int value;
    if ($value$plusargs("REEXEC_ALL=%d", value)) reexec_all = value != 0;
    if ($value$plusargs("OPS=%d", value)) num_ops = value;
    if ($value$plusargs("WATCHDOG=%d", value)) watchdog_cycles = value;
    if ($value$plusargs("FP=%d", value)) pct_fp = value;
    if ($value$plusargs("ATOMIC=%d", value)) pct_atomic = value;
    if ($value$plusargs("SPLIT=%d", value)) pct_split = value;
    if ($value$plusargs("L1_TAKE_BACK=%d", value)) l1_take_back = value != 0;
  endfunction
endclass
