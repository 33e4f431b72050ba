# Frame buffer macro pin diodes

# Put an antenna diode beside every SRAM macro input pin of ngb_fbuf whose
# net spans more than NGB_DIODE_SPAN um, before global route. A macro input
# has a gate area of 0.2 um2, so with the limit ratio of 200 a net may carry
# only about 40 um2 of metal to it, and the bank write nets run along the
# whole 6.57 mm channel. With a diode of 2 um2 on the net the limit ratio
# rises from 200 to about 40,000. Detailed route still left 391 faults in the
# first run with these diodes, against 423 before, most of them on long nets
# between cells, so the flow's repair after detailed route still runs.

set span_limit [expr { [info exists ::env(NGB_DIODE_SPAN)] ? $::env(NGB_DIODE_SPAN) : 100 }]
set diode_master_name sg13g2_antennanp

set block [ord::get_db_block]
set db [ord::get_db]
set dbu [$block getDbUnitsPerMicron]
set diode_master [$db findMaster $diode_master_name]
if { $diode_master == "NULL" } {
  error "fbuf_diodes: no master $diode_master_name"
}

# Find the rows of the channel
set core [$block getCoreArea]
set channel_bottom [$core yMin]
set channel_top [$core yMax]
set macros {}
foreach inst [$block getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    lappend macros $inst
    set box [$inst getBBox]
    if { [$box yMin] < ([$core yMin] + [$core yMax]) / 2 } {
      set channel_bottom [expr { max($channel_bottom, [$box yMax]) }]
    } else {
      set channel_top [expr { min($channel_top, [$box yMin]) }]
    }
  }
}
if { [llength $macros] != 16 } {
  error "fbuf_diodes: expected 16 bank macros, found [llength $macros]"
}
set row_low {}
set row_high {}
foreach row [$block getRows] {
  set y [lindex [$row getOrigin] 1]
  set height [[$row getSite] getHeight]
  if { $y >= $channel_bottom && ($row_low == "" || $y < [lindex $row_low 0]) } {
    set row_low [list $y [$row getOrient]]
  }
  if { $y + $height <= $channel_top && ($row_high == "" || $y > [lindex $row_high 0]) } {
    set row_high [list $y [$row getOrient]]
  }
}
if { $row_low == "" || $row_high == "" } {
  error "fbuf_diodes: no standard-cell row in the channel"
}
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

# Measure the span of a net over its pins
proc net_span { net } {
  set boxes {}
  foreach iterm [$net getITerms] {
    lappend boxes [$iterm getBBox]
  }
  foreach bterm [$net getBTerms] {
    foreach pin [$bterm getBPins] {
      lappend boxes [$pin getBBox]
    }
  }
  if { $boxes == "" } {
    return 0
  }
  set xs {}
  set ys {}
  foreach box $boxes {
    lappend xs [expr { ([$box xMin] + [$box xMax]) / 2 }]
    lappend ys [expr { ([$box yMin] + [$box yMax]) / 2 }]
  }
  set xs [lsort -integer $xs]
  set ys [lsort -integer $ys]
  return [expr { ([lindex $xs end] - [lindex $xs 0]) + ([lindex $ys end] - [lindex $ys 0]) }]
}

# Place one diode at the channel edge beside each long macro input pin
set added 0
set skipped 0
foreach macro $macros {
  foreach iterm [$macro getITerms] {
    set net [$iterm getNet]
    if { $net == "NULL" || [$net isSpecial] } {
      continue
    }
    if { [[$iterm getMTerm] getIoType] != "INPUT" || [$net getSigType] != "SIGNAL" } {
      continue
    }
    if { [net_span $net] <= $span_limit * $dbu } {
      incr skipped
      continue
    }
    set box [$iterm getBBox]
    set pin_x [expr { ([$box xMin] + [$box xMax]) / 2 }]
    set pin_y [expr { ([$box yMin] + [$box yMax]) / 2 }]
    if { abs($pin_y - $channel_bottom) < abs($pin_y - $channel_top) } {
      lassign $row_low row_y row_orient
    } else {
      lassign $row_high row_y row_orient
    }
    set diode_x [expr { ($pin_x / $site_width) * $site_width }]
    set diode [odb::dbInst_create $block $diode_master "fbuf_diode_$added"]
    $diode setOrient $row_orient
    $diode setLocation $diode_x $row_y
    $diode setPlacementStatus PLACED
    [$diode findITerm A] connect $net
    incr added
  }
}
global_connect
puts "fbuf_diodes: $added diodes on macro inputs over [format %.0f $span_limit] um, $skipped shorter nets left"

# Legalize the diodes and the cells they displaced
detailed_placement
check_placement -verbose
