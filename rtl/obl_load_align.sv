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

  obl_data_t shifted;
  logic      sign;
  logic      fill;

  always_comb begin
    shifted = XLEN'({raw_high_ld3, raw_low_ld3} >> {byte_shift_ld3, 3'b000});

    unique case (size_ld3)
      OBL_SIZE_B: sign = shifted[7];
      OBL_SIZE_H: sign = shifted[15];
      OBL_SIZE_W: sign = shifted[31];
      OBL_SIZE_D: sign = shifted[63];
    endcase

    // Narrow FP loads are NaN-boxed with ones
    fill = is_fp_ld3 || (!is_unsigned_ld3 && sign);

    unique case (size_ld3)
      OBL_SIZE_B: result_ld3 = {{56{fill}}, shifted[7:0]};
      OBL_SIZE_H: result_ld3 = {{48{fill}}, shifted[15:0]};
      OBL_SIZE_W: result_ld3 = {{32{fill}}, shifted[31:0]};
      OBL_SIZE_D: result_ld3 = shifted;
    endcase
  end

endmodule
