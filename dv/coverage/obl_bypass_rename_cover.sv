// Cover points of bypass rename

module obl_bypass_rename_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic core_lsu_rename_valid_rn0,
    input logic srq_room
);

  c_srq_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      core_lsu_rename_valid_rn0 && !srq_room);

endmodule

bind obl_bypass_rename obl_bypass_rename_cover u_bypass_rename_cover (.*);
