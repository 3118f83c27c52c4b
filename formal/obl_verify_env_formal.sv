// Commit pipe around verify, shared by the verify proof harnesses
//
// C4 to C7 advance together unless verify holds, a flush empties C5 to C7,
// and while held C4 keeps its contents. The pipe carries every C4 load and
// store on to C7 for the harness, and it holds the rules that C4 must obey.

module obl_verify_env_formal
  import obl_pkg::*;
#(
    localparam int unsigned LOADS  = COMMIT_LOAD_LANES,
    localparam int unsigned STORES = COMMIT_STORE_LANES,
    localparam int unsigned STAGES = 3
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  obl_cmt_load_t  [ LOADS-1:0]             cmt_ver_load_c4,
    input  obl_cmt_store_t [STORES-1:0]             cmt_ver_store_c4,
    input  obl_flush_t                              cmt_all_flush_c8,
    input  logic                                    ver_cmt_hold,
    output logic                                    pipe_flush,
    output logic                                    pipe_advance,
    output obl_cmt_load_t  [STAGES-1:0][ LOADS-1:0] pipe_load_c5_c7,
    output obl_cmt_store_t [STAGES-1:0][STORES-1:0] pipe_store_c5_c7
);

  logic flush;
  logic advance;

  assign flush        = cmt_all_flush_c8.valid;
  assign advance      = !ver_cmt_hold;
  assign pipe_flush   = flush;
  assign pipe_advance = advance;

  // C5 to C7
  obl_cmt_load_t  [STAGES-1:0][ LOADS-1:0] load_q;
  obl_cmt_store_t [STAGES-1:0][STORES-1:0] store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q  <= '0;
      store_q <= '0;
    end else if (flush) begin
      for (int g = 0; g < STAGES; g++) begin
        for (int l = 0; l < LOADS; l++) begin
          load_q[g][l].valid <= 1'b0;
        end
      end
      store_q <= '0;
    end else if (advance) begin
      load_q  <= {load_q[STAGES-2:0], cmt_ver_load_c4};
      store_q <= {store_q[STAGES-2:0], cmt_ver_store_c4};
    end
  end

  assign pipe_load_c5_c7  = load_q;
  assign pipe_store_c5_c7 = store_q;

  // Commit pipe rules
  // Ops of C4 to C7 in one list, four per stage (two loads, then two stores).
  // A pair that involves C4 is assumed to be in program order and a pair
  // inside C5 to C7 is checked to have stayed so.
  localparam int unsigned STAGE_OPS = LOADS + STORES;
  localparam int unsigned PIPE_OPS = (STAGES + 1) * STAGE_OPS;

  logic           [PIPE_OPS-1:0] op_valid;
  obl_rob_id_t    [PIPE_OPS-1:0] op_rob;
  obl_ssn_t       [PIPE_OPS-1:0] op_ssn;
  logic                          order_c4;
  logic                          order_later;
  logic                          oldest_ok;
  logic                          held_q;
  obl_cmt_load_t  [   LOADS-1:0] load_c4_q;
  obl_cmt_store_t [  STORES-1:0] store_c4_q;

  function automatic logic pair_in_order(int a, int b, logic [PIPE_OPS-1:0] valid,
                                         obl_rob_id_t [PIPE_OPS-1:0] rob,
                                         obl_ssn_t [PIPE_OPS-1:0] ssn);
    int   stage_a;
    int   stage_b;
    int   slot_a;
    int   slot_b;
    logic ok;
    stage_a = a / STAGE_OPS;
    stage_b = b / STAGE_OPS;
    slot_a = a % STAGE_OPS;
    slot_b = b % STAGE_OPS;
    ok = 1'b1;
    if (valid[a] && valid[b]) begin
      if (stage_a < stage_b) begin
        ok = obl_rob_older(rob[b], rob[a]);
      end else if (slot_a < LOADS && slot_b < LOADS) begin
        ok = obl_rob_older(rob[a], rob[b]);
      end else if (slot_a >= LOADS && slot_b >= LOADS) begin
        // A split store shows one id in both lanes
        ok = obl_rob_older(rob[a], rob[b]) || rob[a] == rob[b];
      end else begin
        ok = rob[a] != rob[b];
      end
      // Store SSNs follow program order
      if (slot_a >= LOADS && slot_b >= LOADS) begin
        if (rob[a] == rob[b]) begin
          ok &= ssn[a] == ssn[b];
        end else begin
          ok &= obl_rob_older(rob[a], rob[b]) == obl_ssn_newer(ssn[b], ssn[a]);
        end
      end
    end
    return ok;
  endfunction

  always_comb begin
    op_valid = '0;
    op_rob   = '0;
    op_ssn   = '0;
    for (int l = 0; l < LOADS; l++) begin
      op_valid[l] = cmt_ver_load_c4[l].valid;
      op_rob[l]   = cmt_ver_load_c4[l].rob_id;
    end
    for (int s = 0; s < STORES; s++) begin
      op_valid[LOADS+s] = cmt_ver_store_c4[s].valid;
      op_rob[LOADS+s]   = cmt_ver_store_c4[s].rob_id;
      op_ssn[LOADS+s]   = cmt_ver_store_c4[s].ssn;
    end
    for (int g = 0; g < STAGES; g++) begin
      for (int l = 0; l < LOADS; l++) begin
        op_valid[(g+1)*STAGE_OPS+l] = load_q[g][l].valid;
        op_rob[(g+1)*STAGE_OPS+l]   = load_q[g][l].rob_id;
      end
      for (int s = 0; s < STORES; s++) begin
        op_valid[(g+1)*STAGE_OPS+LOADS+s] = store_q[g][s].valid;
        op_rob[(g+1)*STAGE_OPS+LOADS+s]   = store_q[g][s].rob_id;
        op_ssn[(g+1)*STAGE_OPS+LOADS+s]   = store_q[g][s].ssn;
      end
    end

    order_c4    = 1'b1;
    order_later = 1'b1;
    for (int a = 0; a < PIPE_OPS; a++) begin
      for (int b = a + 1; b < PIPE_OPS; b++) begin
        if (a < STAGE_OPS) begin
          order_c4 &= pair_in_order(a, b, op_valid, op_rob, op_ssn);
        end else begin
          order_later &= pair_in_order(a, b, op_valid, op_rob, op_ssn);
        end
      end
    end

    // An oldest load is the first op of its group with C5 to C8 empty
    oldest_ok = 1'b1;
    for (int l = 0; l < LOADS; l++) begin
      if (cmt_ver_load_c4[l].valid && cmt_ver_load_c4[l].oldest) begin
        if (op_valid[PIPE_OPS-1:STAGE_OPS] != '0 || (l == 1 && op_valid[0])) begin
          oldest_ok = 1'b0;
        end
        for (int s = 0; s < STORES; s++) begin
          if (op_valid[LOADS+s] && obl_rob_older(op_rob[LOADS+s], op_rob[l])) begin
            oldest_ok = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      load_c4_q  <= '0;
      store_c4_q <= '0;
    end else begin
      held_q     <= ver_cmt_hold && !flush;
      load_c4_q  <= cmt_ver_load_c4;
      store_c4_q <= cmt_ver_store_c4;
    end
  end

  m_program_order :
  assume property (@(posedge clk_i) !rst_ni || order_c4);

  m_oldest :
  assume property (@(posedge clk_i) !rst_ni || oldest_ok);

  m_c4_held :
  assume property (@(posedge clk_i) !held_q ||
                   (cmt_ver_load_c4 == load_c4_q && cmt_ver_store_c4 == store_c4_q));

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end
`endif

  // Strengthening for both proofs. The sampled form is kept in simulation too,
  // so that the check run there is the one the engines prove.
  a_program_order :
  assert property (@(posedge clk_i) !rst_ni || order_later);

endmodule
