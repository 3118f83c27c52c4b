// Store address log: granule, byte mask and split halves of each committed store by SSN[6:0]

module obl_store_log
  import obl_pkg::*;
  import obl_svw_pkg::*;
#(
    parameter  int unsigned SAL_ENTRIES = obl_pkg::SAL_ENTRIES,
    localparam int unsigned SAL_INDEX_W = $clog2(SAL_ENTRIES)
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    input  obl_cmt_store_t [COMMIT_STORE_LANES-1:0]                  write_c7,
    input  obl_evt_t                                                 event_count,
    input  logic           [ COMMIT_LOAD_LANES-1:0][SAL_INDEX_W-1:0] read_index_c4,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                  read_entry_c4,
    input  logic           [ COMMIT_LOAD_LANES-1:0][SAL_INDEX_W-1:0] train_index_c5,
    output obl_sal_entry_t [ COMMIT_LOAD_LANES-1:0]                  train_entry_c5,
    input  logic                                                     sweep_valid,
    input  logic           [       SAL_INDEX_W-1:0]                  sweep_index,
    input  svw_block_t                                               sweep_block,
    output logic                                                     sweep_conflict
);

  localparam int unsigned ENTRY_W = $bits(obl_sal_entry_t);

  obl_sal_entry_t                                           entry_q      [SAL_ENTRIES];
  obl_sal_entry_t [COMMIT_STORE_LANES-1:0]                  write_entry;
  logic           [COMMIT_STORE_LANES-1:0]                  write_valid;
  logic           [COMMIT_STORE_LANES-1:0][SAL_ENTRIES-1:0] write_select;
  logic           [       SAL_ENTRIES-1:0]                  sweep_select;
  logic                                                     sweep_expire;

  // Sweep check
  // An evt cannot be raised like a stamp, because a newer evt would let a
  // bypass check pass. The sweep invalidates the entry instead.
  always_comb begin
    sweep_conflict = 1'b0;
    for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
      if (write_c7[lane].valid && SAL_INDEX_W'(write_c7[lane].ssn) == sweep_index) begin
        sweep_conflict = 1'b1;
      end
    end
    sweep_expire = sweep_valid && !sweep_conflict && entry_q[sweep_index].valid &&
        svw_stale(entry_q[sweep_index].evt[EVT_W-1:SWEEP_PERIOD_W], sweep_block);
  end

  // Both halves of a split store carry one SSN and sit in lanes 0 and 1, so
  // lane 0 writes the entry of the pair and lane 1 writes only a store of its own.
  always_comb begin
    write_entry[0] = obl_sal_entry(write_c7[0], write_c7[1], event_count);
    write_entry[1] = obl_sal_entry(write_c7[1], '0, event_count);
    write_valid[0] = write_c7[0].valid;
    write_valid[1] = write_c7[1].valid && !write_c7[1].split;
  end

  // Entry selects, decoded once for all bits
  always_comb begin
    for (int index = 0; index < SAL_ENTRIES; index++) begin
      for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
        write_select[lane][index] = write_valid[lane] &&
            SAL_INDEX_W'(write_c7[lane].ssn) == SAL_INDEX_W'(index);
      end
      sweep_select[index] = sweep_expire && sweep_index == SAL_INDEX_W'(index);
    end
  end

  // Lane 1 is the younger store and wins on a shared entry. The sweep never
  // meets a write, because it waits on a conflict.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < SAL_ENTRIES; index++) begin
        entry_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < SAL_ENTRIES; index++) begin
        if (write_select[1][index]) begin
          entry_q[index] <= write_entry[1];
        end else if (write_select[0][index]) begin
          entry_q[index] <= write_entry[0];
        end else if (sweep_select[index]) begin
          entry_q[index].valid <= 1'b0;
        end
      end
    end
  end

  // Read ports
  // Each port decodes its index once and ORs the selected entry, which maps
  // to fewer cells than a mux tree per bit.
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      read_entry_c4[lane]  = '0;
      train_entry_c5[lane] = '0;
      for (int index = 0; index < SAL_ENTRIES; index++) begin
        read_entry_c4[lane] |= entry_q[index] &
            {ENTRY_W{read_index_c4[lane] == SAL_INDEX_W'(index)}};
        train_entry_c5[lane] |= entry_q[index] &
            {ENTRY_W{train_index_c5[lane] == SAL_INDEX_W'(index)}};
      end
    end
  end

endmodule
