# CLOCK
# ASAP7 times are in picoseconds.
set clock_period 2604

create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
# Port delays are measured from the clock at one of the unit's own registers,
# because the flop on the far side of a port hangs from the same clock tree
# in the block. Measured from the ideal edge, every input of a unit with a
# deep tree fails hold by that tree's insertion delay, about 400 ps at WC in
# gl_tag_arr and gl_data_arr. Before clock tree synthesis every register sees
# the ideal edge, so the first by name is taken and synthesis timing does not
# change. syn/post_cts.tcl measures the delays again from the register that
# the built tree reaches first at BC.
source [file join [file dirname $::env(SDC_FILE)] port_delays.tcl]

set clock_pins [lmap pin [all_registers -edge_triggered -clock_pins] {get_full_name $pin}]
apply_port_delays [get_pins [lindex [lsort $clock_pins] 0]]

# Load in femtofarads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# RESET
# rst_ni is a false path until placement has buffered it, because its single
# driver into every flop would hide the data paths. syn/pre_cts.tcl lifts the
# exception for the rest of the flow, and syn/pnr_report.tcl times recovery
# and removal.
set_false_path -from [get_ports rst_ni]
