# PORT DELAYS
# The logic outside a port takes up to 30% of the cycle. For hold, an input
# is assumed to come straight from a flop of a neighbouring unit, whose
# clock-to-output delay is about 34 ps at the fast corner. An output must
# stay stable for the receiving flop's hold time (under 10 ps).
#
# A kill lowers ld_rsp_valid_o in its own cycle, so the path from the kill
# inputs to that output crosses the core, the cache and the core again in one
# cycle. Each of the three gets a third of the period: the kill arrives a
# third into the cycle and the valid must leave a third before its end.
#
# The release of rst_ni comes from the integrator's synchronizer flop on the
# same tree, so it gets the budgets of a data input.
proc apply_port_delays { reference_pin } {
  set period [get_property [get_clocks clk] period]
  set port_budget [expr {0.30 * $period}]
  set kill_budget [expr {$period / 3.0}]
  set input_min 34
  set output_min -10

  set kill_inputs [get_ports -quiet {ld_kill_valid_i ld_kill_i*}]
  set kill_outputs [get_ports -quiet {ld_rsp_valid_o*}]
  set inputs [all_inputs -no_clocks]
  set outputs [all_outputs]

  unset_input_delay $inputs
  unset_output_delay $outputs

  foreach port $inputs {
    set budget [expr {$port in $kill_inputs ? $kill_budget : $port_budget}]
    set_input_delay -max $budget -clock clk -reference_pin $reference_pin $port
    set_input_delay -min $input_min -clock clk -reference_pin $reference_pin $port
  }
  foreach port $outputs {
    set budget [expr {$port in $kill_outputs ? $kill_budget : $port_budget}]
    set_output_delay -max $budget -clock clk -reference_pin $reference_pin $port
    set_output_delay -min $output_min -clock clk -reference_pin $reference_pin $port
  }
}

# REGISTER CLOCK ARRIVAL
# Returns the early and late arrival of the rising clock at a register clock
# pin in one corner. A pin that the rising edge does not reach is an error,
# because an inverted branch of the tree would make every figure wrong.
proc clock_arrival { pin corner } {
  sta::redirect_string_begin
  report_arrival -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  if { ![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late] } {
    error "no rising clock arrival at [get_full_name $pin] in $corner"
  }
  return [list $early $late]
}

# Earliest and latest register clock arrival in one corner, each as a list
# of arrival and pin. A tie goes to the first pin by name, so the choice is
# stable from run to run.
proc clock_arrival_range { corner } {
  set pins [lsort -command compare_pin_names [all_registers -edge_triggered -clock_pins]]
  if { [llength $pins] == 0 } {
    error "no register clock pins"
  }
  set earliest {}
  set latest {}
  foreach pin $pins {
    lassign [clock_arrival $pin $corner] early late
    if { $earliest == {} || $early < [lindex $earliest 0] } {
      set earliest [list $early $pin]
    }
    if { $latest == {} || $late > [lindex $latest 0] } {
      set latest [list $late $pin]
    }
  }
  return [list $earliest $latest]
}

proc compare_pin_names { first second } {
  return [string compare [get_full_name $first] [get_full_name $second]]
}
