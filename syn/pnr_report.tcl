source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# PARASITICS
# The flow's final step extracts the routed wires with the platform's RCX
# rules. Without its SPEF the report stops, so that no figure comes from
# estimated wires.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef

set block [ord::get_db_block]

# CELLS
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] == "CORE_WELLTAP" } {
    continue
  }
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
  }
}
set die [$block getDieArea]
set die_width [expr {[$die dx] / double([$block getDbUnitsPerMicron])}]
set die_height [expr {[$die dy] / double([$block getDbUnitsPerMicron])}]

# ROUTING
# A signal net with two or more pins must carry a routed wire.
set routed_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if { $type == "POWER" || $type == "GROUND" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted_nets
  } else {
    incr routed_nets
  }
}

# The detailed router writes one "violation type" line per violation left
# after its last iteration.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  error "no detailed route violation report $drc_file"
}
set drc_count 0
set handle [open $drc_file r]
while { [gets $handle line] >= 0 } {
  if { [string match "*violation type*" $line] } {
    incr drc_count
  }
}
close $handle

# PORT REFERENCE
# The SDC of the database names the pin that syn/post_cts.tcl chose on the
# estimated parasitics of clock tree synthesis. If another register is now reached
# more than 1 ps earlier at BC, the port delays are measured from that one,
# so the figures below always hold for the earliest register.
source [file join [file dirname [info script]] port_delays.tcl]

set sdc_file $::env(RESULTS_DIR)/6_final.sdc
set handle [open $sdc_file r]
set sdc_text [read $handle]
close $handle
set reference_names [lsort -unique [regexp -all -inline -- \
  {-reference_pin \[get_pins \{[^\}]+\}\]} $sdc_text]]
if { [llength $reference_names] != 1 } {
  error "$sdc_file has [llength $reference_names] port reference pins, not one"
}
regexp {\{([^\}]+)\}} [lindex $reference_names 0] -> reference_name
set reference_pin [get_pins $reference_name]

foreach corner {WC BC} {
  set clock_range($corner) [clock_arrival_range $corner]
}
set earliest [lindex $clock_range(BC) 0]
set reference_arrival [lindex [clock_arrival $reference_pin BC] 0]
if { $reference_arrival > [lindex $earliest 0] + 1.0 } {
  puts [format "Port reference %s at %.1f ps is not the earliest register at BC,\
    measuring the port delays from %s at %.1f ps" $reference_name $reference_arrival \
    [get_full_name [lindex $earliest 1]] [lindex $earliest 0]]
  set reference_pin [lindex $earliest 1]
  apply_port_delays $reference_pin
}

# RESET RELEASE
# The flow lifts the false path from rst_ni before clock tree synthesis
# (syn/pre_cts.tcl). It is lifted again here so that the release is timed
# whatever SDC the database carries. Recovery and removal land in the
# asynchronous path group, apart from the data checks of clk.
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_ni]
set reset_paths [find_timing_paths -corner WC -path_delay max -path_group asynchronous \
  -group_path_count 1000000 -endpoint_path_count 1]

# TIMING
proc worst_slack { corner delay group } {
  set paths [find_timing_paths -corner $corner -path_delay $delay -path_group $group \
    -group_path_count 1]
  if { [llength $paths] == 0 } {
    error "no $group $delay path at $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# The hold slack of paths that start at a data input is the figure that the
# margin between two units is built on.
proc worst_input_hold { corner } {
  set inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
  set paths [find_timing_paths -from $inputs -corner $corner -path_delay min \
    -path_group clk -group_path_count 1]
  if { [llength $paths] == 0 } {
    error "no hold path from an input at $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# REPORT
set out [open $::env(GL_REPORT) w]
puts $out [format "%-34s %s" "design" $::env(DESIGN_NAME)]
puts $out [format "%-34s %.0f" "clock period (ps)" [get_property [get_clocks clk] period]]
puts $out [format "%-34s %d" "cells" $cell_count]
puts $out [format "%-34s %d" "macros" $macro_count]
puts $out [format "%-34s %.1f" "die width (um)" $die_width]
puts $out [format "%-34s %.1f" "die height (um)" $die_height]
puts $out [format "%-34s %d" "routed nets" $routed_nets]
puts $out [format "%-34s %d" "unrouted nets" $unrouted_nets]
puts $out [format "%-34s %d" "router drc violations" $drc_count]
puts $out [format "%-34s %d" "reset pins" [llength $reset_paths]]
puts $out [format "%-34s %s" "reference pin" [get_full_name $reference_pin]]
foreach corner {WC BC} {
  lassign $clock_range($corner) earliest latest
  puts $out [format "%-34s %.1f" "reference clock $corner (ps)" \
    [lindex [clock_arrival $reference_pin $corner] 0]]
  puts $out [format "%-34s %.1f" "earliest register clock $corner (ps)" [lindex $earliest 0]]
  puts $out [format "%-34s %.1f" "latest register clock $corner (ps)" [lindex $latest 0]]
}
foreach corner {WC BC} {
  puts $out [format "%-34s %.1f" "setup slack $corner (ps)" [worst_slack $corner max clk]]
  puts $out [format "%-34s %.1f" "hold slack $corner (ps)" [worst_slack $corner min clk]]
  puts $out [format "%-34s %.1f" "input hold slack $corner (ps)" [worst_input_hold $corner]]
  puts $out [format "%-34s %.1f" "recovery slack $corner (ps)" \
    [worst_slack $corner max asynchronous]]
  puts $out [format "%-34s %.1f" "removal slack $corner (ps)" \
    [worst_slack $corner min asynchronous]]
}
close $out

foreach corner {WC BC} {
  foreach group {clk asynchronous} {
    foreach delay {max min} {
      report_checks -corner $corner -path_delay $delay -path_group $group \
        -format full_clock_expanded -digits 1
    }
  }
}
