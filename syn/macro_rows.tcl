# Macro placement in rows
#
# Places the SRAM macros of a unit in rows from the bottom left of the core,
# mirrored so that the pins on their bottom edge face up into the core.
# A macro that does not fit in the row starts a new row above it.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / double($dbu) }]
set core_bottom [expr { [$core yMin] / double($dbu) }]
set core_right [expr { [$core xMax] / double($dbu) }]

set margin 20.0
set column_gap 60.0
set row_gap 100.0

set macros {}
foreach inst [$block getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    lappend macros [$inst getName]
  }
}

# Fill rows left to right
set x [expr { $core_left + $margin }]
set y [expr { $core_bottom + $margin }]
set row_height 0.0
foreach name [lsort -dictionary $macros] {
  set inst [$block findInst $name]
  set master [$inst getMaster]
  set width [expr { [$master getWidth] / double($dbu) }]
  set height [expr { [$master getHeight] / double($dbu) }]
  if { $x + $width + $margin > $core_right && $x > $core_left + $margin } {
    set x [expr { $core_left + $margin }]
    set y [expr { $y + $row_height + $row_gap }]
    set row_height 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation MX
  $inst setPlacementStatus FIRM
  set x [expr { $x + $width + $column_gap }]
  set row_height [expr { max($row_height, $height) }]
}
puts "macro_rows: placed [llength $macros] macros"
