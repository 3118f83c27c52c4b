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

# Units a path passes through, in order. A unit is an instance of the top
# level, with its own instance below it where there is one (u_svw/u_sweep).
# Glue cells of the top level count as "top", and ports are left out.
proc pin_unit { pin } {
  set names [split [get_full_name $pin] "/"]
  set unit [lindex $names 0]
  if { [llength $names] < 2 || ![string match "u_*" $unit] } {
    return "top"
  }
  if { [llength $names] > 2 && [string match "u_*" [lindex $names 1]] } {
    append unit "/" [lindex $names 1]
  }
  return $unit
}

proc path_units { path_end } {
  set units {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] } {
      continue
    }
    set unit [pin_unit $pin]
    if { $unit != [lindex $units end] } {
      lappend units $unit
    }
  }
  return [join $units " > "]
}

# One line for each of the worst endpoints
set worst_paths [find_timing_paths -corner WC -path_delay max -to $endpoints \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
foreach path $worst_paths {
  puts [format "synth paths: slack %.1f ps, depth %d, from %s to %s, through %s" \
    [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [path_units $path]]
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

# Worst path of each chain of units among the endpoints with less than 15%
# of the cycle to spare. Only the worst path into each endpoint is seen, so a
# crossing that always ends on a register with a worse internal path is missed.
set crossing_margin 375.0
set crossing_worst [dict create]
foreach path [find_timing_paths -corner WC -path_delay max -to $endpoints \
  -group_path_count 20000 -endpoint_path_count 1 -slack_max $crossing_margin -sort_by_slack] {
  set units [path_units $path]
  if { [string match "* > *" $units] && ![dict exists $crossing_worst $units] } {
    dict set crossing_worst $units $path
  }
}
dict for {units path} $crossing_worst {
  puts [format "synth crossings: %s worst slack %.1f ps, depth %d, from %s to %s" \
    $units [get_property $path slack] [path_depth $path] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
puts "synth crossings: [dict size $crossing_worst] chains of units under $crossing_margin ps"

puts "synth timing: $failing endpoints with negative setup slack at WC"

# Register and output endpoints are captured by different clocks, so the
# paths are sorted across both groups before the worst is taken.
set worst_path [lindex [find_timing_paths -corner WC -path_delay max -to $endpoints \
  -sort_by_slack] 0]
set worst [get_property $worst_path slack]
puts "synth timing: worst setup slack at WC [format %.1f $worst] ps"
if { $worst < 0 || $failing > 0 } {
  puts "synth timing: FAILED, negative setup slack"
  exit 1
}
