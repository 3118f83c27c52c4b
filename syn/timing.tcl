# Post-synthesis setup timing at the slow corner
# Resets are not buffered before placement, so only register data pins and
# outputs are timed here.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

set endpoints [concat [all_registers -data_pins] [all_outputs]]
report_checks -corner WC -path_delay max -to $endpoints -format end -group_path_count 20
report_checks -corner WC -path_delay max -to $endpoints -fields {fanout cap slew}

set worst_path [lindex [find_timing_paths -corner WC -path_delay max -to $endpoints] 0]
set worst [get_property $worst_path slack]
puts "synth timing: worst setup slack at WC [format %.1f $worst] ps"
if { $worst < 0 } {
  puts "synth timing: FAILED, negative setup slack"
  exit 1
}
