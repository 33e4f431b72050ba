# Frame buffer macro placement
#
# Places the 16 bank macros of ngb_fbuf in four columns and two pairs of
# rows. Each pair faces its pins, which lie on the bottom edge of a macro,
# into one channel of about 300 um for the standard cells. Coordinates sit
# on the site and row grid of the default floorplan of this unit.

set column_x {60.0 879.84 1700.16 2520.0}
set row_y {60.48 695.52 1130.22 1769.04}
set row_orientation {MX R0 MX R0}

set banks {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match RM_IHPSG13_* [[$inst getMaster] getName]] } {
    lappend banks [$inst getName]
  }
}
if { [llength $banks] != 16 } {
  error "fbuf_macros: expected 16 bank macros, found [llength $banks]"
}

# Place banks row by row
set index 0
foreach name [lsort -dictionary $banks] {
  set row [expr { $index / 4 }]
  set column [expr { $index % 4 }]
  place_macro -macro_name $name \
    -location [list [lindex $column_x $column] [lindex $row_y $row]] \
    -orientation [lindex $row_orientation $row]
  [[ord::get_db_block] findInst $name] setPlacementStatus FIRM
  incr index
}
puts "fbuf_macros: placed $index bank macros"
