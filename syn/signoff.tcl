# ============================================================================
# signoff.tcl : routed layout checks for both corners
# ============================================================================

set signoff_file $::env(REPORTS_DIR)/6_signoff.txt
set report [open $signoff_file w]
set failures 0

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts $report [format "%-8s %-6s %10.1f" setup $corner $setup]
  puts $report [format "%-8s %-6s %10.1f" hold  $corner $hold]
  if {$setup < 0 || $hold < 0} {
    incr failures
  }
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net that joins two or more pins must carry a wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report [format "%-15s %10d" unrouted_nets $unrouted]

# The detailed router lists one violation per entry
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
} else {
  set violations -1
}
puts $report [format "%-15s %10d" drc_violations $violations]

if {$unrouted != 0 || $violations != 0} {
  incr failures
}

puts $report [expr {$failures ? "signoff FAIL" : "signoff PASS"}]
close $report
