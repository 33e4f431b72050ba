# Flow synthesis with pin loads only

yosys -import

# Drop the wire-load option from the flow's ABC script
# The flow's script buffers and sizes the mapped logic with -c, which times
# every net with a wire-load model of the Liberty file. ABC picks that model
# from the area of the module it maps, and for a large unit it adds 44 fF to a
# net of one load, so a buffer follows nearly every gate. Without -c, ABC
# buffers and sizes for the pin loads only, and layout buffers again from the
# placement.
set flow_abc_script [expr { $::env(ABC_AREA) ? "abc_area.script" : "abc_speed.script" }]
set flow_abc_path $::env(SCRIPTS_DIR)/$flow_abc_script
set ngb_abc_path $::env(OBJECTS_DIR)/abc_pin_loads.script
set wire_load_commands 0
set script_lines {}
set script_file [open $flow_abc_path r]
foreach line [split [string trimright [read $script_file] "\n"] "\n"] {
  set words [split [string trim $line]]
  if { [lsearch -exact {stime buffer upsize dnsize} [lindex $words 0]] >= 0 &&
       [lsearch -exact $words -c] >= 0 } {
    set words [lsearch -all -inline -not -exact $words -c]
    set line [join $words]
    incr wire_load_commands
  }
  lappend script_lines $line
}
close $script_file
if { $wire_load_commands == 0 } {
  error "ngb synth: no wire-load option found in $flow_abc_path"
}
file mkdir $::env(OBJECTS_DIR)
set script_file [open $ngb_abc_path w]
puts $script_file [join $script_lines "\n"]
close $script_file
puts "ngb synth: $flow_abc_script without wire loads in $wire_load_commands commands,\
  written to $ngb_abc_path"

# Give the flow's abc call that script
rename abc flow_abc
proc abc { args } {
  set index [lsearch -exact $args -script]
  if { $index < 0 } {
    error "ngb synth: abc called without -script"
  }
  lset args [expr { $index + 1 }] $::ngb_abc_path
  puts "ngb synth: abc with $::ngb_abc_path"
  flow_abc {*}$args
}

# Run the flow's synthesis
source $::env(SCRIPTS_DIR)/synth.tcl
