# Clock and port constraints for 64 MHz
#
# Set NGB_SDC_UNIT=1 to constrain the clock only, for one unit as top.
# Set NGB_SDC_TIME_RESET=1 to time paths from i_rst_n as well.

set clk_period 15.625
set clk_port_name i_clk
set io_delay_fraction 0.3

# Create the core clock
set clk_port [get_ports $clk_port_name]
create_clock -name core_clock -period $clk_period $clk_port

# Constrain ports at 30 percent of the period
set unit_mode [expr {[info exists ::env(NGB_SDC_UNIT)] && $::env(NGB_SDC_UNIT) eq "1"}]
if { !$unit_mode } {
  set io_delay [expr { $io_delay_fraction * $clk_period }]
  set data_inputs [delete_from_list [all_inputs] $clk_port]
  set_input_delay $io_delay -clock core_clock $data_inputs
  set_output_delay $io_delay -clock core_clock [all_outputs]
}

# Leave the synchronous reset untimed until the flow buffers it
set time_reset [expr {[info exists ::env(NGB_SDC_TIME_RESET)] && $::env(NGB_SDC_TIME_RESET) eq "1"}]
set reset_ports [get_ports -quiet i_rst_n]
if { !$time_reset && [llength $reset_ports] > 0 } {
  set_false_path -from $reset_ports
}
