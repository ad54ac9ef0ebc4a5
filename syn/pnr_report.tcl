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

# TIMING
proc worst_slack { corner delay } {
  set paths [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1]
  if { [llength $paths] == 0 } {
    error "no constrained $delay path at $corner"
  }
  return [get_property [lindex $paths 0] slack]
}

# REPORT
set out [open $::env(GL_REPORT) w]
puts $out [format "%-28s %s" "design" $::env(DESIGN_NAME)]
puts $out [format "%-28s %.0f" "clock period (ps)" [get_property [get_clocks clk] period]]
puts $out [format "%-28s %d" "cells" $cell_count]
puts $out [format "%-28s %d" "macros" $macro_count]
puts $out [format "%-28s %.1f" "die width (um)" $die_width]
puts $out [format "%-28s %.1f" "die height (um)" $die_height]
puts $out [format "%-28s %d" "routed nets" $routed_nets]
puts $out [format "%-28s %d" "unrouted nets" $unrouted_nets]
puts $out [format "%-28s %d" "router drc violations" $drc_count]
foreach corner {WC BC} {
  puts $out [format "%-28s %.1f" "setup slack $corner (ps)" [worst_slack $corner max]]
  puts $out [format "%-28s %.1f" "hold slack $corner (ps)" [worst_slack $corner min]]
}
close $out

foreach corner {WC BC} {
  report_checks -corner $corner -path_delay max -format full_clock_expanded -digits 1
  report_checks -corner $corner -path_delay min -format full_clock_expanded -digits 1
}
