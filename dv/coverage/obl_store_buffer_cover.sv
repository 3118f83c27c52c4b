// Cover points of the store buffer

module obl_store_buffer_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic sb_csr_full,
    input logic merge0,
    input logic merge1_youngest,
    input logic merge1_new,
    input logic drain1_fire
);

  c_sb_full: cover property (@(posedge clk_i) disable iff (!rst_ni) sb_csr_full);
  c_sb_coalesce_youngest: cover property (@(posedge clk_i) disable iff (!rst_ni)
      merge0 || merge1_youngest);
  c_sb_coalesce_pair: cover property (@(posedge clk_i) disable iff (!rst_ni) merge1_new);
  c_sb_two_entry_drain: cover property (@(posedge clk_i) disable iff (!rst_ni) drain1_fire);

endmodule

bind obl_store_buffer obl_store_buffer_cover u_store_buffer_cover (.*);
