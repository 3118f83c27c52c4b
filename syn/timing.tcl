# Post-synthesis setup timing at the slow corner
# Resets are not buffered before placement, so only register data pins and
# outputs are timed here.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# The asynchronous set and reset pins have recovery checks, which an unbuffered
# reset net fails by tens of nanoseconds, so those checks are left out.
set sta_recovery_removal_checks_enabled 0
set endpoints [concat [all_registers -data_pins] [all_outputs]]

# Cell count and area of the linked netlist, which also covers a netlist
# stitched from units that were synthesized on their own
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set flops 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cells
  if { [$master isSequential] } {
    incr flops
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
puts [format "synth netlist: cells %d, flops %d, area %.1f um2" $cells $flops $area]
report_checks -corner WC -path_delay max -to $endpoints -format end -group_path_count 20
report_checks -corner WC -path_delay max -to $endpoints -fields {fanout cap slew}

# Gates from launch to capture, not counting the launching flop
proc path_depth { path_end } {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  if { ![get_property [get_property $path_end startpoint] is_port] } {
    incr depth -1
  }
  return $depth
}

# One line for each of the worst endpoints
set worst_paths [find_timing_paths -corner WC -path_delay max -to $endpoints \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path $worst_paths {
  puts [format "synth paths: slack %.1f ps, depth %d, from %s to %s" \
    [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# Worst endpoint in each instance of the top level, and the failing endpoints.
# Instance names keep their hierarchy with a slash or, once flattened, a dot.
# A register family is its name without bit indices and the mapping suffix.
set instance_worst [dict create]
set family_worst [dict create]
set failing 0
foreach path [find_timing_paths -corner WC -path_delay max -to $endpoints \
  -group_path_count 200000 -endpoint_path_count 1 -sort_by_slack] {
  set slack [get_property $path slack]
  if { $slack < 0 } {
    incr failing
  }
  set endpoint [get_full_name [get_property $path endpoint]]
  set instance [lindex [split $endpoint "/."] 0]
  if { [string match "u_*" $instance] && ![dict exists $instance_worst $instance] } {
    dict set instance_worst $instance $path
  }
  regsub -all {\[[0-9]+\]} [lindex [split $endpoint "$"] 0] "" family
  if { ![dict exists $family_worst $family] && [dict size $family_worst] < 30 } {
    dict set family_worst $family $path
  }
}
dict for {family path} $family_worst {
  puts [format "synth families: %s worst slack %.1f ps, depth %d, from %s" \
    $family [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]]]
}
dict for {instance path} $instance_worst {
  puts [format "synth instances: %s worst slack %.1f ps, depth %d, from %s to %s" \
    $instance [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
puts "synth timing: $failing endpoints with negative setup slack at WC"

set worst_path [lindex [find_timing_paths -corner WC -path_delay max -to $endpoints] 0]
set worst [get_property $worst_path slack]
puts "synth timing: worst setup slack at WC [format %.1f $worst] ps"
if { $worst < 0 } {
  puts "synth timing: FAILED, negative setup slack"
  exit 1
}
