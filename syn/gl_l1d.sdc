# CLOCK
# ASAP7 times are in picoseconds.
set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk_i]

# PORTS
set reset_port [get_ports rst_ni]
set kill_ports [get_ports -quiet {ld_kill_valid_i ld_kill_i*}]
set kill_output [get_ports -quiet {ld_rsp_valid_o*}]
set data_inputs [all_inputs -no_clocks]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
foreach port $kill_ports {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $port]
}
set data_outputs [all_outputs]
foreach port $kill_output {
  set data_outputs [lsearch -inline -all -not -exact $data_outputs $port]
}

# The logic outside a port takes up to 30% of the cycle. For hold, an input
# is assumed to come straight from a flop of a neighbouring unit on the same
# clock tree. Its clock arrives no earlier than the earliest flop of a unit's
# own tree at the fast corner (66 ps in the layout of gl_amo), and its
# clock-to-output delay adds about 34 ps. An output must stay stable for the
# receiving flop's hold time (under 10 ps).
set port_max_delay [expr {0.30 * $clock_period}]
set input_min_delay 100
set output_min_delay -10

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk $data_outputs
set_output_delay -min $output_min_delay -clock clk $data_outputs

# KILL TO LOAD RESPONSE
# A kill lowers ld_rsp_valid_o in its own cycle, so the path from the kill
# inputs to that output crosses the core, the cache and the core again in one
# cycle. Each of the three gets a third of the period: the kill arrives a
# third into the cycle and the valid must leave a third before its end.
set kill_budget [expr {$clock_period / 3.0}]

if { [llength $kill_ports] > 0 } {
  set_input_delay -max $kill_budget -clock clk $kill_ports
  set_input_delay -min $input_min_delay -clock clk $kill_ports
}
if { [llength $kill_output] > 0 } {
  set_output_delay -max $kill_budget -clock clk $kill_output
  set_output_delay -min $output_min_delay -clock clk $kill_output
}

# Load in femtofarads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $kill_ports]
set_load 4 [all_outputs]

# RESET
# The reset is not timed because it has no buffer tree before placement, and
# its single driver into every flop would hide the data paths. Its recovery
# and removal checks have to be timed once the tree is built.
set_input_delay -max $port_max_delay -clock clk $reset_port
set_input_delay -min $input_min_delay -clock clk $reset_port
set_false_path -from $reset_port
