// Kernel streams: the committed instructions of a Spike run, replayed as a program

// One committed instruction, with what the simulator saw
class obl_tb_stream_op extends obl_tb_op;
  logic [63:0] pc;
  logic [63:0] addr;
  logic [63:0] iss_value;
  logic [15:0] history;
  bit          taken;
  int          src[3];
  string       mnemonic;
  int          line_number;

  function string where();
    return $sformatf("pc %0h %s (stream line %0d)", pc, mnemonic, line_number);
  endfunction
endclass

class obl_tb_stream;
  // Physical pages of the stream start here, clear of the random tests' pages
  localparam longint unsigned PPN_BASE = 64'h10_0000;
  localparam int BRANCH_DELAY = 2;

  string path;
  int    fd;
  int    line_number;
  int    ops_read;
  bit    ended;

  // Architectural registers as the stream leaves them, for its own consistency check
  logic [63:0] regs[TB_ARCH_REGS];
  logic [15:0] history;

  // Footprint and the memory image the kernel started from, by virtual address
  byte unsigned init_bytes[longint unsigned];
  bit           stored[longint unsigned];
  bit           pages[longint unsigned];
  bit           lines[longint unsigned];

  int loads;
  int stores;
  int fp_loads;
  int fp_stores;
  int branches;
  int taken_branches;
  int others;

  function new(string path);
    this.path = path;
    foreach (regs[r]) regs[r] = '0;
  endfunction

  function bit open();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error($sformatf("stream %s cannot be opened", path));
      return 0;
    end
    return 1;
  endfunction

  function void fail(string msg);
    tb_error($sformatf("stream %s line %0d: %s", path, line_number, msg));
  endfunction

  static function int alu_delay(string mnemonic);
    string name;
    name = mnemonic;
    if (name.len() > 2 && name.substr(0, 1) == "c.") name = name.substr(2, name.len() - 1);
    for (int i = 0; i + 2 < name.len(); i++)
      if (name.substr(i, i + 2) == "div" || name.substr(i, i + 2) == "rem") return 12;
    if (name.len() >= 5 && name.substr(0, 4) == "fsqrt") return 12;
    if (name.len() >= 3 && name.substr(0, 2) == "mul") return 3;
    if (name.len() >= 1 && name[0] == "f") return 4;
    return 1;
  endfunction

  static function logic [63:0] byte_mask(int size);
    return (size == 3) ? '1 : (64'h1 << (8 << size)) - 1;
  endfunction

  // Next op of the stream, or null at its end
  function obl_tb_stream_op next();
    string line;
    string kind;
    string mnemonic;
    int count;
    int rd;
    int rs[3];
    int imm;
    int size;
    int is_unsigned;
    int is_fp;
    logic [63:0] pc;
    logic [63:0] addr;
    logic [63:0] value;
    obl_tb_stream_op op;

    if (fd == 0 || ended) return null;
    forever begin
      line = "";
      if ($fgets(line, fd) == 0) begin
        fail($sformatf("ends after %0d ops without its end line", ops_read));
        ended = 1;
        return null;
      end
      line_number++;
      if (line.len() == 0 || line[0] == "\n") continue;
      if (line[0] != "#") break;
      if ($sscanf(line, "# end %d", count) == 1) begin
        if (count != ops_read)
          fail($sformatf("end line counts %0d ops, %0d were read", count, ops_read));
        ended = 1;
        $fclose(fd);
        fd = 0;
        return null;
      end
    end

    count = $sscanf(line, "%s %h %d %d %d %d %d %d %d %d %h %h %s", kind, pc, rd, rs[0], rs[1],
                    rs[2], imm, size, is_unsigned, is_fp, addr, value, mnemonic);
    if (count != 13) begin
      fail($sformatf("%0d fields parsed, 13 expected", count));
      ended = 1;
      return null;
    end
    if (rd < -1 || rd >= TB_ARCH_REGS || rs[0] < -1 || rs[0] >= TB_ARCH_REGS ||
        rs[1] < -1 || rs[1] >= TB_ARCH_REGS || rs[2] < -1 || rs[2] >= TB_ARCH_REGS)
      fail("register number out of range");

    op = new();
    op.pc = pc;
    op.addr = addr;
    op.iss_value = value;
    op.history = history;
    op.src = rs;
    op.mnemonic = mnemonic;
    op.line_number = line_number;
    op.dest = (rd > 0) ? rd : -1;

    case (kind)
      "L", "S": begin
        op.kind = (kind == "L") ? TB_LOAD : TB_STORE;
        op.size = obl_size_e'(size);
        op.is_unsigned = is_unsigned != 0;
        op.is_fp = is_fp != 0;
        op.base = rs[0];
        op.imm = 12'(imm);
        if (size < 0 || size > 3) fail($sformatf("size %0d", size));
        if (imm < -2048 || imm > 2047) fail($sformatf("offset %0d does not fit 12 bits", imm));
        if (rs[0] < 0 || (kind == "S" && rs[1] < 0)) fail("memory op without its registers");
        if (regs[rs[0]] + 64'(longint'(imm)) != addr)
          fail($sformatf("address %0h, but register %0d + %0d is %0h", addr, rs[0], imm,
                         regs[rs[0]] + 64'(longint'(imm))));
        for (int i = 0; i < (1 << size); i++) begin
          pages[(addr + 64'(i)) >> 12] = 1;
          lines[(addr + 64'(i)) >> 6] = 1;
        end
        if (kind == "L") begin
          loads++;
          fp_loads += is_fp != 0;
          for (int i = 0; i < (1 << size) && rd > 0; i++)
            if (!stored.exists(addr + 64'(i)) && !init_bytes.exists(addr + 64'(i)))
              init_bytes[addr + 64'(i)] = value[8*i+:8];
        end else begin
          op.data = rs[1];
          stores++;
          fp_stores += is_fp != 0;
          if ((regs[rs[1]] & byte_mask(size)) != value)
            fail($sformatf("stores %0h, but register %0d holds %0h", value, rs[1], regs[rs[1]]));
          for (int i = 0; i < (1 << size); i++) stored[addr + 64'(i)] = 1;
        end
      end
      "A": begin
        op.kind = TB_ALU;
        op.value = value;
        op.delay = alu_delay(mnemonic);
        others++;
      end
      "B": begin
        op.kind = TB_BRANCH;
        op.taken = value[0];
        op.delay = BRANCH_DELAY;
        history = {history[14:0], value[0]};
        branches++;
        taken_branches += value[0];
      end
      "J": begin
        // A branch op cannot write a register, so a jump that links is replayed as an ALU op
        op.kind = (op.dest > 0) ? TB_ALU : TB_BRANCH;
        op.value = value;
        op.taken = 1;
        op.delay = (op.dest > 0) ? 1 : BRANCH_DELAY;
        others++;
      end
      "F": begin
        op.kind = TB_FENCE;
        op.fence_pred = 4'(imm >> 4);
        op.fence_succ = 4'(imm);
        others++;
      end
      default: fail($sformatf("kind %s", kind));
    endcase

    if (op.dest > 0) regs[op.dest] = value;
    ops_read++;
    return op;
  endfunction

  // Whole stream appended to a program, sequence numbers following on
  function int read_all(ref obl_tb_op prog[$]);
    obl_tb_stream_op op;
    int first;
    first = prog.size();
    if (!open()) return 0;
    forever begin
      op = next();
      if (op == null) break;
      op.seq = prog.size();
      prog.push_back(op);
    end
    return prog.size() - first;
  endfunction

  // Stream pages become normal resident pages, and memory starts as the kernel found it
  function void install(obl_tb_tlb tlb, obl_tb_refmem mem, obl_tb_l1 l1);
    obl_tb_page page;
    longint unsigned index;
    index = 0;
    foreach (pages[vpn]) begin
      if (tlb.pages.exists(vpn)) begin
        tb_error($sformatf("stream page %0h is already a test page", vpn));
        continue;
      end
      page = new();
      page.vpn = vpn;
      page.ppn = obl_ppn_t'(PPN_BASE + index);
      page.kind = PAGE_NORMAL;
      tlb.pages[vpn] = page;
      tlb.resident[vpn] = 1;
      index++;
    end
    foreach (lines[line]) l1.add_line(64'(tlb.translate(line << 6)) >> 6);
    foreach (init_bytes[va]) mem.set_initial(64'(tlb.translate(va)), init_bytes[va]);
  endfunction

  // A retired load must also return what the simulator loaded, as long as nothing else wrote memory
  function bit matches_iss(obl_tb_dyn d, logic [63:0] value, output string msg);
    obl_tb_stream_op op;
    msg = "";
    if (!$cast(op, d.op) || d.op.kind != TB_LOAD) return 1;
    if (value == op.iss_value) return 1;
    msg = $sformatf("%s at %s returned %016h, Spike loaded %016h", d.describe(), op.where(), value,
                    op.iss_value);
    return 0;
  endfunction

  function string summary();
    return $sformatf({"%s: %0d ops, %0d loads (%0d FP), %0d stores (%0d FP), ",
                      "%0d branches (%0d taken), %0d lines in %0d pages"},
                     path, ops_read, loads, fp_loads, stores, fp_stores, branches, taken_branches,
                     lines.num(), pages.num());
  endfunction
endclass
