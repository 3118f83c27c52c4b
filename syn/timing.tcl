# Post-synthesis setup timing at the slow corner, and the reset release
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Setup is timed on register data pins and outputs first, with the recovery
# and removal checks off. The reset release is timed at the end, once its net
# has been made ideal.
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

# Reset release
# Before placement the reset net is a single net from the synchronizer (or
# from the rst_ni port of a unit) to every reset pin, tens of thousands of
# pins in the full design. Its driver would take tens of nanoseconds, which the
# buffer tree built in layout removes. So the net is taken as ideal: its load
# is set to zero, which leaves the driver's own delay and no fanout or wire
# delay. OpenSTA accepts set_ideal_network but ignores it. The ideal net makes
# recovery optimistic by the delay of the future tree and removal pessimistic
# by the same amount.
# At the top the synchronizer's own flops take the raw rst_ni, which the
# constraints leave untimed, so their pins are not counted.
set raw_reset ""
if { $::env(DESIGN_NAME) == "obl_top" } {
  set raw_reset [get_full_name [get_nets rst_ni]]
}
set reset_pins {}
set reset_nets [dict create]
foreach pin [all_registers -async_pins] {
  if { [sta::pin_sim_logic_value $pin] == "0" || [sta::pin_sim_logic_value $pin] == "1" } {
    continue
  }
  set net [get_nets -of_objects $pin]
  if { [get_full_name $net] == $raw_reset } {
    continue
  }
  lappend reset_pins $pin
  dict set reset_nets [get_full_name $net] $net
}
dict for {name net} $reset_nets {
  set_load -subtract_pin_load 0 $net
}
set sta_recovery_removal_checks_enabled 1
puts [format "synth reset: %d reset pins on %d ideal nets (%s)" [llength $reset_pins] \
  [dict size $reset_nets] [join [dict keys $reset_nets] ", "]]

# Worst slack of one check over every reset pin, or "none" without a path
proc reset_check { check corner path_delay pin_count } {
  set paths [find_timing_paths -corner $corner -path_delay $path_delay -path_group asynchronous \
    -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
  if { [llength $paths] == 0 } {
    puts "synth reset: $check at $corner no paths over $pin_count reset pins"
    return none
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  puts [format "synth reset: %s at %s worst slack %.1f ps, %d endpoints of %d reset pins, from %s to %s" \
    $check $corner $slack [llength $paths] $pin_count \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  if { [llength $paths] < $pin_count } {
    puts "synth reset: $check at $corner leaves [expr { $pin_count - [llength $paths] }] reset pins untimed"
    return none
  }
  return $slack
}

set reset_failed 0
set recovery [reset_check recovery WC max [llength $reset_pins]]
set removal_wc [reset_check removal WC min [llength $reset_pins]]
set removal_bc [reset_check removal BC min [llength $reset_pins]]
report_checks -corner WC -path_delay max -path_group asynchronous -fields {fanout cap slew}
report_checks -corner BC -path_delay min -path_group asynchronous -fields {fanout cap slew}
if { [llength $reset_pins] == 0 || $recovery == "none" || $recovery < 0 } {
  set reset_failed 1
}

# Removal is a hold check, and with the ideal net it misses the delay of the
# buffer tree that layout builds, which only helps it. At a unit the rst_ni
# port has the 50 ps minimum delay and the clock the 50 ps uncertainty, so
# every reset pin shows minus the flop's removal time. In the stitched design
# the synchronizer's own clock-to-output delay at BC is shorter than the
# removal time plus the uncertainty. So removal is reported here but not
# gated, like data hold, and each unit's layout times it through its own tree
# against the 50 ps minimum arrival of rst_ni.
puts "synth reset: removal not gated before placement"

if { $worst < 0 || $failing > 0 } {
  puts "synth timing: FAILED, negative setup slack"
  exit 1
}
if { $reset_failed } {
  puts "synth timing: FAILED, reset recovery not timed or negative"
  exit 1
}
puts "synth timing: reset recovery passed"
