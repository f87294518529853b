# Slow-corner timing of one synthesized unit

# Read the slow-corner libraries and the netlist
foreach lib $::env(PKD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(PKD_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(PKD_SDC)

# Leave out the reset tree, which has no buffers before placement
set_false_path -from [get_ports rst_n]

# Sum cells and area over the flat netlist
set cells 0
set area 0.0
foreach inst [get_cells *] {
  incr cells
  set area [expr {$area + [get_property [get_property $inst liberty_cell] area]}]
}

# Return slack, start, end and cell depth of a path
proc path_figures {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set depth [expr {[llength [get_ports -quiet $start]] ? 0 : -1}]
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set name [get_full_name $pin]
    if {[get_property $pin direction] == "output" && [llength [get_ports -quiet $name]] == 0} {
      incr depth
    }
  }
  return [list [get_property $path slack] $start $end $depth]
}

# Find the worst setup path and its logic depth
set ends [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack]
if {[llength $ends] == 0} {
  puts "timing: no constrained path"
  exit 1
}
lassign [path_figures [lindex $ends 0]] path_slack start end depth

# Find the worst path that starts at an input port or ends at an output port
# Read each path before the next search, which frees it.
set port {}
foreach side {-from -to} {
  if {$side == "-from"} {
    set paths [find_timing_paths -from [all_inputs -no_clocks] -path_delay max -group_path_count 1]
  } else {
    set paths [find_timing_paths -to [all_outputs] -path_delay max -group_path_count 1]
  }
  if {[llength $paths] > 0} {
    set figures [path_figures [lindex $paths 0]]
    if {$port == {} || [lindex $figures 0] < [lindex $port 0]} {
      set port $figures
    }
  }
}
if {$port == {}} {
  puts "timing: no constrained port path"
  exit 1
}
lassign $port port_slack port_start port_end port_depth

# Check that the outputs the SDC takes as flip-flop driven have no logic after the flip-flop
# An ASAP7 flip-flop has only an inverted output, so an inverter or a buffer may follow it.
set flop_ports 0
set flop_logic 0
if {[info exists flop_outputs]} {
  set flop_ports [llength $flop_outputs]
}
if {$flop_ports > 0} {
  foreach inst [get_fanin -to $flop_outputs -flat -only_cells] {
    set cell [get_property $inst ref_name]
    if {$cell == $::env(DESIGN_NAME) || [regexp {^(INV|BUF|HB\d|DFF|ASYNC_DFF)} $cell]} {
      continue
    }
    incr flop_logic
    puts "timing: logic cell [get_full_name $inst] ($cell) before a flip-flop driven output"
  }
}

# Write one line per figure for the tabulator
# The slack queries update timing and free the paths found above, so they are not read again.
set report [open $::env(PKD_REPORT) w]
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
puts $report [format "wns %.1f" [worst_slack -max]]
puts $report [format "tns %.1f" [total_negative_slack -max]]
puts $report "start $start"
puts $report "end $end"
puts $report "depth $depth"
puts $report [format "port_wns %.1f" $port_slack]
puts $report "port_start $port_start"
puts $report "port_end $port_end"
puts $report "port_depth $port_depth"
puts $report "flop_ports $flop_ports"
puts $report "flop_logic $flop_logic"
close $report

report_checks -path_delay max -format full -fields {fanout cap slew} -digits 1
report_checks -from [all_inputs -no_clocks] -path_delay max -format full -fields {fanout cap slew} -digits 1
report_checks -to [all_outputs] -path_delay max -format full -fields {fanout cap slew} -digits 1
puts "timing: wrote $::env(PKD_REPORT)"
exit 0
