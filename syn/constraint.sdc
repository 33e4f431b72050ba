# Ningbo-GFB timing constraints

# The same file constrains both builds and every unit that is laid out alone.
# Port delays are fractions of the period, listed in syn/README.rst.

set clk_period 15.625
set clk_port_name i_clk

set input_delay_max_fraction 0.30
set input_delay_min_fraction 0.05
set output_delay_max_fraction 0.30
set output_delay_min_fraction 0.02

# Create the core clock
set clk_port [get_ports $clk_port_name]
create_clock -name core_clock -period $clk_period $clk_port

# Model the driver and the load of every port
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [delete_from_list [all_inputs] $clk_port]
set_load 0.02 [all_outputs]

# Delay every data input and output
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max [expr { $input_delay_max_fraction * $clk_period }] -clock core_clock $data_inputs
set_input_delay -min [expr { $input_delay_min_fraction * $clk_period }] -clock core_clock $data_inputs
set_output_delay -max [expr { $output_delay_max_fraction * $clk_period }] -clock core_clock [all_outputs]
set_output_delay -min [expr { -$output_delay_min_fraction * $clk_period }] -clock core_clock [all_outputs]

# Exception 1: the Q-channel request is asynchronous to i_clk and enters
# through the two-flop synchronizer ngb_sync, so its path to the first flop
# is not a timing path.
set qreq_ports [get_ports -quiet i_qreqn]
if { [llength $qreq_ports] > 0 } {
  set_false_path -from $qreq_ports
}

# Exception 2: before placement the synchronous reset i_rst_n drives every
# flop through one unbuffered net, so its slack says nothing until the flow
# buffers it. make synth sets NGB_RESET_UNTIMED=1 for that reason. Layout
# leaves it unset and times i_rst_n like any other input.
if { [info exists ::env(NGB_RESET_UNTIMED)] && $::env(NGB_RESET_UNTIMED) eq "1" } {
  set reset_ports [get_ports -quiet i_rst_n]
  if { [llength $reset_ports] > 0 } {
    set_false_path -from $reset_ports
  }
}
