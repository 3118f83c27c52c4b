// Stores merged in one SB entry against a remote write of the same granule

// Each round writes one granule with sb at byte 5 (C) and two equal sw at bytes 0 to 3 (A, then
// B), all merged into one SB entry, and a remote write then changes bytes 2 to 5. The remote write
// lands while the entry waits for the drain (variant 0) or after it drained (variant 1). In
// variant 2 a fence w,w keeps B in an entry of its own: the entry of C and A drains, the remote
// write lands, and B drains after it. Two loads behind held ops read the granule, the first once
// the remote write is taken and the second once every store has drained.
class obl_tb_test_merge_remote_write extends obl_tb_test;
  localparam int ROUNDS = 24;
  localparam int VARIANTS = 3;
  localparam logic [7:0] REMOTE_MASK = 8'h3C;
  localparam int MARK_X = 21;
  localparam int MARK_C = 22;
  localparam int MARK_A = 23;
  localparam int MARK_B = 24;
  localparam int MARK_EARLY = 25;
  localparam int MARK_HOLD_MID = 26;
  localparam int MARK_MID = 27;
  localparam int MARK_HOLD_LATE = 28;
  localparam int MARK_LATE = 29;

  typedef enum int {
    WAIT_ENTER,
    WAIT_STORES,
    WAIT_PULSE,
    WAIT_DRAIN,
    WAIT_REMOTE,
    WAIT_MID_READ,
    WAIT_ALL_DRAINED,
    WAIT_LATE
  } state_e;

  longint unsigned granule_va[ROUNDS];
  logic [63:0]     initial_value[ROUNDS];
  logic [63:0]     store_value[ROUNDS];
  logic [63:0]     byte_value[ROUNDS];
  logic [63:0]     remote_value[ROUNDS];
  logic [63:0]     expected[ROUNDS];
  obl_tb_dyn       stores[ROUNDS][4];
  obl_tb_l1_event  remote[ROUNDS];
  bit              mid_seen[ROUNDS];
  bit              late_seen[ROUNDS];
  longint          mid_issue[ROUNDS];

  int     round;
  state_e state;
  int     released_mark;
  int     reached[VARIANTS];

  function new();
    super.new("merge_remote_write");
  endfunction

  virtual function void configure();
    directed_defaults();
    cfg.reexec_all = 0;
    cfg.max_cycles = 200000;
  endfunction

  function int variant(int r);
    return r % VARIANTS;
  endfunction

  function int store_count(int r);
    return variant(r) == 2 ? 4 : 3;
  endfunction

  function string describe_variant(int r);
    case (variant(r))
      0: return "remote write before the drain of the merged entry";
      1: return "remote write after the drain of the merged entry";
      default: return "remote write between the entry of C and A and the entry of B";
    endcase
  endfunction

  // Bytes 0 to 3 from A and B, byte 5 from C, bytes 2 to 5 from the remote write where it lands
  // after the store that wrote them
  function logic [63:0] final_value(int r);
    logic [63:0] v;
    v = initial_value[r];
    v[31:0] = store_value[r][31:0];
    v[47:40] = byte_value[r][7:0];
    case (variant(r))
      0: v[39:32] = remote_value[r][39:32];
      1: v[47:16] = remote_value[r][47:16];
      default: v[47:32] = remote_value[r][47:32];
    endcase
    return v;
  endfunction

  function obl_tb_op marked(obl_tb_op op, int mark, int r);
    op.mark = mark;
    op.tag = r;
    return op;
  endfunction

  function void held_load(int hold_mark, int load_mark, int r, int reg_base, int dest);
    obl_tb_op op;
    int page;
    page = cfg.page_of(granule_va[r]);
    void'(marked(alu(reg_base, cfg.base_value(page), 1000000), hold_mark, r));
    op = marked(add(TB_LOAD), load_mark, r);
    op.dest = dest;
    op.base = reg_base;
    op.imm = 12'(granule_va[r] - cfg.base_value(page));
  endfunction

  virtual function void build();
    obl_tb_op op;
    for (int r = 0; r < ROUNDS; r++) begin
      granule_va[r] = addr(1 + r % 2, 2 * r + 1, r % 8);
      initial_value[r] = 64'h6A6B_6C6D_6E6F_7071 ^ (64'(r) << 48);
      store_value[r] = 64'h0000_0000_A1A2_A3A4 ^ 64'(r * 257);
      byte_value[r] = 64'hC5 ^ 64'(r);
      remote_value[r] = 64'hE7E6_E5E4_E3E2_E1E0 ^ (64'(r) << 24);
      expected[r] = final_value(r);
      set_granule(granule_va[r], initial_value[r]);

      barrier();
      op = alu(10, store_value[r], 1);
      op.group_start = 1;
      void'(alu(11, byte_value[r], 1));
      void'(alu(12, 64'h5A5A_0000_0000_0000 | 64'(r), 1));
      if (variant(r) == 2) void'(marked(store(12, addr(0, 40 + r, 0)), MARK_X, r));
      void'(marked(store(11, granule_va[r] + 5, OBL_SIZE_B), MARK_C, r));
      void'(marked(store(10, granule_va[r], OBL_SIZE_W), MARK_A, r));
      if (variant(r) == 2) void'(fence(4'b0001, 4'b0001));
      void'(marked(store(10, granule_va[r], OBL_SIZE_W), MARK_B, r));
      void'(marked(load(13, granule_va[r]), MARK_EARLY, r));
      held_load(MARK_HOLD_MID, MARK_MID, r, 20, 21);
      held_load(MARK_HOLD_LATE, MARK_LATE, r, 22, 23);
    end

    // The reference model settles the stores that the last drain write of a granule may have
    // carried only at the next drain, so one more store follows the last round
    barrier();
    op = alu(10, 64'h0123_4567_89AB_CDEF, 1);
    op.group_start = 1;
    void'(store(10, addr(0, 63, 7)));
    barrier();
  endfunction

  function obl_tb_dyn store_of(int r, int mark);
    return stores[r][mark-MARK_X];
  endfunction

  function bit all_retired(int r);
    int n;
    n = 0;
    for (int m = 0; m < 4; m++) if (stores[r][m] != null) n++;
    return n == store_count(r);
  endfunction

  function bit all_drained(int r);
    longint when;
    for (int m = 0; m < 4; m++) if (stores[r][m] != null && !env.mem.drained_by(stores[r][m], when)) return 0;
    return 1;
  endfunction

  // A held op is found again after a refetch
  function void release_held(int mark, longint c);
    released_mark = mark;
    foreach (env.core.rob[i]) begin
      obl_tb_dyn d;
      d = env.core.rob[i];
      if (d.op.mark == mark && d.op.tag == round && !d.killed && d.exec_cycle > c + 1) d.exec_cycle = c + 1;
    end
  endfunction

  virtual function void on_enter(obl_tb_dyn group[$], longint c);
    if (state != WAIT_ENTER || round >= ROUNDS) return;
    foreach (group[i])
      if (group[i].op.tag == round && group[i].op.mark inside {MARK_X, MARK_C}) begin
        env.l1.drain_hold = 1;
        state = WAIT_STORES;
      end
  endfunction

  virtual function void on_cycle(longint c);
    if (round >= ROUNDS) return;
    if (released_mark != 0) release_held(released_mark, c);
    case (state)
      WAIT_STORES:
        if (all_retired(round)) begin
          case (variant(round))
            0: begin
              remote[round] = env.l1.push_write(env.tlb.translate(granule_va[round]), REMOTE_MASK,
                                                remote_value[round]);
              state = WAIT_REMOTE;
            end
            1: begin
              env.l1.drain_hold = 0;
              state = WAIT_DRAIN;
            end
            default: begin
              // One cycle of drain ready takes the entries of X and of C and A on the two ports
              env.l1.drain_hold = 0;
              state = WAIT_PULSE;
            end
          endcase
        end
      WAIT_PULSE: begin
        env.l1.drain_hold = 1;
        remote[round] = env.l1.push_write(env.tlb.translate(granule_va[round]), REMOTE_MASK, remote_value[round]);
        state = WAIT_REMOTE;
      end
      WAIT_DRAIN:
        if (store_of(round, MARK_A) != null && store_of(round, MARK_A).drained) begin
          env.l1.drain_hold = 1;
          remote[round] = env.l1.push_write(env.tlb.translate(granule_va[round]), REMOTE_MASK,
                                            remote_value[round]);
          state = WAIT_REMOTE;
        end
      WAIT_REMOTE:
        if (remote[round].taken_cycle >= 0) begin
          mid_issue[round] = -1;
          release_held(MARK_HOLD_MID, c);
          state = WAIT_MID_READ;
        end

      // A load that reads L1 while newer bytes of its granule wait in the SB misspeculates, and
      // its refetch is delayed on the last store, so the drains resume once it has read L1
      WAIT_MID_READ:
        if (mid_issue[round] >= 0 && c > mid_issue[round] + 4) begin
          env.l1.drain_hold = 0;
          state = WAIT_ALL_DRAINED;
        end
      WAIT_ALL_DRAINED:
        if (all_drained(round)) begin
          release_held(MARK_HOLD_LATE, c);
          state = WAIT_LATE;
        end
      WAIT_LATE:
        if (mid_seen[round] && late_seen[round]) begin
          released_mark = 0;
          round++;
          state = WAIT_ENTER;
        end
      default: ;
    endcase
  endfunction

  virtual function void on_issue(obl_tb_dyn d, int pipe, longint c);
    if (round < ROUNDS && d.op.mark == MARK_MID && d.op.tag == round && mid_issue[round] < 0) mid_issue[round] = c;
  endfunction

  virtual function void on_retire(obl_tb_dyn d, longint c);
    int r;
    logic [63:0] value;
    r = d.op.tag;
    if (r < 0 || r >= ROUNDS) return;
    if (d.is_store() && d.op.mark inside {MARK_X, MARK_C, MARK_A, MARK_B}) stores[r][d.op.mark-MARK_X] = d;
    if (!(d.op.mark inside {MARK_MID, MARK_LATE})) return;
    value = env.prf.read(d.value_tag());
    if (d.op.mark == MARK_MID) mid_seen[r] = 1;
    else late_seen[r] = 1;
    if (value != expected[r])
      tb_error($sformatf("round %0d (%s): %s returned %016h, expected %016h", r, describe_variant(r),
                         d.describe(), value, expected[r]));
  endfunction

  virtual function bit busy();
    return round < ROUNDS;
  endfunction

  // The drain order that each round was built for, from the drain cycles of the reference model
  function bit order_reached(int r, output string what);
    longint taken;
    longint a_drain;
    longint b_drain;
    what = "";
    if (store_of(r, MARK_A) == null || store_of(r, MARK_B) == null || store_of(r, MARK_C) == null ||
        remote[r] == null) begin
      what = "stores or remote write missing";
      return 0;
    end
    taken = remote[r].taken_cycle;
    a_drain = store_of(r, MARK_A).drain_cycle;
    b_drain = store_of(r, MARK_B).drain_cycle;
    if (store_of(r, MARK_C).drain_cycle != a_drain) what = "C and A drained apart";
    else if (variant(r) == 0 && !(taken < a_drain && b_drain == a_drain))
      what = "the merged entry did not drain after the remote write";
    else if (variant(r) == 1 && !(a_drain < taken && b_drain == a_drain))
      what = "the merged entry did not drain before the remote write";
    else if (variant(r) == 2 && !(a_drain < taken && taken < b_drain))
      what = "B did not drain on its own after the remote write";
    if (what != "")
      what = $sformatf("%s (remote write taken in cycle %0d, A drained in %0d, B in %0d)", what, taken, a_drain,
                       b_drain);
    return what == "";
  endfunction

  virtual function void final_check();
    string what;
    for (int r = 0; r < ROUNDS; r++) begin
      if (!mid_seen[r] || !late_seen[r]) begin
        tb_error($sformatf("round %0d (%s): a held load did not retire", r, describe_variant(r)));
        continue;
      end
      if (order_reached(r, what)) reached[variant(r)]++;
      else tb_error($sformatf("round %0d (%s): %s", r, describe_variant(r), what));
    end
    for (int v = 0; v < VARIANTS; v++) need(describe_variant(v), reached[v], ROUNDS / VARIANTS);
    need("load bytes that only one reading of a drain write allowed", env.mem.open_bytes, ROUNDS / VARIANTS);
  endfunction
endclass
