// Store sequence bloom filter, one SSN per physical granule index PA[12:3]

module obl_ssbf
  import obl_pkg::*;
  import obl_svw_pkg::*;
#(
    parameter  int unsigned SSBF_ENTRIES = obl_pkg::SSBF_ENTRIES,
    parameter  int unsigned SSBF_BANKS   = obl_pkg::SSBF_BANKS,
    localparam int unsigned SSBF_INDEX_W = $clog2(SSBF_ENTRIES),
    localparam int unsigned SSBF_ROWS    = SSBF_ENTRIES / SSBF_BANKS,
    localparam int unsigned SSBF_ROW_W   = $clog2(SSBF_ROWS)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic       [COMMIT_STORE_LANES-1:0]                   write_valid_c7,
    input  logic       [COMMIT_STORE_LANES-1:0][SSBF_INDEX_W-1:0] write_index_c7,
    input  obl_ssn_t   [COMMIT_STORE_LANES-1:0]                   write_ssn_c7,
    input  logic       [ COMMIT_LOAD_LANES-1:0][SSBF_INDEX_W-1:0] read_index_c4,
    output obl_ssn_t   [ COMMIT_LOAD_LANES-1:0]                   read_ssn_c4,
    input  logic                                                  sweep_valid,
    input  logic       [        SSBF_ROW_W-1:0]                   sweep_row,
    input  svw_block_t                                            sweep_block,
    output logic                                                  sweep_conflict
);

  localparam int unsigned BANK_W = $clog2(SSBF_BANKS);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [SSBF_ROW_W-1:0] row_t;

  // Banks by PA[5:3], rows by PA[12:6]
  obl_ssn_t                  ssn_q       [SSBF_BANKS][SSBF_ROWS];
  logic     [SSBF_BANKS-1:0] sweep_raise;

  // Sweep row check
  // Only the block bits of the swept row are read, so this port is narrow.
  always_comb begin
    sweep_conflict = 1'b0;
    for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
      if (write_valid_c7[lane] && row_t'(write_index_c7[lane] >> BANK_W) == sweep_row) begin
        sweep_conflict = 1'b1;
      end
    end
    for (int bank = 0; bank < SSBF_BANKS; bank++) begin
      sweep_raise[bank] = sweep_valid && !sweep_conflict &&
          svw_stale(ssn_q[bank][sweep_row][SSN_W-1:SWEEP_PERIOD_W], sweep_block);
    end
  end

  // Lane 1 is the younger store, so its write is issued last and wins on a shared entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < SSBF_BANKS; bank++) begin
        for (int row = 0; row < SSBF_ROWS; row++) begin
          ssn_q[bank][row] <= '0;
        end
      end
    end else begin
      for (int bank = 0; bank < SSBF_BANKS; bank++) begin
        if (sweep_raise[bank]) ssn_q[bank][sweep_row] <= svw_floor(sweep_block);
      end
      for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
        if (write_valid_c7[lane]) begin
          ssn_q[bank_t'(write_index_c7[lane])][row_t'(write_index_c7[lane] >> BANK_W)] <=
              write_ssn_c7[lane];
        end
      end
    end
  end

  // Read ports
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      read_ssn_c4[lane] = ssn_q[bank_t'(read_index_c4[lane])][row_t'(read_index_c4[lane]>>BANK_W)];
    end
  end

endmodule
