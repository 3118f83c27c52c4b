// C6 byte merge of a re-execution read: L1, then the SB, then noted older stores

module obl_verify_merge
  import obl_pkg::*;
  import obl_verify_pkg::*;
(
    input  obl_data_t                              l1_data_c6,
    input  obl_sb_search_resp_t                    sb_c6,
    input  ver_noted_t          [NOTED_STORES-1:0] noted_c6,
    output obl_data_t                              merged_c6
);

  // Noted stores are oldest first, so the youngest is applied last.
  always_comb begin
    for (int byte_index = 0; byte_index < GRANULE_BYTES; byte_index++) begin
      merged_c6[byte_index*8+:8] = l1_data_c6[byte_index*8+:8];
      if (sb_c6.mask[byte_index]) begin
        merged_c6[byte_index*8+:8] = sb_c6.data[byte_index*8+:8];
      end
      for (int store = 0; store < NOTED_STORES; store++) begin
        if (noted_c6[store].mask[byte_index]) begin
          merged_c6[byte_index*8+:8] = noted_c6[store].data[byte_index*8+:8];
        end
      end
    end
  end

endmodule
