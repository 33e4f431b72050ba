# Frame buffer hold buffer removal

# Hold repair puts chains of delay cells on the paths from the gather ports
# to the macro addresses and enables of ngb_fbuf. Many of them are not needed
# for hold, and at the slow corner they cost up to 1 ns of setup slack on the
# same paths once they drive routed wires. This script runs after global
# route and timing repair, on global-route parasitics. It removes delay
# cells from each path with less than NGB_ECO_SETUP_TARGET ns of setup slack
# while the hold slack through them stays above NGB_ECO_HOLD_RESERVE ns, and
# routes the changed nets again in global route. The target is 2 ns because
# detailed route took up to 1.4 ns from the slack that global route
# estimated on these paths.

set hold_reserve [expr { [info exists ::env(NGB_ECO_HOLD_RESERVE)] ? $::env(NGB_ECO_HOLD_RESERVE) : 0.3 }]
set setup_target [expr { [info exists ::env(NGB_ECO_SETUP_TARGET)] ? $::env(NGB_ECO_SETUP_TARGET) : 2.0 }]
set block [ord::get_db_block]

# Time the placed design
puts "fbuf_eco: before"
report_worst_slack -max
report_worst_slack -min
report_tns

# List the delay cells of each failing setup path with their delay at the
# slow corner, before changing anything, since a removal invalidates the
# timing paths
set failing {}
foreach path_end [find_timing_paths -path_delay max -slack_max $setup_target \
    -group_path_count 2000 -endpoint_path_count 1] {
  set cells {}
  set previous_arrival 0.0
  foreach point [get_property $path_end points] {
    set arrival [get_property $point arrival]
    set pin_name [get_full_name [get_property $point pin]]
    set split [string last / $pin_name]
    set inst "NULL"
    if { $split >= 0 } {
      set inst [$block findInst [string range $pin_name 0 [expr { $split - 1 }]]]
    }
    if { $inst != "NULL" && [string range $pin_name [expr { $split + 1 }] end] == "X"
         && [string match sg13g2_dlygate* [[$inst getMaster] getName]] } {
      lappend cells [list [$inst getName] [expr { $arrival - $previous_arrival }]]
    }
    set previous_arrival $arrival
  }
  lappend failing [list [expr { $setup_target - [get_property $path_end slack] }] \
    [lsort -real -decreasing -index 1 $cells]]
}
puts "fbuf_eco: [llength $failing] setup paths under [format %.2f $setup_target] ns"
global_route -start_incremental

# Remove the slowest delay cells first, one at a time, so that the hold
# slack of the next one already counts the removals before it. A cell is
# taken out only if the hold slack through it, less its delay at the fast
# corner (under half its slow delay), stays above the reserve.
set removed 0
foreach path $failing {
  lassign $path need cells
  set gained 0.0
  foreach cell $cells {
    lassign $cell name delay
    if { $gained >= $need } {
      break
    }
    set inst [$block findInst $name]
    if { $inst == "NULL" } {
      set gained [expr { $gained + $delay }]
      continue
    }
    set hold_slack [get_property [get_pins $name/X] slack_min]
    if { $hold_slack - 0.5 * $delay < $hold_reserve } {
      continue
    }
    puts [format "fbuf_eco: remove %s, %.3f ns at the slow corner, hold slack %.3f ns" \
      $name $delay $hold_slack]
    remove_buffers [get_cells $name]
    incr removed
    set gained [expr { $gained + $delay }]
  }
}
puts "fbuf_eco: removed $removed delay cells"

# Route the changed nets
global_route -end_incremental -congestion_report_file $::env(REPORTS_DIR)/congestion_eco.rpt
estimate_parasitics -global_routing
puts "fbuf_eco: after"
report_worst_slack -max
report_worst_slack -min
report_tns

# Repair antennas with margin as every unit does
source [file join [file dirname [info script]] antenna.tcl]
