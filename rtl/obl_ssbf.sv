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
  typedef logic [SSBF_BANKS-1:0][SSBF_ROWS-1:0] select_t;

  obl_ssn_t                          ssn_q        [SSBF_BANKS][SSBF_ROWS];
  logic     [        SSBF_BANKS-1:0] sweep_raise;
  select_t  [COMMIT_STORE_LANES-1:0] write_select;
  logic     [         SSBF_ROWS-1:0] sweep_select;
  obl_ssn_t                          sweep_floor;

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
    sweep_floor = svw_floor(sweep_block);
  end

  // Entry selects, decoded once for all bits
  always_comb begin
    for (int row = 0; row < SSBF_ROWS; row++) begin
      for (int lane = 0; lane < COMMIT_STORE_LANES; lane++) begin
        for (int bank = 0; bank < SSBF_BANKS; bank++) begin
          write_select[lane][bank][row] = write_valid_c7[lane] &&
              bank_t'(write_index_c7[lane]) == bank_t'(bank) &&
              row_t'(write_index_c7[lane] >> BANK_W) == row_t'(row);
        end
      end
      sweep_select[row] = sweep_row == row_t'(row);
    end
  end

  // Lane 1 is the younger store, so its write wins on a shared entry. The
  // sweep never meets a write in its row, because it waits on a conflict.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < SSBF_BANKS; bank++) begin
        for (int row = 0; row < SSBF_ROWS; row++) begin
          ssn_q[bank][row] <= '0;
        end
      end
    end else begin
      for (int bank = 0; bank < SSBF_BANKS; bank++) begin
        for (int row = 0; row < SSBF_ROWS; row++) begin
          if (write_select[1][bank][row]) begin
            ssn_q[bank][row] <= write_ssn_c7[1];
          end else if (write_select[0][bank][row]) begin
            ssn_q[bank][row] <= write_ssn_c7[0];
          end else if (sweep_select[row] && sweep_raise[bank]) begin
            ssn_q[bank][row] <= sweep_floor;
          end
        end
      end
    end
  end

  // Read ports
  // Each port decodes its index once and ORs the selected entry, which maps
  // to fewer cells than a mux tree per bit.
  always_comb begin
    for (int lane = 0; lane < COMMIT_LOAD_LANES; lane++) begin
      read_ssn_c4[lane] = '0;
      for (int bank = 0; bank < SSBF_BANKS; bank++) begin
        for (int row = 0; row < SSBF_ROWS; row++) begin
          read_ssn_c4[lane] |= ssn_q[bank][row] & {SSN_W{
              bank_t'(read_index_c4[lane]) == bank_t'(bank) &&
              row_t'(read_index_c4[lane] >> BANK_W) == row_t'(row)}};
        end
      end
    end
  end

endmodule
