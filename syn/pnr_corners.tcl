# Corner slacks, clock insertion delays and unrouted nets of a layout

# Load the final layout against the current SDC when run outside the final report step
if {[[ord::get_db] getChip] == "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_sdc $::env(SDC_FILE)
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

# Find the reference flip-flop of the port budgets
# A freshly read boundary SDC leaves it in a variable, and the SDC that the flow writes names it.
if {[info exists reference] && [llength $reference] == 2} {
  set reference_name [get_full_name [lindex $reference 1]]
} else {
  set handle [open $::env(RESULTS_DIR)/6_1_fill.sdc]
  set names [lsort -unique [regexp -all -inline -- {-reference_pin \[get_pins \{[^\}]+\}\]} [read $handle]]]
  close $handle
  if {[llength $names] != 1} {
    puts "pnr: expected one reference pin in 6_1_fill.sdc, found [llength $names]"
    exit 1
  }
  regexp {\{([^\}]+)\}} [lindex $names 0] -> reference_name
}
set reference_cell [get_cells -of_objects [get_pins $reference_name]]

# Write setup and hold slack of every corner, reset recovery and removal included
set report [open $::env(REPORTS_DIR)/6_pkd_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "setup_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_%s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Write the earliest and latest clock arrival over the register clock pins of every corner
# The arrival at the reference flip-flop is the insertion delay that the top-level tree must
# match. It is the late arrival, which a hold check at that flip-flop takes.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  set block [string range $text [string first "rise -> rise" $text] end]
  if {![regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $block -> earliest latest]} {
    puts "pnr: no clock latency of corner $corner in\n$text"
    exit 1
  }
  set paths [find_timing_paths -to $reference_cell -path_delay min -corner $corner]
  if {[llength $paths] == 0} {
    puts "pnr: no timing check at the reference flip-flop $reference_name"
    exit 1
  }
  set arrival [expr {[[[lindex $paths 0] target_clk_path] arrival] / 1e-12}]
  puts $report [format "latency_min_%s %.1f" $corner $earliest]
  puts $report [format "latency_ref_%s %.1f" $corner $arrival]
  puts $report [format "latency_max_%s %.1f" $corner $latest]
}
puts $report "reference $reference_name"

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
    puts "pnr: unrouted net [$net getName]"
  }
}
puts $report "unrouted $unrouted"
close $report
puts "pnr: wrote $::env(REPORTS_DIR)/6_pkd_corners.rpt"
