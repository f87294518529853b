# Corner slacks, clock insertion delays and unrouted nets of a layout

# Load the final layout against the current SDC when run outside the final report step
if {[[ord::get_db] getChip] == "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_sdc $::env(SDC_FILE)
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

# Drop the report of an earlier run, so that a failed check leaves none
set report_path $::env(REPORTS_DIR)/6_pkd_corners.rpt
file delete -force $report_path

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

# Check that every port but the clock has a minimum and a maximum delay
# A port without a minimum delay has no hold check, and the worst slack does not show that, so the
# delays are read back from the constraints that the timer holds.
set ports_path $::env(REPORTS_DIR)/6_pkd_ports.sdc
write_sdc -no_timestamp $ports_path
set handle [open $ports_path]
set delays [dict create]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay (.*)\[get_ports \{([^\}]+)\}\]$} $line -> direction options names]} {
    continue
  }
  regsub -all {\[get_\w+ \{[^\}]*\}\]} $options {} options
  set kinds {}
  foreach kind {min max} {
    if {[regexp "(^| )-${kind}( |\$)" $options]} {
      lappend kinds $kind
    }
  }
  if {$kinds == {}} {
    set kinds {min max}
  }
  foreach name $names {
    foreach kind $kinds {
      dict set delays "$direction $name $kind" 1
    }
  }
}
close $handle
set missing 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    foreach kind {min max} {
      if {![dict exists $delays "$direction [get_full_name $port] $kind"]} {
        puts "pnr: no $kind delay on the $direction [get_full_name $port]"
        incr missing
      }
    }
  }
}
if {$missing > 0} {
  puts "pnr: $missing port delays missing, see $ports_path"
  exit 1
}

# Check that every corner times setup and hold paths
# With no path the worst slack is infinite, which would read as met.
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    if {[llength [find_timing_paths -path_delay $delay -corner $corner]] == 0} {
      puts "pnr: no $check path at corner $corner"
      exit 1
    }
  }
}

# Write setup and hold slack of every corner, reset recovery and removal included
# The report takes its name only when complete.
set report [open $report_path.part w]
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
file rename -force $report_path.part $report_path
puts "pnr: wrote $report_path"
