// Delayed-load buffer.
//
// A delayed load whose predicted store has not drained parks here from LD2
// with its address, in a free entry or, when none is free, in the entry of
// the youngest parked load if it is older than that load, which is pushed out
// and replayed. Each entry keeps a ready bit, set once SSN_drained has reached
// its pred_ssn, and every cycle the oldest ready entry goes back to LD1 of one
// pipe, alternating between the pipes and skipping a pipe busy with a split.

module obl_delayed_buffer
  import obl_pkg::*;
  import obl_load_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Park requests from LD2
    input  logic           [LOAD_PIPES-1:0] lane_dlb_park_ld2,
    input  obl_dlb_entry_t [LOAD_PIPES-1:0] lane_dlb_entry_ld2,
    output logic           [LOAD_PIPES-1:0] dlb_lane_grant_ld2,
    output logic           [LOAD_PIPES-1:0] dlb_lane_push_out_ld2,
    output obl_rob_id_t                     dlb_lane_push_out_rob_id_ld2,

    // Re-entry into LD1 of one pipe
    input  logic           [LOAD_PIPES-1:0] lane_split_ld1,
    output logic           [LOAD_PIPES-1:0] dlb_lane_reentry_ld0,
    output obl_dlb_entry_t                  dlb_lane_entry_ld0,

    input obl_ssn_t    sb_drained_ssn,
    input logic        core_lsu_squash_valid,
    input obl_rob_id_t core_lsu_squash_rob_id,
    input logic        cmt_all_flush_valid_c8
);

  obl_dlb_entry_t [DLB_ENTRIES-1:0]                  entry_q;
  logic           [DLB_ENTRIES-1:0]                  valid_q;
  logic           [DLB_ENTRIES-1:0]                  valid_d;
  logic           [DLB_ENTRIES-1:0]                  ready_q;
  logic           [DLB_ENTRIES-1:0]                  ready_d;
  logic                                              pipe_q;

  logic           [DLB_ENTRIES-1:0]                  kill;
  logic           [DLB_ENTRIES-1:0]                  candidate;
  logic           [DLB_ENTRIES-1:0]                  pick;
  logic                                              pick_valid;
  logic                                              leave;
  logic                                              to_pipe1;
  logic           [DLB_ENTRIES-1:0][DLB_ENTRIES-1:0] older;

  logic           [DLB_ENTRIES-1:0]                  free;
  logic           [DLB_ENTRIES-1:0]                  first_free;
  logic           [DLB_ENTRIES-1:0]                  second_free;
  logic           [ LOAD_PIPES-1:0]                  free_grant;
  logic           [DLB_ENTRIES-1:0]                  stay;
  logic           [DLB_ENTRIES-1:0]                  youngest;
  obl_rob_id_t                                       youngest_rob_id;
  logic           [ LOAD_PIPES-1:0]                  can_push;
  logic           [ LOAD_PIPES-1:0]                  push;
  logic           [ LOAD_PIPES-1:0][DLB_ENTRIES-1:0] write;

  // Kill and age
  always_comb begin
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      kill[i] = obl_ld_killed(core_lsu_squash_valid, core_lsu_squash_rob_id, cmt_all_flush_valid_c8,
                              entry_q[i].rob_id);
      for (int j = 0; j < DLB_ENTRIES; j++) begin
        older[i][j] = obl_rob_older(entry_q[i].rob_id, entry_q[j].rob_id);
      end
    end
  end

  // Oldest ready entry
  assign candidate  = valid_q & ready_q;
  assign pick_valid = |candidate;

  always_comb begin
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      pick[i] = candidate[i];
      for (int j = 0; j < DLB_ENTRIES; j++) begin
        if (candidate[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    dlb_lane_entry_ld0 = '0;
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      if (pick[i]) begin
        dlb_lane_entry_ld0 = dlb_lane_entry_ld0 | entry_q[i];
      end
    end
  end

  // Re-entry pipe. The pipe that did not take the last departure is asked
  // first, and a pipe whose LD1 holds a low half needs that slot next cycle.
  assign leave    = pick_valid && !(&lane_split_ld1);
  assign to_pipe1 = pipe_q ? !lane_split_ld1[1] : lane_split_ld1[0];

  assign dlb_lane_reentry_ld0[0] = leave && !to_pipe1;
  assign dlb_lane_reentry_ld0[1] = leave && to_pipe1;

  // Free entries, pipe 0 first
  assign free = ~valid_q;

  always_comb begin
    first_free  = '0;
    second_free = '0;
    for (int i = DLB_ENTRIES - 1; i >= 0; i--) begin
      if (free[i]) begin
        second_free = first_free;
        first_free = '0;
        first_free[i] = 1'b1;
      end
    end
  end

  assign free_grant[0] = lane_dlb_park_ld2[0] && (|first_free);
  assign free_grant[1] = lane_dlb_park_ld2[1] && (free_grant[0] ? (|second_free) : (|first_free));

  // Push-out victim: the youngest entry other than the oldest ready one. The
  // pick is left out whether or not it leaves, to keep the split check off
  // this path.
  assign stay = valid_q & ~pick;

  always_comb begin
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      youngest[i] = stay[i];
      for (int j = 0; j < DLB_ENTRIES; j++) begin
        if (stay[j] && older[i][j]) begin
          youngest[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    youngest_rob_id = '0;
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      if (youngest[i]) begin
        youngest_rob_id = youngest_rob_id | entry_q[i].rob_id;
      end
    end
  end

  // One push-out per cycle, taken by the older of two parking loads
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_can_push
    assign can_push[p] = lane_dlb_park_ld2[p] && !free_grant[p] && (|youngest) && obl_rob_older(
        lane_dlb_entry_ld2[p].rob_id, youngest_rob_id
    );
  end

  assign push[0] = can_push[0] && !(can_push[1] && obl_rob_older(
      lane_dlb_entry_ld2[1].rob_id, lane_dlb_entry_ld2[0].rob_id
  ));
  assign push[1] = can_push[1] && !push[0];

  assign dlb_lane_grant_ld2 = free_grant | push;
  assign dlb_lane_push_out_ld2 = push & {LOAD_PIPES{!(|(youngest & kill))}};
  assign dlb_lane_push_out_rob_id_ld2 = youngest_rob_id;

  always_comb begin
    write[0] = '0;
    write[1] = '0;
    if (free_grant[0]) begin
      write[0] = first_free;
    end else if (push[0]) begin
      write[0] = youngest;
    end
    if (free_grant[1]) begin
      write[1] = free_grant[0] ? second_free : first_free;
    end else if (push[1]) begin
      write[1] = youngest;
    end
  end

  // Readiness is registered to keep the SSN compare off the issue ready path.
  // An entry can leave in the cycle after SSN_drained reaches its pred_ssn.
  always_comb begin
    valid_d = (valid_q & ~kill & ~(pick &{DLB_ENTRIES{leave}})) | write[0] | write[1];
    for (int i = 0; i < DLB_ENTRIES; i++) begin
      if (write[0][i]) begin
        ready_d[i] = !obl_ssn_newer(lane_dlb_entry_ld2[0].pred_ssn, sb_drained_ssn);
      end else if (write[1][i]) begin
        ready_d[i] = !obl_ssn_newer(lane_dlb_entry_ld2[1].pred_ssn, sb_drained_ssn);
      end else begin
        ready_d[i] = !obl_ssn_newer(entry_q[i].pred_ssn, sb_drained_ssn);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      ready_q <= '0;
      pipe_q  <= 1'b0;
    end else begin
      valid_q <= valid_d;
      ready_q <= ready_d;
      if (leave) begin
        pipe_q <= !to_pipe1;
      end
    end
  end

  for (genvar i = 0; i < DLB_ENTRIES; i++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (write[0][i]) begin
        entry_q[i] <= lane_dlb_entry_ld2[0];
      end else if (write[1][i]) begin
        entry_q[i] <= lane_dlb_entry_ld2[1];
      end
    end
  end

endmodule
