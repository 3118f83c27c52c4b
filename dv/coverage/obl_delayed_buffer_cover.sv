// Cover points of the delayed-load buffer

module obl_delayed_buffer_cover
  import obl_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [DLB_ENTRIES-1:0] valid_q,
    input logic [ LOAD_PIPES-1:0] lane_dlb_park_ld2,
    input logic [ LOAD_PIPES-1:0] dlb_lane_grant_ld2,
    input logic [ LOAD_PIPES-1:0] dlb_lane_push_out_ld2
);

  c_dlb_full: cover property (@(posedge clk_i) disable iff (!rst_ni) &valid_q);
  c_dlb_push_out: cover property (@(posedge clk_i) disable iff (!rst_ni) |dlb_lane_push_out_ld2);
  c_dlb_park_refused: cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(lane_dlb_park_ld2 & ~dlb_lane_grant_ld2));

endmodule

bind obl_delayed_buffer obl_delayed_buffer_cover u_delayed_buffer_cover (.*);
