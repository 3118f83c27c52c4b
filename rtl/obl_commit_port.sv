// Commit C4: LR, SC, AMO, split loads and deferred loads on the L1 commit port
//
// These ops wait in C4 until they are the oldest op in the pipeline, the
// store buffer is empty and their translation has no fault, and then take the
// commit port, which verify cannot need at that time because C5 to C8 are
// empty. An atomic op sends one request and writes its result through the
// commit write port. A split load reads its two granules and compares them
// with its out-of-order value, and a deferred load reads its one or two
// granules and writes the value instead. Answers are registered, a granule
// that hit is kept, and only a granule that missed is read again.

module obl_commit_port
  import obl_pkg::*;
  import obl_commit_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_c8,

    // C1 record of an atomic op entering
    input logic            capture_c1,
    input obl_cmt_atomic_t atomic_c1,

    // C4 state. The high half of a split load is the second granule.
    input logic       atomic_c4,
    input logic       split_load_c4,
    input logic       deferred_c4,
    input logic       deferred_split_c4,
    input logic       fault_c4,
    input logic       exception_c4,
    input logic       translation_new_c4,
    input obl_paddr_t paddr_c4,
    input obl_paddr_t paddr_high_c4,
    input obl_data_t  wdata_c4,
    input obl_size_e  load_size_c4,
    input logic       load_unsigned_c4,
    input logic       load_fp_c4,
    input obl_data_t  load_value_c4,
    input logic       back_empty,
    input logic       sb_empty,
    input logic       leave_c4,

    // Commit port, shared with verify
    input  obl_l1_commit_req_t  ver_cmt_l1_req_c5,
    output obl_l1_commit_req_t  lsu_l1_commit_req_c5,
    // An answer is only taken in the cycle after a request, so valid is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  obl_l1_commit_resp_t l1_lsu_commit_resp_c6,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic           wait_c4,
    output logic           request_c4,
    output logic           sc_failed_c4,
    output logic           mismatch_c4,
    output obl_prf_write_t lsu_prf_commit_write
);

  typedef enum logic [1:0] {
    PORT_IDLE   = 2'd0,
    PORT_FIRST  = 2'd1,
    PORT_SECOND = 2'd2,
    PORT_CHECK  = 2'd3
  } port_phase_e;

  obl_cmt_atomic_t                           info_q;
  port_phase_e                               phase_q;
  port_phase_e                               phase_d;
  logic               [                 1:0] hit_q;
  logic                                      first_high_q;
  logic                                      sc_fail_q;
  obl_data_t          [                 1:0] data_q;
  logic               [GRANULE_OFFSET_W-1:0] offset_q;
  logic                                      done_q;
  logic                                      mismatch_q;
  logic                                      active;
  logic                                      reading;
  logic                                      both_granules;
  logic                                      silent;
  logic                                      ready;
  logic                                      answered;
  logic                                      performed;
  logic                                      request_first;
  logic                                      request_second;
  logic                                      first_high;
  logic                                      answer_valid;
  logic                                      answer_high;
  logic                                      compare_mismatch;
  obl_l1_commit_req_t                        request;
  obl_data_t                                 read_value;
  obl_data_t                                 result;

  assign reading = split_load_c4 || deferred_c4;
  assign both_granules = split_load_c4 || deferred_split_c4;
  assign active = atomic_c4 || reading;
  assign answered = phase_q == PORT_CHECK && hit_q[0] && (!both_granules || hit_q[1]);
  assign performed = done_q || answered;

  // A deferred load without a destination reads nothing. It is done in the
  // cycle after it could have sent its first read, so the DTLB answer only
  // reaches a flop and stays off the stall path.
  assign silent = deferred_c4 && !info_q.dest_valid;

  // A DTLB miss keeps the op waiting, and the pipeline repeats the lookup
  // once the op is the oldest. Any other fault sends it on to be taken at C8.
  assign wait_c4 = active && !performed && !exception_c4;

  // The translation is taken from its saved copy, so no request has a path
  // from the DTLB port. A granule that hit is kept, and a round reads only
  // the granules that are still missing, low first.
  assign ready = active && !performed && !fault_c4 && !translation_new_c4 && back_empty &&
                 sb_empty && !flush_c8 && (phase_q == PORT_IDLE || phase_q == PORT_CHECK);
  assign request_first = ready && !silent;
  assign first_high = both_granules && hit_q[0];
  assign request_second = phase_q == PORT_FIRST && both_granules && !first_high_q && !hit_q[1] &&
                          !flush_c8;
  assign request_c4 = request_first || request_second;

  always_comb begin
    request        = '0;
    request.valid  = 1'b1;
    request.amo_op = info_q.amo_op;
    request.size   = info_q.size;
    request.paddr  = paddr_c4;
    request.wdata  = wdata_c4;
    if (info_q.kind != OBL_KIND_AMO) request.amo_op = obl_amo_op_e'('0);
    if (info_q.kind == OBL_KIND_LR) request.wdata = '0;
    if (reading) begin
      request.op                          = OBL_L1_OP_READ;
      request.amo_op                      = obl_amo_op_e'('0);
      request.size                        = OBL_SIZE_D;
      request.wdata                       = '0;
      request.paddr                       = request_second || first_high ? paddr_high_c4 : paddr_c4;
      request.paddr[GRANULE_OFFSET_W-1:0] = '0;
    end else begin
      case (info_q.kind)
        OBL_KIND_LR: request.op = OBL_L1_OP_LR;
        OBL_KIND_SC: request.op = OBL_L1_OP_SC;
        default:     request.op = OBL_L1_OP_AMO;
      endcase
    end
    lsu_l1_commit_req_c5 = request_c4 ? request : ver_cmt_l1_req_c5;
  end

  // Sequence
  always_comb begin
    phase_d = phase_q;
    case (phase_q)
      PORT_IDLE:   if (request_first) phase_d = PORT_FIRST;
      PORT_FIRST:  phase_d = request_second ? PORT_SECOND : PORT_CHECK;
      PORT_SECOND: phase_d = PORT_CHECK;
      default:     phase_d = request_first ? PORT_FIRST : PORT_IDLE;
    endcase
  end

  // Answer of the previous cycle's request
  assign answer_valid = phase_q == PORT_FIRST || phase_q == PORT_SECOND;
  assign answer_high  = phase_q == PORT_SECOND || first_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PORT_IDLE;
      first_high_q <= 1'b0;
      hit_q        <= '0;
      done_q       <= 1'b0;
      mismatch_q   <= 1'b0;
    end else if (flush_c8) begin
      phase_q      <= PORT_IDLE;
      first_high_q <= 1'b0;
      hit_q        <= '0;
      done_q       <= 1'b0;
      mismatch_q   <= 1'b0;
    end else begin
      phase_q <= phase_d;
      if (request_first) first_high_q <= first_high;
      if (leave_c4) begin
        hit_q  <= '0;
        done_q <= 1'b0;
      end else begin
        if (answer_valid && l1_lsu_commit_resp_c6.hit) hit_q[answer_high] <= 1'b1;
        if (answered) begin
          done_q     <= 1'b1;
          mismatch_q <= compare_mismatch;
        end else if (ready && silent) begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // Bytes of the granules that hit
  always_ff @(posedge clk_i) begin
    if (capture_c1) info_q <= atomic_c1;
    if (request_first) offset_q <= paddr_c4[GRANULE_OFFSET_W-1:0];
    if (answer_valid && l1_lsu_commit_resp_c6.hit) begin
      data_q[answer_high] <= l1_lsu_commit_resp_c6.data;
      if (!answer_high) sc_fail_q <= l1_lsu_commit_resp_c6.sc_fail;
    end
  end

  // Load value over both granules. A load within one granule never takes a
  // byte of the second, so a stale second granule does no harm.
  assign read_value = obl_load_extract(
      {data_q[1], data_q[0]}, offset_q, load_size_c4, load_unsigned_c4, load_fp_c4
  );

  // Split load compare
  assign compare_mismatch = read_value != load_value_c4;
  assign mismatch_c4 = phase_q == PORT_CHECK ? compare_mismatch : mismatch_q;

  // Atomic result: the loaded or old value extended from its size, or 0 for
  // a successful SC and 1 for a failed one. A deferred load writes its value.
  always_comb begin
    result = obl_load_extract({XLEN'(0), data_q[0]}, offset_q, info_q.size, 1'b0, 1'b0);
    if (info_q.kind == OBL_KIND_SC) result = XLEN'(sc_fail_q);
    if (deferred_c4) result = read_value;
  end

  always_comb begin
    lsu_prf_commit_write.valid = (atomic_c4 || deferred_c4) && answered && info_q.dest_valid;
    lsu_prf_commit_write.tag   = info_q.dest_tag;
    lsu_prf_commit_write.data  = result;
  end

  assign sc_failed_c4 = info_q.kind == OBL_KIND_SC && sc_fail_q;

endmodule
