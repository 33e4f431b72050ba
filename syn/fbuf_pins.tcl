# Frame buffer pin regions
#
# Keeps the pins of ngb_fbuf on the left and right edges beside the channel
# that syn/fbuf_macros.tcl leaves between the two macro rows. Pins anywhere
# else would have to cross a macro row, which blocks the vertical layers.
# Inputs and tile lanes 0 to 7 go left, the other outputs right. The supply
# terminals are left out, since they are not signal pins.
#
# The gather ready is decoded from the gather samples in the same cycle, so
# its pin goes left beside them. On the right edge its path crossed the die
# twice and missed 64 MHz by 0.52 ns after clock tree synthesis.

set channel_region 380-806
set lane_bits 64
set lanes_left 8

set left_pins {}
set right_pins {}
foreach term [[ord::get_db_block] getBTerms] {
  set name [$term getName]
  if { [[$term getNet] isSpecial] } {
    continue
  } elseif { [regexp {^o_tile_data\[(\d+)\]$} $name -> bit] } {
    if { $bit / $lane_bits < $lanes_left } {
      lappend left_pins $name
    } else {
      lappend right_pins $name
    }
  } elseif { [$term getIoType] == "INPUT" || $name == "o_gather_ready" } {
    lappend left_pins $name
  } else {
    lappend right_pins $name
  }
}
puts "fbuf_pins: [llength $left_pins] pins left, [llength $right_pins] pins right"

set_io_pin_constraint -pin_names $left_pins -region left:$channel_region
set_io_pin_constraint -pin_names $right_pins -region right:$channel_region
