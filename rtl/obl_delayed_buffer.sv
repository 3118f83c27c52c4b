// Delayed-load buffer.
//
// A delayed load whose predicted store has not drained parks here from LD2
// with its address. Each entry keeps a ready bit, set once SSN_drained has
// reached the entry's pred_ssn, and every cycle the oldest ready entry is sent
// back to the LD1 of one pipe, alternating between the pipes. That pipe's
// issue ready is low in the cycle the entry leaves, so its LD1 is free.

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

    // Re-entry into LD1 of one pipe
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
  logic           [DLB_ENTRIES-1:0][DLB_ENTRIES-1:0] older;

  logic           [DLB_ENTRIES-1:0]                  free;
  logic           [DLB_ENTRIES-1:0]                  first_free;
  logic           [DLB_ENTRIES-1:0]                  second_free;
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

  assign dlb_lane_reentry_ld0[0] = pick_valid && !pipe_q;
  assign dlb_lane_reentry_ld0[1] = pick_valid && pipe_q;

  // Allocation, pipe 0 first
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

  always_comb begin
    write = '0;
    dlb_lane_grant_ld2[0] = lane_dlb_park_ld2[0] && (|first_free);
    if (dlb_lane_grant_ld2[0]) begin
      write[0] = first_free;
      dlb_lane_grant_ld2[1] = lane_dlb_park_ld2[1] && (|second_free);
      write[1] = dlb_lane_grant_ld2[1] ? second_free : '0;
    end else begin
      dlb_lane_grant_ld2[1] = lane_dlb_park_ld2[1] && (|first_free);
      write[1] = dlb_lane_grant_ld2[1] ? first_free : '0;
    end
  end

  // Readiness is registered to keep the SSN compare off the issue ready path.
  // An entry can leave in the cycle after SSN_drained reaches its pred_ssn.
  always_comb begin
    valid_d = (valid_q & ~kill & ~pick) | write[0] | write[1];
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
      pipe_q  <= pipe_q ^ pick_valid;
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
