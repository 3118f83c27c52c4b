// Commit C2: address regeneration and alignment of one lane

module obl_commit_addr
  import obl_pkg::*;
(
    input  obl_data_t                             base,
    input  obl_imm_t                              imm,
    input  obl_size_e                             size,
    input  logic                                  atomic,
    output obl_vaddr_t                            vaddr,
    output logic           [GRANULE_OFFSET_W-1:0] offset,
    output obl_byte_mask_t                        mask,
    output logic                                  misaligned
);

  logic [3:0] bytes;
  logic [3:0] end_byte;
  logic [7:0] size_mask;

  assign vaddr = base + {{(VA_W - IMM_W) {imm[IMM_W-1]}}, imm};
  assign offset = vaddr[GRANULE_OFFSET_W-1:0];
  assign bytes = obl_size_bytes(size);
  assign end_byte = {1'b0, offset} + bytes;
  assign size_mask = 8'((9'd1 << bytes) - 9'd1);
  assign mask = size_mask << offset;

  // Plain accesses only fail when they leave the granule. LR, SC and AMO
  // must be naturally aligned.
  assign misaligned = atomic ? |(offset & 3'(bytes - 4'd1)) : end_byte > 4'(GRANULE_BYTES);

endmodule
