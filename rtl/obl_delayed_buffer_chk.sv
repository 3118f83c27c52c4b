// Delayed-load buffer assertions

module obl_delayed_buffer_chk
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    // Only some fields of the observed structs are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input obl_ssn_t                                          sb_drained_ssn,
    input logic           [ LOAD_PIPES-1:0]                  lane_dlb_park_ld2,
    input logic           [ LOAD_PIPES-1:0]                  dlb_lane_grant_ld2,
    input obl_dlb_entry_t [DLB_ENTRIES-1:0]                  entry_q,
    input logic           [DLB_ENTRIES-1:0]                  valid_q,
    input logic           [DLB_ENTRIES-1:0]                  ready_q,
    input logic           [DLB_ENTRIES-1:0]                  kill,
    input logic           [DLB_ENTRIES-1:0]                  candidate,
    input logic           [DLB_ENTRIES-1:0]                  pick,
    input logic                                              pick_valid,
    input logic           [ LOAD_PIPES-1:0][DLB_ENTRIES-1:0] write,
    input obl_dlb_entry_t [ LOAD_PIPES-1:0]                  lane_dlb_entry_ld2,
    input logic           [ LOAD_PIPES-1:0]                  lane_split_ld1,
    input logic           [ LOAD_PIPES-1:0]                  dlb_lane_reentry_ld0,
    input logic                                              leave,
    input logic           [ LOAD_PIPES-1:0]                  free_grant,
    input logic           [ LOAD_PIPES-1:0]                  push,
    input logic           [ LOAD_PIPES-1:0]                  dlb_lane_push_out_ld2,
    input obl_rob_id_t                                       dlb_lane_push_out_rob_id_ld2,
    input logic           [DLB_ENTRIES-1:0]                  youngest
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = $clog2(DLB_ENTRIES + 1) + 1;

  logic [COUNT_W-1:0] occupancy;
  logic [COUNT_W-1:0] leaving;
  logic [COUNT_W-1:0] arriving;

  assign occupancy = COUNT_W'($countones(valid_q));
  assign leaving = COUNT_W'($countones(
      valid_q & ((pick & {DLB_ENTRIES{leave}}) | kill | write[0] | write[1])
  ));
  assign arriving = COUNT_W'($countones(dlb_lane_grant_ld2));

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Allocation
  a_write_into_free_or_victim :
  assert property (((write[0] | write[1]) & valid_q & ~youngest) == '0);

  a_write_distinct :
  assert property ($onehot0(write[0]) && $onehot0(write[1]) && (write[0] & write[1]) == '0);

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe
    a_grant_is_write :
    assert property (dlb_lane_grant_ld2[p] == (|write[p]));

    a_grant_needs_park :
    assert property (dlb_lane_grant_ld2[p] |-> lane_dlb_park_ld2[p]);
  end

  a_pipe0_refused_only_when_full :
  assert property (lane_dlb_park_ld2[0] && !free_grant[0] |-> valid_q == '1);

  a_pipe1_refused_only_when_full :
  assert property (lane_dlb_park_ld2[1] && !free_grant[1] |-> $countones(
      ~valid_q
  ) <= 32'(free_grant[0]));

  // Push-out
  a_one_push :
  assert property ($onehot0(push) && (push & free_grant) == '0);

  a_push_into_victim :
  assert property (push != '0 |-> $onehot(youngest) && (youngest & pick) == '0);

  a_push_out_reported :
  assert property (dlb_lane_push_out_ld2 == (push & {LOAD_PIPES{!(|(youngest & kill))}}));

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_push
    a_push_victim_younger :
    assert property (push[p] |-> obl_rob_older(
        lane_dlb_entry_ld2[p].rob_id, dlb_lane_push_out_rob_id_ld2
    ));
  end

  for (genvar i = 0; i < DLB_ENTRIES; i++) begin : g_victim
    for (genvar j = 0; j < DLB_ENTRIES; j++) begin : g_other
      if (i != j) begin : g_pair
        a_victim_youngest :
        assert property (youngest[i] && valid_q[j] && !pick[j] |-> obl_rob_older(
            entry_q[j].rob_id, entry_q[i].rob_id
        ));
      end
    end
  end

  // A parking load older than every parked load and the other pipe's parking
  // load always gets an entry, so the oldest load always makes progress
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_oldest
    logic oldest_arrival;
    always_comb begin
      oldest_arrival = lane_dlb_park_ld2[p];
      for (int i = 0; i < DLB_ENTRIES; i++) begin
        if (valid_q[i] && !obl_rob_older(lane_dlb_entry_ld2[p].rob_id, entry_q[i].rob_id)) begin
          oldest_arrival = 1'b0;
        end
      end
      if (lane_dlb_park_ld2[1-p] && obl_rob_older(
              lane_dlb_entry_ld2[1-p].rob_id, lane_dlb_entry_ld2[p].rob_id
          )) begin
        oldest_arrival = 1'b0;
      end
    end

    a_oldest_parks :
    assert property (oldest_arrival |-> dlb_lane_grant_ld2[p]);
  end

  // Re-entry
  a_reentry_skips_split :
  assert property ((dlb_lane_reentry_ld0 & lane_split_ld1) == '0);

  // Splits hold a departure back one cycle at a time
  a_blocked_once :
  assert property (pick_valid && !leave |=> leave || !pick_valid);

  a_reentry_when_possible :
  assert property (pick_valid && !(&lane_split_ld1) |-> dlb_lane_reentry_ld0 != '0);

  // Occupancy
  a_occupancy_bound :
  assert property (occupancy <= COUNT_W'(DLB_ENTRIES));

  a_occupancy_step :
  assert property (1'b1 |=> occupancy == $past(occupancy - leaving + arriving));

  // Selection
  a_pick_onehot :
  assert property ($onehot0(pick) && pick_valid == (|pick));

  a_pick_ready :
  assert property ((pick & ~candidate) == '0);

  for (genvar i = 0; i < DLB_ENTRIES; i++) begin : g_pick
    for (genvar j = 0; j < DLB_ENTRIES; j++) begin : g_other
      if (i != j) begin : g_pair
        a_pick_oldest :
        assert property (pick[i] && candidate[j] |-> obl_rob_older(
            entry_q[i].rob_id, entry_q[j].rob_id
        ));
      end
    end
  end

  for (genvar i = 0; i < DLB_ENTRIES; i++) begin : g_entry
    // A parked entry stays, unchanged, until it re-enters, is killed or is pushed out
    a_entry_kept :
    assert property (valid_q[i] && !(pick[i] && leave) && !kill[i] && !write[0][i] && !write[1][i]
                     |=> valid_q[i] && entry_q[i] == $past(
        entry_q[i]
    ));

    // Ready exactly from the cycle after SSN_drained reached pred_ssn
    a_ready_drained :
    assert property (valid_q[i] |-> ready_q[i] == !obl_ssn_newer(
        entry_q[i].pred_ssn, $past(sb_drained_ssn)
    ));

    for (genvar j = i + 1; j < DLB_ENTRIES; j++) begin : g_other
      a_no_duplicate :
      assert property (valid_q[i] && valid_q[j] |-> entry_q[i].rob_id != entry_q[j].rob_id);
    end
  end

endmodule

bind obl_delayed_buffer obl_delayed_buffer_chk u_chk (.*);
