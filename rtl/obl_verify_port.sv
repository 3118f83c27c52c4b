// Commit port sharing, re-execution retry and pipeline hold for verify
//
// One re-execution read goes out per cycle. A retry of the oldest load comes
// first, then C5 lane 0, then C5 lane 1. Any C5 lane left without a read holds
// the commit pipeline, and so does a retry until its answer is in. The hold
// for the next cycle is worked out from the C4 decisions and the read state,
// and is registered, so the hold has no path from a port input.

module obl_verify_port
  import obl_pkg::*;
  import obl_verify_pkg::*;
(
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic                                                               flush_c8,
    // Only the address, age and oldest flag of each stage are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ver_load_t          [        VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] load,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               [ COMMIT_LOAD_LANES-1:0]                        need_c4,
    input  logic               [ COMMIT_LOAD_LANES-1:0]                        need_c5,
    input  obl_cmt_store_t     [COMMIT_STORE_LANES-1:0]                        store_c5,
    input  obl_cmt_store_t     [COMMIT_STORE_LANES-1:0]                        store_c6,
    input  obl_cmt_store_t     [COMMIT_STORE_LANES-1:0]                        store_c7,
    input  logic                                                               resp_hit_c6,
    output logic                                                               hold,
    output logic                                                               hold_out,
    output obl_l1_commit_req_t                                                 l1_req_c5,
    output obl_sb_search_req_t                                                 sb_search_c5,
    output ver_noted_t         [      NOTED_STORES-1:0]                        noted_c6,
    output logic               [        VER_STAGES-1:0][COMMIT_LOAD_LANES-1:0] resp_write,
    output logic                                                               resp_miss,
    output logic               [ COMMIT_LOAD_LANES-1:0]                        start_c5,
    output logic               [ COMMIT_LOAD_LANES-1:0]                        issued_c5,
    output logic                                                               retry_pending,
    output ver_read_t                                                          read_inflight
);

  typedef struct packed {
    logic              valid;
    logic [LANE_W-1:0] lane;
    ver_stage_e        stage;
  } retry_t;

  retry_t                                 retry_q;
  retry_t                                 retry_d;
  ver_read_t                              read_q;
  ver_read_t                              read_d;
  logic           [COMMIT_LOAD_LANES-1:0] issued_q;
  logic           [COMMIT_LOAD_LANES-1:0] issued_d;
  ver_noted_t     [     NOTED_STORES-1:0] noted_q;
  ver_noted_t     [     NOTED_STORES-1:0] noted_d;

  logic           [COMMIT_LOAD_LANES-1:0] wait_c5;
  logic           [COMMIT_LOAD_LANES-1:0] wait_next;
  logic                                   advance_q;
  logic                                   hold_out_q;
  logic                                   hold_d;
  logic           [COMMIT_LOAD_LANES-1:0] grant_c5;
  logic                                   grant;
  logic           [           LANE_W-1:0] grant_lane;
  ver_stage_e                             grant_stage;
  obl_granule_t                           grant_granule;
  obl_rob_id_t                            grant_rob_id;
  logic                                   resp_oldest;
  ver_stage_e                             resp_stage_next;
  obl_cmt_store_t [     NOTED_STORES-1:0] older_store;

  // Arbitration
  assign wait_c5 = need_c5 & ~issued_q;

  always_comb begin
    grant_c5 = '0;
    if (!retry_q.valid) begin
      for (int lane = COMMIT_LOAD_LANES - 1; lane >= 0; lane--) begin
        if (wait_c5[lane]) begin
          grant_c5 = '0;
          grant_c5[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    grant_lane = retry_q.lane;
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      if (grant_c5[lane]) begin
        grant_lane = LANE_W'(lane);
      end
    end
  end

  assign grant         = retry_q.valid || |grant_c5;
  assign grant_stage   = retry_q.valid ? retry_q.stage : VER_C5;
  assign grant_granule = load[grant_stage][grant_lane].granule;
  assign grant_rob_id  = load[grant_stage][grant_lane].rob_id;

  // Hold
  // Both hold registers take retry_q.valid || (read_q.valid && read_q.retry) ||
  // |(wait_c5 & ~grant_c5) one cycle early, and the bound checker compares
  // them with that rule in every cycle. The commit pipe gets its own register,
  // which keeps verify's fanout off the path into the SB and SSBF. Verify's
  // copy is stored inverted so that synthesis does not merge the two.
  assign hold          = !advance_q;
  assign hold_out      = hold_out_q;

  // Requests
  always_comb begin
    l1_req_c5            = '0;
    l1_req_c5.valid      = grant;
    l1_req_c5.op         = OBL_L1_OP_READ;
    l1_req_c5.size       = OBL_SIZE_D;
    l1_req_c5.paddr      = {grant_granule, {GRANULE_OFFSET_W{1'b0}}};
    sb_search_c5.valid   = grant;
    sb_search_c5.granule = grant_granule;
  end

  // First reads only, the ones the counters see
  assign start_c5 = flush_c8 ? '0 : grant_c5;

  // Older store notes, oldest first
  assign older_store = {store_c5, store_c6, store_c7};

  always_comb begin
    for (int store = 0; store < NOTED_STORES; store++) begin
      noted_d[store].data = older_store[store].data;
      noted_d[store].mask = '0;
      if (older_store[store].valid && older_store[store].granule == grant_granule && obl_rob_older(
              older_store[store].rob_id, grant_rob_id
          )) begin
        noted_d[store].mask = older_store[store].mask;
      end
    end
  end

  // A retry always holds, so its load is in the same stage when the answer comes.
  always_comb begin
    read_d       = '0;
    read_d.valid = grant && !flush_c8;
    read_d.retry = retry_q.valid;
    read_d.lane  = grant_lane;
    read_d.stage = hold ? grant_stage : ver_stage_e'(grant_stage + 1'b1);
  end

  // Response
  assign resp_oldest     = load[read_q.stage][read_q.lane].oldest;
  assign resp_stage_next = hold ? read_q.stage : ver_stage_e'(read_q.stage + 1'b1);

  always_comb begin
    resp_write = '0;
    resp_miss  = !resp_hit_c6;
    retry_d    = retry_q;
    if (retry_q.valid) begin
      retry_d.valid = 1'b0;
    end
    if (read_q.valid) begin
      if (!resp_hit_c6 && resp_oldest) begin
        retry_d.valid = 1'b1;
        retry_d.lane  = read_q.lane;
        retry_d.stage = resp_stage_next;
      end else begin
        resp_write[resp_stage_next][read_q.lane] = 1'b1;
      end
    end
    if (flush_c8) begin
      retry_d = '0;
    end
  end

  // Next hold. A retry or a read behind one holds, and otherwise more than one
  // C5 load waiting, since one of them gets the port.
  always_comb begin
    wait_next = hold ? wait_c5 & ~grant_c5 : need_c4;
    hold_d    = !flush_c8 && (retry_d.valid || retry_q.valid || |(wait_next & (wait_next - 1'b1)));
  end

  // C5 issue flags
  always_comb begin
    issued_d = issued_q | grant_c5;
    if (flush_c8 || !hold) begin
      issued_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q    <= '0;
      read_q     <= '0;
      issued_q   <= '0;
      advance_q  <= 1'b1;
      hold_out_q <= 1'b0;
    end else begin
      retry_q    <= retry_d;
      read_q     <= read_d;
      issued_q   <= issued_d;
      advance_q  <= !hold_d;
      hold_out_q <= hold_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noted_q <= '0;
    end else if (grant) begin
      noted_q <= noted_d;
    end
  end

  assign noted_c6      = noted_q;
  assign issued_c5     = issued_q;
  assign retry_pending = retry_q.valid;
  assign read_inflight = read_q;

endmodule
