// Cover points of the three wrap sweeps

module obl_svw_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic ssbf_sweep_active,
    input logic ssbf_sweep_behind,
    input logic log_sweep_active,
    input logic log_sweep_behind,
    input logic stamp_sweep_active,
    input logic stamp_sweep_behind
);

  c_ssbf_sweep_active: cover property (@(posedge clk_i) disable iff (!rst_ni) ssbf_sweep_active);
  c_ssbf_sweep_behind: cover property (@(posedge clk_i) disable iff (!rst_ni) ssbf_sweep_behind);
  c_log_sweep_active: cover property (@(posedge clk_i) disable iff (!rst_ni) log_sweep_active);
  c_log_sweep_behind: cover property (@(posedge clk_i) disable iff (!rst_ni) log_sweep_behind);
  c_stamp_sweep_active: cover property (@(posedge clk_i) disable iff (!rst_ni) stamp_sweep_active);
  c_stamp_sweep_behind: cover property (@(posedge clk_i) disable iff (!rst_ni) stamp_sweep_behind);

endmodule

bind obl_svw obl_svw_cover u_svw_cover (.*);
