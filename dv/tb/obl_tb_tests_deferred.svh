// Faulted loads whose page becomes valid before their commit lookup

// The target is ld x20, 0x100(x4) at VA 0x4000_3100, the first op after reset, with REEXEC_ALL
// clear and no store in flight. The DTLB model answers its load-pipe lookup with a hit and a page
// fault (+ACCESS_FAULT=1: an access fault), and the page is made valid when the load completes,
// as another hart writing the PTE would. Memory holds a pointer whose low byte is 0x01 and the
// destination tag holds 0, so a load that keeps no value is seen. The commit lookup hits without a
// fault, so the load must be performed at commit and retire with memory's value. An lbu behind it
// takes that value as its base, so it can only issue once the commit write has woken it.
// +FAULT_HALF=low or high moves the target to VA 0x4000_2FFC, across a page, with that half faulted.
class obl_tb_test_fault_cleared_at_commit extends obl_tb_test;
  localparam int BASE_REG = 4;
  localparam int TARGET_REG = 20;
  localparam int CONSUMER_REG = 21;
  localparam logic [63:0] BASE_VALUE = 64'h4000_3000;
  localparam longint unsigned LOW_VPN = 64'h40002;
  localparam longint unsigned HIGH_VPN = 64'h40003;
  localparam int MARK_TARGET = 61;
  localparam int MARK_CONSUMER = 62;

  obl_tb_page_kind_e fault_kind = PAGE_FAULT;
  string             fault_half = "none";
  obl_tb_page        faulted;
  longint unsigned   target_va;
  logic [63:0]       pointer;

  obl_tb_dyn target;
  int        target_pipe = -1;
  int        fault_completions;
  int        page_cleared;
  int        target_retired;
  int        consumer_retired;
  longint    consumer_issue = -1;
  longint    commit_write_at = -1;
  int        reads_at_commit;

  function new();
    super.new("fault_cleared_at_commit");
  endfunction

  virtual function void configure();
    int value;
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.fault_pages = 0;
    if ($value$plusargs("ACCESS_FAULT=%d", value) && value != 0) fault_kind = PAGE_ACCESS;
    void'($value$plusargs("FAULT_HALF=%s", fault_half));
    if (fault_half != "none" && fault_half != "low" && fault_half != "high")
      $fatal(1, "+FAULT_HALF takes none, low or high");
  endfunction

  function void set_bytes(longint unsigned va, logic [63:0] value);
    for (int i = 0; i < 8; i++) env.mem.set_initial(64'(env.tlb.translate(va + 64'(i))), value[8*i+:8]);
  endfunction

  virtual function void build();
    obl_tb_page low_page;
    obl_tb_page high_page;
    obl_tb_op op;
    bit split;
    split = fault_half != "none";

    // Pages, lines and the base register, which no other op writes
    low_page = env.tlb.add_page(LOW_VPN, PPN_W'(64'h4A02), (fault_half == "low") ? fault_kind : PAGE_NORMAL);
    high_page = env.tlb.add_page(HIGH_VPN, PPN_W'(64'h4A03), (fault_half == "low") ? PAGE_NORMAL : fault_kind);
    faulted = (fault_half == "low") ? low_page : high_page;
    target_va = split ? BASE_VALUE - 64'd4 : BASE_VALUE + 64'h100;
    env.l1.add_line(64'(env.tlb.translate(target_va)) >> 6);
    env.l1.add_line(64'(env.tlb.translate(target_va + 64'd7)) >> 6);
    env.core.init_value[BASE_REG] = BASE_VALUE;
    env.prf.value[BASE_REG] = BASE_VALUE;

    // A pointer into page 0 with 0x01 in its low byte
    pointer = cfg.page_base(0) + 64'h801;
    set_bytes(target_va, pointer);

    op = add(TB_LOAD);
    op.dest = TARGET_REG;
    op.base = BASE_REG;
    op.imm = 12'(target_va - BASE_VALUE);
    op.size = OBL_SIZE_D;
    op.mark = MARK_TARGET;
    op.group_start = 1;
    op = add(TB_LOAD);
    op.dest = CONSUMER_REG;
    op.base = TARGET_REG;
    op.imm = 12'h7;
    op.size = OBL_SIZE_B;
    op.is_unsigned = 1;
    op.mark = MARK_CONSUMER;
    void'(alu(22, 64'h22, 1));
    barrier();
  endfunction

  virtual function void on_issue(obl_tb_dyn d, int pipe, longint c);
    if (d.op.mark == MARK_CONSUMER && consumer_issue < 0) consumer_issue = c;
    if (d.op.mark != MARK_TARGET || target_pipe >= 0) return;
    target = d;
    target_pipe = pipe;
    if (env.prf.value[d.rn.dest_tag] != 0)
      tb_error($sformatf("destination tag %0d of %s holds %016h before the load, the case needs 0", d.rn.dest_tag,
                         d.describe(), env.prf.value[d.rn.dest_tag]));
    tb_info($sformatf("%s issued to pipe %0d in cycle %0d, destination tag %0d", d.describe(), pipe, c, d.rn.dest_tag));
  endfunction

  // The translation becomes valid after the load-pipe lookup and before the commit lookup
  virtual function void on_complete(obl_tb_dyn d, longint c);
    if (d.op.mark != MARK_TARGET || !d.fault_seen) return;
    fault_completions++;
    if (faulted.kind != PAGE_NORMAL) begin
      faulted.kind = PAGE_NORMAL;
      page_cleared++;
      tb_info($sformatf("%s completed with fault and deferred %0b in cycle %0d, page %0h made valid", d.describe(),
                        d.deferred, c, faulted.vpn));
    end
  endfunction

  virtual function void on_sample(longint c);
    if (target != null && target.commit_writes > 0 && commit_write_at < 0) commit_write_at = target.commit_write_cycle;
  endfunction

  virtual function void on_flush(obl_flush_t f, obl_tb_dyn d, longint c);
    if (d != null && d.op.mark == MARK_TARGET)
      tb_error($sformatf("%s flushed with cause %0d, its commit lookup finds no fault", d.describe(), f.cause));
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    logic [63:0] value;
    value = env.prf.read(d.value_tag());
    if (d.op.mark == MARK_TARGET) begin
      target_retired++;
      reads_at_commit = d.reads;
      if (value != pointer)
        tb_error($sformatf("%s retired with %016h, memory holds %016h", d.describe(), value, pointer));
      tb_info($sformatf("%s retired in cycle %0d with %016h, %0d commit-port reads, deferred %0b", d.describe(), c,
                        value, d.reads, d.deferred));
    end
    if (d.op.mark == MARK_CONSUMER) consumer_retired++;
  endfunction

  virtual function void final_check();
    need("target loads faulting in the load pipe", fault_completions, 1);
    need("pages made valid before the commit lookup", page_cleared, 1);
    need("target loads retired", target_retired, 1);
    need("commit-port reads of the target", reads_at_commit, fault_half == "none" ? 1 : 2);
    need("consumers retired", consumer_retired, 1);
    if (consumer_issue >= 0 && commit_write_at >= 0 && consumer_issue <= commit_write_at)
      tb_error($sformatf("the consumer issued in cycle %0d, not after the target's commit write in cycle %0d",
                         consumer_issue, commit_write_at));
    tb_info($sformatf("fault_cleared_at_commit: %s%s, target on pipe %0d, commit write in cycle %0d, consumer issued in cycle %0d",
                      fault_kind == PAGE_ACCESS ? "access fault" : "page fault",
                      fault_half == "none" ? "" : {" on the ", fault_half, " half"}, target_pipe, commit_write_at,
                      consumer_issue));
  endfunction
endclass
