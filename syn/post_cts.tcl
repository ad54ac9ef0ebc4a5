source [file join [file dirname [info script]] port_delays.tcl]

# PORT REFERENCE
# The port delays are measured again from the register clock pin that the
# tree reaches first at BC, so no register of the unit is clocked before the
# flops assumed outside its ports. The global route step repairs the hold
# paths that this uncovers, before the database is routed.
lassign [clock_arrival_range BC] earliest latest
lassign $earliest arrival reference_pin
apply_port_delays $reference_pin
puts [format "Port delays measured from %s, clock at %.1f ps at BC (latest register %.1f ps)" \
  [get_full_name $reference_pin] $arrival [lindex $latest 0]]
