// Reference model: architectural memory with per-byte history, drain and load checks

class obl_tb_byte;
  byte unsigned value[$];
  longint       start[$];
  int           load_floor;

  // One record per committed store that drained into this byte, in program order
  longint unsigned rec_id[$];
  int              rec_ver[$];
  byte unsigned    rec_val[$];
  bit              rec_over[$];
endclass

// A load byte that only one reading of the last drain write allows: the older store was carried
// by that write (from_memory), or it was still in the SB
class obl_tb_open_read;
  obl_tb_dyn       load;
  obl_tb_dyn       store;
  longint unsigned pa;
  byte unsigned    value;
  bit              from_memory;
endclass

class obl_tb_refmem;
  obl_tb_byte      bytes[longint unsigned];
  longint unsigned seed;

  // Stores that entered C1 and have not drained, in program order
  obl_tb_dyn pending[$];

  // Last drain write, for stores that it covered with equal bytes
  bit           last_valid;
  obl_granule_t last_granule;
  logic [7:0]   last_mask;
  logic [63:0]  last_data;
  longint       last_cycle;
  int           last_ver[8];

  // Load bytes checked since the last drain write that depend on what it carried
  obl_tb_open_read open_reads[$];

  bit        trace;
  obl_ssn_t  ssn_drained;
  obl_tb_dyn last_store;
  obl_tb_dyn fence_store;
  bit        fence_active;

  // Loads younger than an LR or AMO with aq must read memory as it stood after it was performed
  longint    order_floor = -1;

  int drains;
  int drained_stores;
  int loads_checked;
  int bytes_from_store;
  int bytes_from_memory;
  int stale_window_bytes;
  int open_bytes;

  function new(longint unsigned seed);
    this.seed = seed;
  endfunction

  function byte unsigned init_value(longint unsigned pa);
    longint unsigned x;
    x = (pa + 64'h1234_5678) * 64'h9E37_79B9_7F4A_7C15 ^ seed;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x[39:32];
  endfunction

  function obl_tb_byte get(longint unsigned pa);
    obl_tb_byte b;
    if (!bytes.exists(pa)) begin
      b = new();
      b.value.push_back(init_value(pa));
      b.start.push_back(0);
      bytes[pa] = b;
    end
    return bytes[pa];
  endfunction

  function void set_initial(longint unsigned pa, byte unsigned val);
    obl_tb_byte b;
    b = get(pa);
    if (b.value.size() != 1) tb_error($sformatf("initial value set after a write at %0h", pa));
    b.value[0] = val;
  endfunction

  function byte unsigned read(longint unsigned pa, longint cycle);
    obl_tb_byte b;
    b = get(pa);
    for (int v = b.value.size() - 1; v >= 0; v--) if (b.start[v] <= cycle) return b.value[v];
    return b.value[0];
  endfunction

  function logic [63:0] read_granule(obl_granule_t granule, longint cycle);
    logic [63:0] data;
    for (int i = 0; i < 8; i++) data[8*i+:8] = read({granule, 3'(i)}, cycle);
    return data;
  endfunction

  // A write becomes visible in the cycle after its edge
  function int write(longint unsigned pa, byte unsigned val, longint cycle);
    obl_tb_byte b;
    b = get(pa);
    b.value.push_back(val);
    b.start.push_back(cycle + 1);
    return b.value.size() - 1;
  endfunction

  static function bit bytes_equal(logic [63:0] a, logic [63:0] b, logic [7:0] mask);
    for (int i = 0; i < 8; i++) if (mask[i] && a[8*i+:8] != b[8*i+:8]) return 0;
    return 1;
  endfunction

  // Committed stores

  function void enter_store(obl_tb_dyn st);
    pending.push_back(st);
  endfunction

  function void retire_store(obl_tb_dyn st);
    last_store = st;
  endfunction

  function void retire_fence();
    fence_store = last_store;
    fence_active = last_store != null;
  endfunction

  function void kill_store(obl_tb_dyn st, longint cycle);
    if (st.drained)
      tb_error($sformatf("flushed store drained: %s at cycle %0d", st.describe(), st.drain_cycle));
    foreach (pending[i]) if (pending[i] == st) begin
      pending.delete(i);
      break;
    end
  endfunction

  // Reset discards the SB without draining it
  function void reset_epoch();
    pending.delete();
    open_reads.delete();
    last_valid = 0;
    last_store = null;
    fence_store = null;
    fence_active = 0;
    order_floor = -1;
    ssn_drained = '0;
  endfunction

  // SC and AMO write at the L1 commit port, never through the SB. SSN_drained moves past them
  // at their retire, because the SB is empty while they are in the commit pipeline.
  function void retire_atomic(obl_tb_dyn op);
    ssn_drained = op.exp_ssn;
    last_store = null;
  endfunction

  function void atomic_write(obl_tb_dyn op, obl_granule_t granule, logic [7:0] mask, logic [63:0] data,
                             longint cycle);
    obl_tb_byte b;
    int ver;
    int absorbed;

    // The SB is empty here, so the last drain write carried every older store it could have
    // covered. Settle them now, because last_valid may be cleared below and would strand them.
    absorbed = 0;
    while (absorbed < absorbable_prefix() && pending[absorbed].id < op.id) absorbed++;
    resolve_open_reads(absorbed, cycle);
    settle_absorbed(absorbed);
    if (trace)
      tb_info($sformatf("%s writes granule %0h mask %02h data %016h, %0d stores settled on the drain in cycle %0d",
                        op.describe(), granule, mask, data, absorbed, last_cycle));

    for (int i = 0; i < 8; i++) if (mask[i]) begin
      ver = write({granule, 3'(i)}, data[8*i+:8], cycle);
      b = get({granule, 3'(i)});
      b.rec_id.push_back(op.id);
      b.rec_ver.push_back(ver);
      b.rec_val.push_back(data[8*i+:8]);
      b.rec_over.push_back(0);
    end
    if (granule == last_granule) last_valid = 0;
  endfunction

  // A split store has drained once its high part has
  function void mark_drained(obl_tb_dyn st, longint cycle);
    st.drained = 1;
    st.drain_cycle = cycle;
    if (st.high_part != null && !st.high_part.drained) ssn_drained = st.exp_ssn - 1'b1;
    else ssn_drained = st.exp_ssn;
    if (st.owner == null) drained_stores++;
  endfunction

  // Drains

  // Stores from pending[first] on that the write carries, or 0
  function int match_run(obl_granule_t granule, logic [7:0] mask, logic [63:0] data, longint cycle,
                         int first = 0);
    logic [7:0] merged_mask;
    logic [63:0] merged_data;
    obl_tb_dyn st;
    merged_mask = '0;
    merged_data = '0;
    for (int k = first; k < pending.size(); k++) begin
      st = pending[k];
      if (st.granule != granule || st.entry_cycle + 7 > cycle) return 0;
      merged_mask |= st.st_mask;
      for (int i = 0; i < 8; i++) if (st.st_mask[i]) merged_data[8*i+:8] = st.st_data[8*i+:8];
      if ((merged_mask & ~mask) != 0) return 0;
      if (merged_mask == mask && bytes_equal(merged_data, data, mask)) return k - first + 1;
    end
    return 0;
  endfunction

  // A pending store that the last drain write can have carried through coalescing: its granule,
  // bytes inside the write's mask, and in the SB by then
  function bit can_carry(obl_tb_dyn st);
    return last_valid && st.granule == last_granule && (st.st_mask & ~last_mask) == 0 &&
           st.entry_cycle + 7 <= last_cycle;
  endfunction

  // The longest run of pending stores that the last drain write could already have carried
  // through coalescing: every store can_carry, and merged bytes equal to its data.
  // A store inside the run may differ from the write where a younger store of the run overwrote it.
  function int absorbable_prefix();
    logic [7:0] merged_mask;
    logic [63:0] merged_data;
    obl_tb_dyn st;
    int best;
    best = 0;
    merged_mask = '0;
    merged_data = '0;
    for (int k = 0; k < pending.size(); k++) begin
      st = pending[k];
      if (!can_carry(st)) break;
      merged_mask |= st.st_mask;
      for (int i = 0; i < 8; i++) if (st.st_mask[i]) merged_data[8*i+:8] = st.st_data[8*i+:8];
      if (bytes_equal(merged_data, last_data, merged_mask)) best = k + 1;
    end
    return best;
  endfunction

  // SSN of the youngest pending store that the last drain could already have covered
  function obl_ssn_t absorbable_ssn(output bit found);
    int n;
    n = absorbable_prefix();
    found = n > 0;
    absorbable_ssn = found ? pending[n-1].exp_ssn : ssn_drained;
  endfunction

  // Drained, or covered with equal bytes by the last drain write through coalescing, which the
  // model only settles at the next drain
  function bit drained_by(obl_tb_dyn st, output longint when);
    when = -1;
    if (st.drained) begin
      when = st.drain_cycle;
      return 1;
    end
    for (int k = 0; k < absorbable_prefix(); k++) if (pending[k] == st) begin
      when = last_cycle;
      return 1;
    end
    return 0;
  endfunction

  function int pending_index(obl_tb_dyn st);
    foreach (pending[k]) if (pending[k] == st) return k;
    return -1;
  endfunction

  // An open read disagrees with the first count pending stores having been carried by the last
  // drain write and the rest not
  function bit contradicts(int count);
    int k;
    foreach (open_reads[j]) begin
      k = pending_index(open_reads[j].store);
      if (open_reads[j].from_memory != (k >= 0 && k < count)) return 1;
    end
    return 0;
  endfunction

  // Settle the open reads once it is known which stores the last drain write carried
  function void resolve_open_reads(int count, longint cycle);
    obl_tb_open_read o;
    int k;
    foreach (open_reads[j]) begin
      o = open_reads[j];
      k = pending_index(o.store);
      if (o.from_memory && !(k >= 0 && k < count))
        tb_error($sformatf("%s read %02h at %0h from memory, but the older store %s holding %02h was not carried by the drain write of cycle %0d, so it was still in the SB (settled in cycle %0d)",
                           o.load.describe(), o.value, o.pa, o.store.describe(), o.store.st_data[8*o.pa[2:0]+:8],
                           last_cycle, cycle));
      else if (!o.from_memory && k >= 0 && k < count)
        tb_error($sformatf("%s took %02h at %0h from the older store %s, but that store drained with the write of cycle %0d and memory no longer held the byte (settled in cycle %0d)",
                           o.load.describe(), o.value, o.pa, o.store.describe(), last_cycle, cycle));
    end
    open_reads.delete();
  endfunction

  function void add_open_read(obl_tb_dyn ld, obl_tb_dyn st, longint unsigned pa, byte unsigned value,
                              bit from_memory);
    obl_tb_open_read o;
    o = new();
    o.load = ld;
    o.store = st;
    o.pa = pa;
    o.value = value;
    o.from_memory = from_memory;
    open_reads.push_back(o);
    open_bytes++;
    if (trace)
      tb_info($sformatf("%s byte at %0h is %02h, allowed only if %s %s carried by the drain write of cycle %0d",
                        ld.describe(), pa, value, st.describe(), from_memory ? "was" : "was not", last_cycle));
  endfunction

  function void record(obl_tb_dyn st, int ver[8], bit over[8]);
    obl_tb_byte b;
    for (int i = 0; i < 8; i++) if (st.st_mask[i]) begin
      b = get({st.granule, 3'(i)});
      b.rec_id.push_back(st.id);
      b.rec_ver.push_back(ver[i]);
      b.rec_val.push_back(st.st_data[8*i+:8]);
      b.rec_over.push_back(over[i]);
    end
  endfunction

  // The first count pending stores drained with the last drain write
  function void settle_absorbed(int count);
    bit over[8];
    obl_tb_dyn st;
    obl_tb_byte b;
    for (int a = 0; a < count; a++) begin
      st = pending.pop_front();
      for (int i = 0; i < 8; i++) begin
        over[i] = 0;
        if (!st.st_mask[i]) continue;
        b = get({st.granule, 3'(i)});
        for (int r = b.rec_id.size() - 1; r >= 0 && b.rec_ver[r] == last_ver[i]; r--)
          b.rec_over[r] = 1;
      end
      record(st, last_ver, over);
      mark_drained(st, last_cycle);
    end
  endfunction

  function void drain(obl_granule_t granule, logic [7:0] mask, logic [63:0] data, longint cycle,
                      int port);
    int run;
    int absorbed;
    int first_run;
    int first_absorbed;
    logic [7:0] merged_mask;
    logic [63:0] merged_data;
    int ver[8];
    bit over[8];
    obl_tb_dyn st;
    drains++;

    // Readings of the last drain write, carrying none of the pending stores first and then ever
    // longer prefixes. The first one that this write matches and no open read contradicts is kept.
    run = 0;
    absorbed = 0;
    first_run = 0;
    first_absorbed = 0;
    merged_mask = '0;
    merged_data = '0;
    for (int a = 0; a <= pending.size(); a++) begin
      int r;
      if (a > 0) begin
        st = pending[a-1];
        if (!can_carry(st)) break;
        merged_mask |= st.st_mask;
        for (int i = 0; i < 8; i++) if (st.st_mask[i]) merged_data[8*i+:8] = st.st_data[8*i+:8];
        if (!bytes_equal(merged_data, last_data, merged_mask)) continue;
      end
      r = match_run(granule, mask, data, cycle, a);
      if (r == 0) continue;
      if (first_run == 0) begin
        first_run = r;
        first_absorbed = a;
      end
      if (!contradicts(a)) begin
        run = r;
        absorbed = a;
        break;
      end
    end
    if (run == 0) begin
      run = first_run;
      absorbed = first_absorbed;
    end
    resolve_open_reads(absorbed, cycle);
    settle_absorbed(absorbed);

    if (run == 0) begin
      if (pending.size() == 0)
        tb_error($sformatf("drain port %0d wrote granule %0h mask %02h data %016h with no committed store left to drain",
                           port, granule, mask, data));
      else
        tb_error($sformatf("drain port %0d wrote granule %0h mask %02h data %016h, next store in program order is %s granule %0h mask %02h data %016h",
                           port, granule, mask, data, pending[0].describe(), pending[0].granule,
                           pending[0].st_mask, pending[0].st_data));
    end

    for (int i = 0; i < 8; i++) begin
      ver[i] = -1;
      if (mask[i]) ver[i] = write({granule, 3'(i)}, data[8*i+:8], cycle);
    end

    for (int k = 0; k < run; k++) begin
      st = pending.pop_front();
      for (int i = 0; i < 8; i++) begin
        over[i] = 0;
        for (int j = k + 1; j < run; j++) if (pending[j-k-1].st_mask[i]) over[i] = 1;
      end
      record(st, ver, over);
      mark_drained(st, cycle);
    end

    if (trace)
      tb_info($sformatf("drain port %0d granule %0h mask %02h data %016h: %0d stores, SSN_drained %0d, next %s",
                        port, granule, mask, data, run, ssn_drained,
                        pending.size() > 0 ? pending[0].describe() : "none"));
    last_valid = 1;
    last_granule = granule;
    last_mask = mask;
    last_data = data;
    last_cycle = cycle;
    last_ver = ver;
  endfunction

  // The last drain write stays valid across a remote write of its granule. The stores it may
  // have carried are settled at the next drain, with that write's versions, so the remote write
  // lands after them, and any store it did not carry drains after the remote write.
  function void external_write(longint unsigned pa, logic [7:0] mask, logic [63:0] data,
                               longint cycle);
    if (trace)
      tb_info($sformatf("external write granule %0h mask %02h data %016h", pa[55:3], mask, data));
    for (int i = 0; i < 8; i++) if (mask[i]) void'(write({pa[55:3], 3'(i)}, data[8*i+:8], cycle));
  endfunction

  // Loads

  // The first version from floor_ver on that holds the value somewhere in the window, or -1
  function int find_version(obl_tb_byte b, int floor_ver, longint window_lo, longint cycle,
                            byte unsigned value);
    for (int v = floor_ver; v < b.value.size(); v++) begin
      longint v_end;
      if (b.start[v] > cycle) break;
      v_end = (v + 1 < b.value.size()) ? b.start[v+1] - 1 : cycle;
      if (v_end < window_lo) continue;
      if (b.value[v] == value) return v;
    end
    return -1;
  endfunction

  // Returns 1 when the value is allowed; the message names the first byte that is not
  function bit check_load(obl_tb_dyn ld, logic [63:0] value, longint cycle, output string msg);
    int n;
    int chosen[8];
    longint window_lo;
    logic [63:0] low;
    logic [63:0] expected_high;
    bit fence_open;
    obl_tb_dyn st;
    obl_tb_byte b;
    byte unsigned bv;
    int floor_ver;
    bit accepted;
    int carried;
    int st_index;
    byte unsigned st_byte;

    n = ld.op.nbytes();
    loads_checked++;
    msg = "";

    // Extension of the upper bytes
    if (n < 8) begin
      low = value & ((64'h1 << (8 * n)) - 1);
      if (ld.op.is_fp) expected_high = {32'hFFFF_FFFF, 32'h0};
      else if (ld.op.is_unsigned || !value[8*n-1]) expected_high = '0;
      else expected_high = ~((64'h1 << (8 * n)) - 1);
      if ((value & ~((64'h1 << (8 * n)) - 1)) != expected_high) begin
        msg = $sformatf("%s value %016h is not %s-extended from %0d bytes", ld.describe(), value,
                        ld.op.is_fp ? "NaN-box" : (ld.op.is_unsigned ? "zero" : "sign"), n);
        return 0;
      end
    end

    if (ld.first_issue < 0) begin
      msg = $sformatf("%s retired without ever being issued", ld.describe());
      return 0;
    end
    window_lo = ld.first_issue;
    if (order_floor > window_lo) window_lo = order_floor;
    fence_open = 1;
    if (fence_active) begin
      longint fence_drain;
      if (!drained_by(fence_store, fence_drain)) fence_open = 0;
      else if (fence_drain + 1 > window_lo) window_lo = fence_drain + 1;
    end

    carried = absorbable_prefix();
    for (int i = 0; i < n; i++) begin
      longint unsigned pa;
      pa = 64'(ld.byte_paddr[i]);
      bv = value[8*i+:8];
      chosen[i] = -1;

      // Youngest older own store still in the SB or the commit pipeline
      st = null;
      st_index = -1;
      for (int k = pending.size() - 1; k >= 0; k--) begin
        if (pending[k].id < ld.id && pending[k].granule == pa[55:3] && pending[k].st_mask[pa[2:0]]) begin
          st = pending[k];
          st_index = k;
          break;
        end
      end
      if (st != null && st_index >= carried) begin
        if (bv != st.st_data[8*pa[2:0]+:8]) begin
          msg = $sformatf("%s byte %0d at %0h is %02h, the undrained older store %s holds %02h",
                          ld.describe(), i, pa, bv, st.describe(), st.st_data[8*pa[2:0]+:8]);
          return 0;
        end
        bytes_from_store++;
        continue;
      end

      // A store that the last drain write may have carried. Its bytes equal that write's, but a
      // remote write can have changed them since, so the load may also read memory from the
      // drain write on. When only one reading allows the value, the next drain decides.
      if (st != null) begin
        b = get(pa);
        st_byte = st.st_data[8*pa[2:0]+:8];
        floor_ver = last_ver[pa[2:0]];
        if (b.load_floor > floor_ver) floor_ver = b.load_floor;
        chosen[i] = find_version(b, floor_ver, window_lo, cycle, bv);
        if (bv == st_byte) begin
          if (chosen[i] < 0) add_open_read(ld, st, pa, bv, 0);
          chosen[i] = -1;
          bytes_from_store++;
          continue;
        end
        if (chosen[i] < 0) begin
          msg = $sformatf("%s byte %0d at %0h is %02h, the older store %s holds %02h and memory since the drain write of cycle %0d that may have carried it allows neither",
                          ld.describe(), i, pa, bv, st.describe(), st_byte, last_cycle);
          return 0;
        end
        add_open_read(ld, st, pa, bv, 1);
        bytes_from_memory++;
        continue;
      end

      // Memory, no older than the drain of the youngest older own store
      b = get(pa);
      floor_ver = 0;
      accepted = 0;
      for (int r = b.rec_id.size() - 1; r >= 0; r--) begin
        if (b.rec_id[r] < ld.id) begin
          floor_ver = b.rec_ver[r];
          accepted = b.rec_over[r] && b.rec_val[r] == bv;
          break;
        end
      end
      if (accepted) begin
        bytes_from_store++;
        continue;
      end
      if (!fence_open) begin
        msg = $sformatf("%s retired before the store %s ahead of an older fence drained",
                        ld.describe(), fence_store.describe());
        return 0;
      end
      if (b.load_floor > floor_ver) floor_ver = b.load_floor;
      chosen[i] = find_version(b, floor_ver, window_lo, cycle, bv);
      if (chosen[i] < 0) begin
        string hist;
        hist = "";
        for (int v = 0; v < b.value.size(); v++)
          hist = {hist, $sformatf(" %02h@%0d", b.value[v], b.start[v])};
        msg = $sformatf("%s byte %0d at %0h is %02h, allowed versions from %0d in cycles %0d to %0d, history:%s",
                        ld.describe(), i, pa, bv, floor_ver, window_lo, cycle, hist);
        return 0;
      end
      if (b.value.size() - 1 > chosen[i]) stale_window_bytes++;
      bytes_from_memory++;
    end

    for (int i = 0; i < n; i++) if (chosen[i] >= 0) begin
      b = get(64'(ld.byte_paddr[i]));
      if (chosen[i] > b.load_floor) b.load_floor = chosen[i];
    end
    return 1;
  endfunction
endclass
