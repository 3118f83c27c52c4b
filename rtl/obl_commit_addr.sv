// Commit C2: address regeneration, alignment and granule split of one lane

module obl_commit_addr
  import obl_pkg::*;
(
    input  obl_data_t                             base,
    input  obl_imm_t                              imm,
    input  obl_size_e                             size,
    input  logic                                  atomic,
    output obl_vaddr_t                            vaddr,
    output obl_vaddr_t                            vaddr_high,
    output logic           [GRANULE_OFFSET_W-1:0] offset,
    output obl_byte_mask_t                        mask,
    output obl_byte_mask_t                        mask_high,
    output logic                                  crosses,
    output logic                                  misaligned
);

  obl_vaddr_t        imm_ext;
  logic       [ 3:0] bytes;
  logic       [ 3:0] end_byte;
  logic       [ 7:0] size_mask;
  logic       [15:0] wide_mask;

  assign imm_ext = {{(VA_W - IMM_W) {imm[IMM_W-1]}}, imm};

  // The high granule gets its own adder beside the main one, so its page
  // number is ready for the C3 lookup without an increment after the add.
  assign vaddr = base + imm_ext;
  assign vaddr_high = base + imm_ext + VA_W'(GRANULE_BYTES);

  assign offset = vaddr[GRANULE_OFFSET_W-1:0];
  assign bytes = obl_size_bytes(size);
  assign end_byte = {1'b0, offset} + bytes;
  assign size_mask = 8'((9'd1 << bytes) - 9'd1);
  assign wide_mask = {8'h00, size_mask} << offset;
  assign mask = wide_mask[7:0];
  assign mask_high = wide_mask[15:8];
  assign crosses = end_byte > 4'(GRANULE_BYTES);

  // Plain accesses that leave the granule are split. LR, SC and AMO must be
  // naturally aligned.
  assign misaligned = atomic && |(offset & 3'(bytes - 4'd1));

endmodule
