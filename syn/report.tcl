source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set corner WC
set path_count [expr {[info exists ::env(GL_PATH_COUNT)] ? $::env(GL_PATH_COUNT) : 8}]

# NAMES
# Yosys appends the flop type to a register name ($_DFFE_PN0P_), which is
# dropped here so the report shows the RTL name.
proc rtl_name { pin } {
  regsub {\$_[A-Z0-9_]+_(/[A-Z]+)$} [get_full_name $pin] {\1} name
  regsub {\\} $name {} name
  return $name
}

proc is_port { pin } {
  return [expr {[string first "/" [get_full_name $pin]] < 0}]
}

# Logic depth counts the cell outputs after the launching pin, so a flop's
# clock-to-output arc is not a level.
proc logic_depth { path_end } {
  set depth 0
  set points [get_property $path_end points]
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    if { ![is_port $pin] && [get_property $pin direction] == "output" } {
      incr depth
    }
  }
  set first [get_property [lindex $points 0] pin]
  if { ![is_port $first] && [get_property $first direction] == "input" } {
    incr depth -1
  }
  return $depth
}

# Delay from the launch, after the input delay of a port or at the clock
# edge of a register, to the arrival at the endpoint.
proc path_delay { path_end } {
  set points [get_property $path_end points]
  set launch [get_property [lindex $points 0] arrival]
  return [expr {[get_property [lindex $points end] arrival] - $launch}]
}

# Bit indices are dropped so one row stands for a whole bus.
proc bus_name { pin } {
  regsub -all {\[[0-9]+\]} [rtl_name $pin] {} name
  return $name
}

# CELLS, MACROS AND AREA
set cell_count 0
set flop_count 0
set macro_count 0
set logic_area 0.0
set macro_area 0.0
array set lib_area {}

foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set ref [$master getName]
  if { ![info exists lib_area($ref)] } {
    set lib_cell [lindex [get_lib_cells */$ref] 0]
    if { $lib_cell == "" } {
      error "no Liberty cell for $ref"
    }
    set lib_area($ref) [get_property $lib_cell area]
  }
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr {$macro_area + $lib_area($ref)}]
  } else {
    set logic_area [expr {$logic_area + $lib_area($ref)}]
    if { [$master isSequential] } {
      incr flop_count
    }
  }
}

# SLOW CORNER TIMING
set worst [find_timing_paths -corner $corner -path_delay max -group_path_count 1]
if { [llength $worst] == 0 } {
  error "no constrained setup path"
}
set worst_slack [get_property [lindex $worst 0] slack]

set failing 0
foreach path_end [find_timing_paths -corner $corner -path_delay max \
  -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] {
  if { [get_property $path_end slack] < 0 } {
    incr failing
  }
}

# The kill path to the load response valid has its own budget in the SDC.
set kill_slack ""
set kill_from [get_ports -quiet {ld_kill_valid_i ld_kill_i*}]
set kill_to [get_ports -quiet {ld_rsp_valid_o*}]
if { [llength $kill_from] > 0 && [llength $kill_to] > 0 } {
  set kill_paths [find_timing_paths -corner $corner -path_delay max -from $kill_from -to $kill_to]
  if { [llength $kill_paths] == 0 } {
    error "no constrained path from the kill to ld_rsp_valid_o"
  }
  set kill_slack [get_property [lindex $kill_paths 0] slack]
}

# OpenSTA puts a path in every group it matches, so the clock group holds
# the register paths and the others are filtered by their ends below.
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs]
group_path -name reg2out -to [all_outputs]

# REPORT
set out [open $::env(GL_REPORT) w]
puts $out [format "%-28s %s" "design" $::env(DESIGN_NAME)]
puts $out [format "%-28s %.0f" "clock period (ps)" [get_property [get_clocks clk] period]]
puts $out [format "%-28s %d" "cells" $cell_count]
puts $out [format "%-28s %d" "flops" $flop_count]
puts $out [format "%-28s %d" "macros" $macro_count]
puts $out [format "%-28s %.1f" "area (um2)" [expr {$logic_area + $macro_area}]]
puts $out [format "%-28s %.1f" "macro area (um2)" $macro_area]
puts $out [format "%-28s %.1f" "worst setup slack WC (ps)" $worst_slack]
puts $out [format "%-28s %d" "failing endpoints WC" $failing]
if { $kill_slack != "" } {
  puts $out [format "%-28s %.1f" "kill to rsp valid slack WC" $kill_slack]
}

foreach {class group} {reg2reg clk in2reg in2reg reg2out reg2out in2out in2out} {
  puts $out ""
  puts $out "WORST $class PATHS AT $corner"
  puts $out [format "%9s %9s %6s  %-44s %s" "slack(ps)" "delay(ps)" "depth" "startpoint" \
    "endpoint"]
  array unset seen
  set shown 0
  foreach path_end [find_timing_paths -corner $corner -path_delay max -path_group $group \
    -group_path_count 4000 -endpoint_path_count 8 -unique_paths_to_endpoint] {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    set from [expr {[is_port $start] ? "in" : "reg"}]
    set to [expr {[is_port $end] ? "out" : "reg"}]
    if { "${from}2${to}" != $class } {
      continue
    }
    set key "[bus_name $start] [bus_name $end]"
    if { [info exists seen($key)] } {
      continue
    }
    set seen($key) 1
    puts $out [format "%9.1f %9.1f %6d  %-44s %s" [get_property $path_end slack] \
      [path_delay $path_end] [logic_depth $path_end] [rtl_name $start] [rtl_name $end]]
    incr shown
    if { $shown == $path_count } {
      break
    }
  }
  if { $shown == 0 } {
    puts $out "none"
  }
}
close $out

# Full trace of the worst path for the log.
report_checks -corner $corner -path_delay max -format full_clock_expanded -digits 1
