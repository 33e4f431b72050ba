# Keep units as modules
#
# Every named instance below the build top stays a module of its own, so
# that the cell statistics count cells and flops per unit. Logic is not
# optimized across these module boundaries.
set top $::env(DESIGN_NAME)
foreach module [tee -q -s result.string select -list-mod *] {
  set mark [string first "\$" $module]
  if { $mark < 0 } { continue }
  set path [split [string range $module [expr { $mark + 1 }] end] .]
  if { [lindex $path 0] ne $top } { continue }
  if { [llength [lsearch -all -not -glob [lrange $path 1 end] u_*]] > 0 } { continue }
  puts "keep_units: keeping $module"
  rtlil::set_attr -mod -uint $module keep_hierarchy 1
}
