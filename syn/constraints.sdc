# Oberlin-LSU timing constraints, times in ps

set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# The neighbours launch and capture on clk_i through their own branch of the
# clock tree, so the port delays refer to a virtual clock with the same edges
# and a source latency that stands for that branch. Without it, every input
# that reaches a flop directly fails hold after clock tree synthesis by about
# the tree's insertion delay. The 150 ps is an estimate of our own tree's
# insertion delay at WC, and the same value as ideal latency on clk_i keeps
# the timing before the clock tree as it was without either.
set tree_latency 150
create_clock -name io_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks io_clk]
set_clock_latency $tree_latency [get_clocks clk_i]
set_clock_uncertainty 50 [get_clocks io_clk]

# Port delays
# Every port gets separate minimum and maximum delays so that setup and hold
# are both checked.
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock io_clk $data_inputs
set_input_delay -min $input_min -clock io_clk $data_inputs
set_output_delay -max $output_max -clock io_clk [all_outputs]
set_output_delay -min $output_min -clock io_clk [all_outputs]

# Reset
# At the top, rst_ni is asynchronous and reaches only the reset pins of the two
# flops in obl_reset_sync, which resynchronize its release to clk_i, so no path
# from the port needs timing. A unit laid out on its own gets the
# synchronizer's output on rst_ni, so there its recovery and removal checks
# stay, against the port delays above.
if { $::env(DESIGN_NAME) == "obl_top" } {
  set_false_path -from [get_ports rst_ni]
}
