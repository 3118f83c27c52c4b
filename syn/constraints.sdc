# Oberlin-LSU timing constraints, times in ps

set clock_period 2500
set input_max 500
set input_min 50
set output_max 500
set output_min 50

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk_i]

# Port delays
# The neighbours launch and capture on clk_i through their own branch of the
# clock tree, which is as deep as ours and as fast at each corner. So every
# port delay refers to the clock arrival at one of our own register clock
# pins, which after clock tree synthesis carries our insertion delay at the
# corner being timed. A delay that referred to the bare clock port failed hold
# on every input that reaches a flop directly, and one that referred to a
# virtual clock with a fixed latency failed hold at BC on outputs driven
# straight from a flop. Every port gets separate minimum and maximum delays so
# that setup and hold are both checked.
set reference_pin [lindex [all_registers -clock_pins] 0]
set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_max -clock clk_i -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_min -clock clk_i -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_max -clock clk_i -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min -clock clk_i -reference_pin $reference_pin [all_outputs]

# Reset
# At the top, rst_ni is asynchronous and reaches only the reset pins of the two
# flops in obl_reset_sync, which resynchronize its release to clk_i, so no path
# from the port needs timing. A unit laid out on its own gets the
# synchronizer's output on rst_ni, so there its recovery and removal checks
# stay, against the port delays above.
if { $::env(DESIGN_NAME) == "obl_top" } {
  set_false_path -from [get_ports rst_ni]
}
