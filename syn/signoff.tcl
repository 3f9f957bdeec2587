# ============================================================================
# signoff.tcl : routed layout checks and figures
# ============================================================================

set ::summary  [open $::env(REPORTS_DIR)/6_signoff.txt w]
set ::failures {}

proc record {label value} {
  puts $::summary [format "%-22s %s" $label $value]
}

proc refuse {reason} {
  lappend ::failures $reason
  record fail $reason
}

# ----------------------------------------------------------------------------
# Timing per clock
# ----------------------------------------------------------------------------

# Setup is signed off at the slow corner and hold at the fast one. Each
# clock is its own path group, and a group without paths is refused.
proc clock_slack {clock corner kind} {
  set limit [expr {$kind eq "max" ? "-path_delay max" : "-path_delay min"}]
  set worst [find_timing_paths -path_group $clock -corner $corner {*}$limit \
               -group_path_count 1 -endpoint_path_count 1]
  if {![llength $worst]} {
    return {}
  }
  set total 0.0
  foreach path [find_timing_paths -path_group $clock -corner $corner {*}$limit \
                  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    set total [expr {$total + [get_property $path slack]}]
  }
  return [list [get_property [lindex $worst 0] slack] $total]
}

set groups {}
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}
if {![llength $groups]} {
  refuse "no clocks"
}

# Recovery and removal checks form a group of their own
if {[llength [all_registers -async_pins]]} {
  lappend groups asynchronous
}

foreach {corner kind} {WC max BC min} {
  foreach clock $groups {
    set figures [clock_slack $clock $corner $kind]
    if {![llength $figures]} {
      refuse "no $kind paths of $clock at $corner"
      continue
    }
    lassign $figures worst total
    record "${kind}_wns_${clock}_$corner" [format "%.1f ps" $worst]
    record "${kind}_tns_${clock}_$corner" [format "%.1f ps" $total]
    if {$worst < 0} {
      refuse "$kind slack of $clock at $corner"
    }
  }
}

# ----------------------------------------------------------------------------
# Clock tree delays
# ----------------------------------------------------------------------------

# Earliest and latest arrival of each real clock at its register pins, rise
# edge. The ports are timed against neighbours with the same tree.
foreach clock [all_clocks] {
  if {[get_property $clock is_virtual]} {
    continue
  }
  set name [get_name $clock]
  foreach corner {WC BC} {
    sta::redirect_string_begin
    report_clock_latency -clock $name -corner $corner
    set text [sta::redirect_string_end]
    if {![regexp -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency$} $text -> early late]} {
      refuse "no tree delay of $name at $corner"
      continue
    }
    record "tree_${name}_$corner" [format "%.1f to %.1f ps" $early $late]
  }
}

# ----------------------------------------------------------------------------
# Cells, area and wire
# ----------------------------------------------------------------------------

set block      [ord::get_db_block]
set cells      0
set cell_area  0.0
set macros     0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + [ord::dbu_to_microns [$master getWidth]] \
                                  * [ord::dbu_to_microns [$master getHeight]]}]
}
set core      [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die       [$block getDieArea]

record die_um         [format "%.2f x %.2f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
record cells          $cells
record macros         $macros
record cell_area_um2  [format "%.0f" $cell_area]
record utilization    [format "%.1f %%" [expr {100.0 * $cell_area / $core_area}]]

# A signal net that joins two or more pins must carry a wire
set unrouted 0
set wire_dbu 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  set wire [$net getWire]
  if {$wire eq "NULL"} {
    if {$pins >= 2} {
      incr unrouted
    }
    continue
  }
  incr wire_dbu [$wire getLength]
}
record wire_length_um [format "%.0f" [ord::dbu_to_microns $wire_dbu]]
record unrouted_nets  $unrouted
if {$unrouted != 0} {
  refuse "unrouted nets"
}

# ----------------------------------------------------------------------------
# Router DRC report
# ----------------------------------------------------------------------------

# The detailed router writes one entry per violation, and an empty report
# when it ends clean. A missing report, or a line that is no part of an
# entry, is refused.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set channel [open $drc_file r]
  set text [read $channel]
  close $channel
  set violations 0
  set unparsed   0
  foreach line [split $text "\n"] {
    if {[regexp {^violation type:} $line]} {
      incr violations
    } elseif {![regexp {^\s*$|^\s+(srcs|bbox|comment)\M} $line]} {
      incr unparsed
    }
  }
  record drc_violations $violations
  if {$violations != 0} {
    refuse "router DRC violations"
  }
  if {$unparsed != 0} {
    refuse "$unparsed unparsed lines in the router DRC report"
  }
} else {
  refuse "no router DRC report"
}

# The verdict line stays unpadded, for the check of make pnr
puts $::summary "signoff [expr {[llength $::failures] ? "FAIL" : "PASS"}]"
close $::summary
