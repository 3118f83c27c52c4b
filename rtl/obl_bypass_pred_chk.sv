// Bypass predictor assertions: rename handshake, sweep, stall and drain, and results

module obl_bypass_pred_chk
  import obl_pkg::*;
  import obl_bypass_pred_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                                     core_lsu_rename_valid_rn0,
    input logic                                     ren_ssn_fire_rn0,
    input obl_train_req_t   [COMMIT_LOAD_LANES-1:0] cmt_pred_train_c8,
    // Only the valid bit of the flush and the enable bit of the control register matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input obl_flush_t                               cmt_all_flush_c8,
    input obl_csr_ctrl_t                            csr_all_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input obl_pred_result_t [     RENAME_WIDTH-1:0] pred_ren_result_rn1,
    input logic                                     pred_ren_stall,
    input logic                                     pred_ren_busy,

    // Internal state
    input logic                                     busy_q,
    input logic             [      PRED_COPIES-1:0] rn1_valid_q,
    input obl_slot_t        [      PRED_COPIES-1:0] rn1_slot_q,
    input logic             [COMMIT_LOAD_LANES-1:0] train_valid,
    input obl_pred_count_t                          insensitive_count,
    input obl_pred_count_t                          sensitive_count,
    input logic                                     insensitive_dropped,
    input logic                                     sensitive_dropped,
    input logic                                     drain_q,
    input logic                                     queues_empty,
    input logic             [      PRED_COPIES-1:0] insensitive_hit_rn1,
    input logic             [      PRED_COPIES-1:0] insensitive_lost_rn1,
    input obl_dist_t        [      PRED_COPIES-1:0] insensitive_distance_rn1,
    input logic             [      PRED_COPIES-1:0] sensitive_hit_rn1,
    input logic             [      PRED_COPIES-1:0] sensitive_lost_rn1,
    input obl_dist_t        [      PRED_COPIES-1:0] sensitive_distance_rn1,
    input obl_pred_result_t [      PRED_COPIES-1:0] rn1_load_result
);

  // Every queued request needs at most a read, an update and a write cycle.
  localparam int unsigned DRAIN_CYCLES = 3 * PRED_TRAIN_QUEUE;
  // The reset sweep clears one set a cycle.
  localparam int unsigned PRED_SWEEP_CYCLES = PRED_SETS;
  localparam int unsigned SWEEP_COUNT_W = $clog2(PRED_SWEEP_CYCLES + 1);
  localparam int unsigned DRAIN_COUNT_W = $clog2(DRAIN_CYCLES + 2);

  logic [SWEEP_COUNT_W-1:0] sweep_cycles_q;
  logic [DRAIN_COUNT_W-1:0] drain_cycles_q;
  logic [ RENAME_WIDTH-1:0] slot_looked_up;
  logic [ RENAME_WIDTH-1:0] result_hit;
  logic [ RENAME_WIDTH-1:0] result_path;
  logic                     draining;
  logic                     enable_q;

  default clocking @(posedge clk_i);
  endclocking

  // The checker samples the reset as a plain input.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_ni);
  /* verilator lint_on SYNCASYNCNET */

  // Sweep and drain counters
  assign draining = drain_q && !queues_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_cycles_q <= '0;
      drain_cycles_q <= '0;
      enable_q       <= 1'b0;
    end else begin
      enable_q <= csr_all_ctrl.predictor_enable;
      if (busy_q) begin
        sweep_cycles_q <= sweep_cycles_q + 1'b1;
      end
      if (cmt_all_flush_c8.valid || !draining) begin
        drain_cycles_q <= '0;
      end else if (drain_cycles_q <= DRAIN_COUNT_W'(DRAIN_CYCLES)) begin
        drain_cycles_q <= drain_cycles_q + 1'b1;
      end
    end
  end

  // Result slots
  always_comb begin
    slot_looked_up = '0;
    for (int j = 0; j < PRED_COPIES; j++) begin
      if (rn1_valid_q[j]) begin
        slot_looked_up[rn1_slot_q[j]] = 1'b1;
      end
    end
    for (int k = 0; k < RENAME_WIDTH; k++) begin
      result_hit[k]  = pred_ren_result_rn1[k].hit;
      result_path[k] = pred_ren_result_rn1[k].path_sensitive;
    end
  end

  // Rename handshake
  a_fire_not_stalled :
  assert property (ren_ssn_fire_rn0 |-> !pred_ren_stall && !pred_ren_busy);

  a_fire_valid :
  assert property (ren_ssn_fire_rn0 |-> core_lsu_rename_valid_rn0);

  // Reset sweep
  a_sweep_length :
  assert property (busy_q |-> sweep_cycles_q < SWEEP_COUNT_W'(PRED_SWEEP_CYCLES));

  a_sweep_done :
  assert property (!busy_q |-> sweep_cycles_q == SWEEP_COUNT_W'(PRED_SWEEP_CYCLES));

  a_busy_output :
  assert property (pred_ren_busy == busy_q);

  a_no_training_in_sweep :
  assert property (busy_q |-> train_valid == '0);

  // Training queues
  a_queue_bound :
  assert property (insensitive_count <= PRED_QUEUE_COUNT_W'(PRED_TRAIN_QUEUE) &&
                   sensitive_count <= PRED_QUEUE_COUNT_W'(PRED_TRAIN_QUEUE));

  // A full queue drops requests, and only the drain after a flush stalls rename.
  a_stall_only_draining :
  assert property (pred_ren_stall |-> draining);

  a_correct_bypass_not_queued :
  assert property ((train_valid[0] && cmt_pred_train_c8[0].bypass_correct) == 1'b0 &&
                   (train_valid[1] && cmt_pred_train_c8[1].bypass_correct) == 1'b0);

  a_no_retire_while_draining :
  assert property (draining |-> !cmt_pred_train_c8[0].valid && !cmt_pred_train_c8[1].valid);

  a_drain_bound :
  assert property (drain_cycles_q < DRAIN_COUNT_W'(DRAIN_CYCLES));

  // Results
  a_hit_only_looked_up :
  assert property ((result_hit & ~slot_looked_up) == '0);

  a_path_implies_hit :
  assert property ((result_path & ~result_hit) == '0);

  a_disabled_no_hit :
  assert property (!enable_q |-> result_hit == '0);

  a_known_outputs :
  assert property (!$isunknown({pred_ren_stall, pred_ren_busy, result_hit}));

  // Table choice. Unless the path-sensitive entry is saturated, a result names
  // the nearest store that either table holds, and a lost lookup waits for the
  // youngest older store.
  for (genvar j = 0; j < PRED_COPIES; j++) begin : g_choice
    logic      lost;
    obl_dist_t nearest;
    assign lost = insensitive_lost_rn1[j] || sensitive_lost_rn1[j];
    assign nearest = !sensitive_hit_rn1[j] ? insensitive_distance_rn1[j] :
        !insensitive_hit_rn1[j] ? sensitive_distance_rn1[j] :
        sensitive_distance_rn1[j] < insensitive_distance_rn1[j] ? sensitive_distance_rn1[j] :
        insensitive_distance_rn1[j];

    a_lost_delays :
    assert property (rn1_valid_q[j] && lost |-> rn1_load_result[j].hit &&
                     !rn1_load_result[j].path_sensitive && rn1_load_result[j].distance == '0 &&
                     rn1_load_result[j].confidence == '0);

    a_nearest_unless_saturated :
    assert property (rn1_valid_q[j] && !lost && rn1_load_result[j].hit |->
                     rn1_load_result[j].distance == nearest ||
                     (rn1_load_result[j].path_sensitive &&
                      rn1_load_result[j].confidence == PRED_CONF_MAX));

    a_hit_from_a_table :
    assert property (rn1_valid_q[j] && !lost |->
                     rn1_load_result[j].hit == (sensitive_hit_rn1[j] || insensitive_hit_rn1[j]));
  end

  // Cover points
  c_drop_without_stall :
  cover property ((insensitive_dropped || sensitive_dropped) && !pred_ren_stall);

  c_drain :
  cover property (draining);

  c_drop :
  cover property (insensitive_dropped || sensitive_dropped);

  c_path_sensitive_hit :
  cover property (result_path != '0);

  c_path_insensitive_hit :
  cover property ((result_hit & ~result_path) != '0);

endmodule

bind obl_bypass_pred obl_bypass_pred_chk u_bypass_pred_chk (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .core_lsu_rename_valid_rn0(core_lsu_rename_valid_rn0),
    .ren_ssn_fire_rn0         (ren_ssn_fire_rn0),
    .cmt_pred_train_c8        (cmt_pred_train_c8),
    .cmt_all_flush_c8         (cmt_all_flush_c8),
    .csr_all_ctrl             (csr_all_ctrl),
    .pred_ren_result_rn1      (pred_ren_result_rn1),
    .pred_ren_stall           (pred_ren_stall),
    .pred_ren_busy            (pred_ren_busy),
    .busy_q                   (busy_q),
    .rn1_valid_q              (rn1_valid_q),
    .rn1_slot_q               (rn1_slot_q),
    .train_valid              (train_valid),
    .insensitive_count        (insensitive_count),
    .sensitive_count          (sensitive_count),
    .insensitive_dropped      (insensitive_dropped),
    .sensitive_dropped        (sensitive_dropped),
    .drain_q                  (drain_q),
    .queues_empty             (queues_empty),
    .insensitive_hit_rn1      (insensitive_hit_rn1),
    .insensitive_lost_rn1     (insensitive_lost_rn1),
    .insensitive_distance_rn1 (insensitive_distance_rn1),
    .sensitive_hit_rn1        (sensitive_hit_rn1),
    .sensitive_lost_rn1       (sensitive_lost_rn1),
    .sensitive_distance_rn1   (sensitive_distance_rn1),
    .rn1_load_result          (rn1_load_result)
);
