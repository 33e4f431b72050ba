# Frame buffer hold buffer removal

# Hold repair puts chains of delay cells on the paths from the gather ports
# to the macro addresses and enables of ngb_fbuf. Many of them are not needed
# for hold, and at the slow corner they cost up to 1 ns of setup slack on the
# same paths once they drive routed wires. This script runs after global
# route and timing repair, on global-route parasitics. It removes delay
# cells from each path with less than NGB_ECO_SETUP_TARGET ns of setup slack
# while the hold slack through them stays above NGB_ECO_HOLD_RESERVE ns, and
# routes the changed nets again in global route.

set hold_reserve [expr { [info exists ::env(NGB_ECO_HOLD_RESERVE)] ? $::env(NGB_ECO_HOLD_RESERVE) : 0.9 }]
set setup_target [expr { [info exists ::env(NGB_ECO_SETUP_TARGET)] ? $::env(NGB_ECO_SETUP_TARGET) : 1.0 }]
set block [ord::get_db_block]

# Time the placed design
puts "fbuf_eco: before"
report_worst_slack -max
report_worst_slack -min
report_tns

# List the delay cells of each failing setup path before changing anything,
# since a removal invalidates the timing paths
set failing {}
foreach path_end [find_timing_paths -path_delay max -slack_max $setup_target \
    -group_path_count 1000 -endpoint_path_count 1] {
  set cells {}
  foreach point [get_property $path_end points] {
    set pin_name [get_full_name [get_property $point pin]]
    set split [string last / $pin_name]
    if { $split < 0 } {
      continue
    }
    set inst [$block findInst [string range $pin_name 0 [expr { $split - 1 }]]]
    if { $inst == "NULL" || [string range $pin_name [expr { $split + 1 }] end] != "X" } {
      continue
    }
    if { [string match sg13g2_dlygate* [[$inst getMaster] getName]] } {
      lappend cells [$inst getName]
    }
  }
  lappend failing [list [expr { $setup_target - [get_property $path_end slack] }] $cells]
}
puts "fbuf_eco: [llength $failing] setup paths under [format %.2f $setup_target] ns"
global_route -start_incremental

# Remove delay cells one at a time, so that the hold slack of the next one
# already counts the removals before it
set removed 0
foreach path $failing {
  lassign $path need cells
  set gained 0.0
  foreach name $cells {
    if { $gained >= $need } {
      break
    }
    set inst [$block findInst $name]
    if { $inst == "NULL" } {
      set gained [expr { $gained + 0.6 }]
      continue
    }
    set hold_slack [get_property [get_pins $name/X] slack_min]
    if { $hold_slack < $hold_reserve } {
      continue
    }
    puts [format "fbuf_eco: remove %s, hold slack %.3f ns" $name $hold_slack]
    remove_buffers [get_cells $name]
    incr removed
    set gained [expr { $gained + 0.6 }]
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
