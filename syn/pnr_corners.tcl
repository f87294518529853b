# Corner slacks and unrouted nets of a layout

# Load the final layout against the current SDC when run outside the final report step
if {[[ord::get_db] getChip] == "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  read_sdc $::env(SDC_FILE)
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
}

# Write setup and hold slack of every corner, reset recovery and removal included
set report [open $::env(REPORTS_DIR)/6_pkd_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "setup_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_%s %.1f" $corner [worst_slack -min -corner $corner]]
}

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
