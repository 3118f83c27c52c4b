// Program ops and their renamed instances

typedef enum int {
  TB_ALU,
  TB_BRANCH,
  TB_LOAD,
  TB_STORE,
  TB_FENCE,
  TB_EXC,
  TB_LR,
  TB_SC,
  TB_AMO
} obl_tb_kind_e;

// Architectural registers: 0 to 31 integer, 32 to 63 FP
localparam int TB_ARCH_REGS = 64;
localparam int TB_FP_BASE = 32;
localparam logic [4:0] TB_EXC_ILLEGAL = 5'd2;

// A load result: size bytes from byte offset of the value, zero or sign extended, or NaN-boxed
function automatic logic [63:0] obl_tb_extend(logic [63:0] value, int offset, int n, bit is_unsigned,
                                              bit is_fp);
  logic [63:0] v;
  v = value >> (8 * offset);
  if (n == 8) return v;
  v = v & ((64'h1 << (8 * n)) - 1);
  if (is_fp) return v | {32'hFFFF_FFFF, 32'h0};
  if (!is_unsigned && v[8*n-1]) v = v | ~((64'h1 << (8 * n)) - 1);
  return v;
endfunction

// One instruction of the program, fixed for its program position
class obl_tb_op;
  int unsigned  seq;
  bit           wrong_path;
  obl_tb_kind_e kind = TB_ALU;
  int           dest = -1;
  int           base = 0;
  int           data = 0;
  logic [63:0]  value;
  int           delay = 1;
  bit           mispredict;
  obl_size_e    size = OBL_SIZE_D;
  bit           is_unsigned;
  bit           is_fp;
  logic [11:0]  imm;
  obl_amo_op_e  amo_op = OBL_AMO_SWAP;
  bit           aq;
  bit           rl;
  logic [3:0]   fence_pred = 4'b0011;
  logic [3:0]   fence_succ = 4'b0011;
  bit           group_start;
  bit           addr_setup;
  int           mark;
  int           tag = -1;

  // A loop body repeats its PC and history, so the bypass predictor can train on it
  bit           pc_fixed;
  logic [63:0]  fixed_pc;
  logic [15:0]  fixed_history;

  function bit is_mem();
    return kind inside {TB_LOAD, TB_STORE, TB_LR, TB_SC, TB_AMO};
  endfunction

  function bit is_atomic();
    return kind inside {TB_LR, TB_SC, TB_AMO};
  endfunction

  // Reads memory into its destination, and takes a load lane and a load slot of a rename group
  function bit reads_mem();
    return kind == TB_LOAD || kind == TB_LR;
  endfunction

  // Has an SSN and takes a store slot
  function bit has_ssn();
    return kind inside {TB_STORE, TB_SC, TB_AMO};
  endfunction

  // Reads a data register at commit
  function bit has_data();
    return kind inside {TB_STORE, TB_SC, TB_AMO};
  endfunction

  function int nbytes();
    return 1 << size;
  endfunction

  function bit serializing();
    return (kind == TB_FENCE && fence_pred[0] && fence_succ[1]) || is_atomic();
  endfunction

  function obl_mem_attr_t attr();
    obl_mem_attr_t a;
    a = '0;
    case (kind)
      TB_LOAD:  a.kind = OBL_KIND_LOAD;
      TB_STORE: a.kind = OBL_KIND_STORE;
      TB_FENCE: a.kind = OBL_KIND_FENCE;
      TB_LR:    a.kind = OBL_KIND_LR;
      TB_SC:    a.kind = OBL_KIND_SC;
      TB_AMO:   a.kind = OBL_KIND_AMO;
      default:  a.kind = OBL_KIND_OTHER;
    endcase
    if (is_mem()) begin
      a.size = size;
      a.is_unsigned = is_unsigned;
      a.is_fp = is_fp;
    end
    if (is_atomic()) begin
      a.is_unsigned = 1'b0;
      a.is_fp = 1'b0;
      a.aq = aq;
      a.rl = rl;
      if (kind == TB_AMO) a.amo_op = amo_op;
    end
    if (kind == TB_FENCE) begin
      a.fence_pred = fence_pred;
      a.fence_succ = fence_succ;
    end
    return a;
  endfunction

  function string describe();
    case (kind)
      TB_LOAD:   return $sformatf("seq %0d load size %0d%s%s imm %0h", seq, nbytes(),
                                  is_unsigned ? " u" : "", is_fp ? " fp" : "", imm);
      TB_STORE:  return $sformatf("seq %0d store size %0d%s imm %0h", seq, nbytes(),
                                  is_fp ? " fp" : "", imm);
      TB_BRANCH: return $sformatf("seq %0d branch%s", seq, mispredict ? " mispredicted" : "");
      TB_FENCE:  return $sformatf("seq %0d fence %b,%b", seq, fence_pred, fence_succ);
      TB_LR:     return $sformatf("seq %0d lr size %0d%s%s imm %0h", seq, nbytes(), aq ? " aq" : "",
                                  rl ? " rl" : "", imm);
      TB_SC:     return $sformatf("seq %0d sc size %0d%s%s imm %0h", seq, nbytes(), aq ? " aq" : "",
                                  rl ? " rl" : "", imm);
      TB_AMO:    return $sformatf("seq %0d amo %s size %0d%s%s imm %0h", seq, amo_op.name(), nbytes(),
                                  aq ? " aq" : "", rl ? " rl" : "", imm);
      TB_EXC:    return $sformatf("seq %0d faulting op", seq);
      default:   return $sformatf("seq %0d alu", seq);
    endcase
  endfunction
endclass

// One renamed instance of an op; a refetch makes a new one
class obl_tb_dyn;
  longint unsigned id;
  obl_tb_op        op;
  obl_rob_id_t     rob_id;
  obl_rename_op_t  rn;
  obl_ssn_t        exp_ssn;
  int              ckpt = -1;

  // Rename
  bit               taken;
  longint           take_cycle = -1;
  bit               rn2_seen;
  longint           rn2_cycle = -1;
  obl_rob_payload_t payload;

  // Execution and completion
  longint           exec_cycle = -1;
  bit               executed;
  bit               ready;
  longint           ready_cycle = -1;
  bit               in_pipe;
  bit               done;
  longint           issue_ok_cycle;
  longint           first_issue = -1;
  int               issues;
  bit               completed;
  bit               fault_seen;
  bit               deferred;
  obl_ssn_t         ref_ssn;
  obl_evt_t         ref_evt;

  // Bypass outcome from RN2. A direct load reads src_tag as its value, an extract op reads it
  // as its source, and both hold a reference to it until they retire or die.
  obl_outcome_e     outcome = OBL_OUTCOME_NORMAL;
  obl_preg_t        src_tag;
  bit               holds_ref;
  bit               parked;
  logic [63:0]      park_vaddr;
  longint           park_cycle = -1;
  int               load_lane = -1;
  longint           unpark_cycle = -1;

  // Commit
  bit              entered;
  longint          entry_cycle = -1;
  int              entry_slot;
  logic [63:0]     vaddr;
  logic [55:0]     paddr;
  bit              exp_fault;
  logic [4:0]      exp_cause;
  logic [63:0]     exp_tval;
  obl_granule_t    granule;
  logic [7:0]      st_mask;
  logic [63:0]     st_data;
  logic [55:0]     byte_paddr[8];
  bit              retired;
  longint          retire_cycle = -1;
  bit              killed;
  bit              squashed;
  longint          kill_cycle = -1;
  bit              drained;
  longint          drain_cycle = -1;

  // A store that crosses a granule drains as two parts, the high one a copy of this op
  bit              split;
  logic [55:0]     paddr_high;
  obl_tb_dyn       high_part;
  obl_tb_dyn       owner;

  // LR, SC, AMO and deferred loads at the L1 commit port and the commit write port. For a
  // deferred load, performed marks the read that completed its value.
  bit              performed;
  longint          perform_cycle = -1;
  logic [63:0]     exp_result;
  bit              sc_failed;
  int              commit_writes;
  longint          commit_write_cycle = -1;

  // Commit-port reads of a deferred load: the next one due and, for a split load, the low answer
  int              reads;
  bit              read_high_next;
  longint          read_due = -1;
  bit              read_low_hit;
  logic [63:0]     read_low_data;

  function bit is_load();
    return op.kind == TB_LOAD;
  endfunction

  function bit is_store();
    return op.kind == TB_STORE;
  endfunction

  function bit is_atomic();
    return op.is_atomic();
  endfunction

  function bit has_ssn();
    return op.has_ssn();
  endfunction

  // A load without an out-of-order value takes it from the commit port, serialized like an LR
  function bit is_deferred();
    return is_load() && deferred;
  endfunction

  function bit serializing();
    return op.serializing() || is_deferred();
  endfunction

  function bit is_direct();
    return outcome == OBL_OUTCOME_DIRECT;
  endfunction

  function bit is_extract();
    return outcome == OBL_OUTCOME_EXTRACT;
  endfunction

  // The tag that holds the op's result
  function obl_preg_t value_tag();
    return is_direct() ? src_tag : rn.dest_tag;
  endfunction

  // Dead before this cycle, so the engine must show nothing more of it
  function bit dead_before(longint cycle);
    return killed && kill_cycle < cycle;
  endfunction

  function string describe();
    return $sformatf("op %0d rob %0d (%s%s)", id, rob_id, op.describe(),
                     op.wrong_path ? ", wrong path" : "");
  endfunction
endclass

// Rename state saved by a branch
class obl_tb_ckpt;
  int          map[TB_ARCH_REGS];
  obl_ssn_t    ssn;
endclass
