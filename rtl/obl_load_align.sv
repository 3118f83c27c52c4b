// Load result alignment: byte select across one or two granules, extension and NaN-boxing

module obl_load_align
  import obl_pkg::*;
(
    input  obl_data_t                        raw_low_ld3,
    input  obl_data_t                        raw_high_ld3,
    input  logic      [GRANULE_OFFSET_W-1:0] byte_shift_ld3,
    input  obl_size_e                        size_ld3,
    input  logic                             is_unsigned_ld3,
    input  logic                             is_fp_ld3,
    output obl_data_t                        result_ld3
);

  assign result_ld3 = obl_load_extract(
      {raw_high_ld3, raw_low_ld3}, byte_shift_ld3, size_ld3, is_unsigned_ld3, is_fp_ld3
  );

endmodule
