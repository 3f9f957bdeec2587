# ============================================================================
# signoff.tcl : routed layout checks and figures
# ============================================================================

set ::summary  [open $::env(REPORTS_DIR)/6_signoff.txt w]
set ::failures {}
set ::recorded [dict create]

proc record {label value} {
  puts $::summary [format "%-22s %s" $label $value]
  dict set ::recorded $label 1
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
proc clock_slack {group corner kind} {
  set limit [expr {$kind eq "max" ? "-path_delay max" : "-path_delay min"}]
  set worst [find_timing_paths -path_group $group -corner $corner {*}$limit \
               -group_path_count 1 -endpoint_path_count 1]
  if {![llength $worst]} {
    return {}
  }
  set total 0.0
  foreach path [find_timing_paths -path_group $group -corner $corner {*}$limit \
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

# Paths between the two clocks carry the crossing bounds of the constraints
# and form a group of their own, checked for setup at both corners
set crossing [expr {[llength [get_clocks -quiet clk_noc]] && [llength [get_clocks -quiet clk_tile]]}]
if {$crossing} {
  group_path -name crossing -from [get_clocks clk_noc]  -to [get_clocks clk_tile]
  group_path -name crossing -from [get_clocks clk_tile] -to [get_clocks clk_noc]
}

# Recovery and removal checks form a group of their own
if {[llength [all_registers -async_pins]]} {
  lappend groups asynchronous
}

set checks {}
foreach {corner kind} {WC max BC min} {
  foreach clock $groups {
    lappend checks $corner $kind $clock
  }
}
if {$crossing} {
  lappend checks WC max crossing BC max crossing
}

foreach {corner kind group} $checks {
  set figures [clock_slack $group $corner $kind]
  if {![llength $figures]} {
    refuse "no $kind paths of $group at $corner"
    continue
  }
  lassign $figures worst total
  record "${kind}_wns_${group}_$corner" [format "%.1f ps" $worst]
  record "${kind}_tns_${group}_$corner" [format "%.1f ps" $total]
  if {$worst < 0} {
    refuse "$kind slack of $group at $corner"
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
# Crossing paths
# ----------------------------------------------------------------------------

# Arrival at the endpoint of a path, from the launching clock's edge at its
# source, with the clock tree of the launching register
proc end_arrival {path} {
  return [get_property [lindex [get_property $path points] end] arrival]
}

proc crossing_paths {corner} {
  set paths {}
  foreach {from to} {clk_noc clk_tile clk_tile clk_noc} {
    lappend paths {*}[find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
                        -corner $corner -path_delay max \
                        -group_path_count 1000000 -endpoint_path_count 1]
  }
  return $paths
}

# The bits of one Gray code, at the first stage of its synchronizer. A
# pointer or credit synchronizer carries one code. The count synchronizer of
# the reduction crossing carries three (sequence, done and drop counts, each
# taken over all groups at once) beside the group states, which are no Gray
# code.
proc gray_code {endpoint startpoint} {
  if {[regexp {^(.*\.u_(wr_ptr|rd_ptr|mc_returned)_sync)\.chain_q\[0\]} $endpoint -> sync]} {
    return $sync
  }
  if {[regexp {^(.*\.u_count_sync)\.chain_q\[0\]} $endpoint -> sync]
      && [regexp {\.(seq|done|drops)_[^.]*$} $startpoint -> count]} {
    return "$sync $count"
  }
  return {}
}

# Gray code bits must reach their first stage within the shorter of the two
# periods of each other, so that two steps of the code never overlap. The
# skew of the capturing registers' clocks is not included.
if {$crossing} {
  set skew_limit [expr {min([get_property [get_clocks clk_noc] period],
                            [get_property [get_clocks clk_tile] period])}]
  set skew_report [open $::env(REPORTS_DIR)/6_gray_skew.rpt w]
  foreach corner {WC BC} {
    set first_stages 0
    set clears       0
    set qualified    0
    set earliest [dict create]
    set latest   [dict create]
    foreach path [crossing_paths $corner] {
      set endpoint   [get_full_name [get_property $path endpoint]]
      set startpoint [get_full_name [get_property $path startpoint]]
      set startpoint [regsub {/[^/]*$} $startpoint {}]
      if {[regexp {\.chain_q\[0\].*/D$} $endpoint]} {
        incr first_stages
      } elseif {[regexp {\.chain_q\[\d+\].*/(RESETN|SETN)$} $endpoint]} {
        incr clears
      } else {
        incr qualified
      }
      set code [gray_code $endpoint $startpoint]
      if {$code eq ""} {
        continue
      }
      set delay [end_arrival $path]
      if {![dict exists $earliest $code] || $delay < [dict get $earliest $code]} {
        dict set earliest $code $delay
      }
      if {![dict exists $latest $code] || $delay > [dict get $latest $code]} {
        dict set latest $code $delay
      }
    }
    record "crossing_ends_$corner" \
      "$first_stages first stages, $clears synchronizer clears, $qualified qualified"

    set worst      -1.0
    set worst_code ""
    foreach code [lsort [dict keys $latest]] {
      set spread [expr {[dict get $latest $code] - [dict get $earliest $code]}]
      puts $skew_report [format "%-3s %8.1f ps  %s" $corner $spread $code]
      if {$spread > $worst} {
        set worst      $spread
        set worst_code $code
      }
    }
    set codes [dict size $latest]
    if {!$codes} {
      refuse "no Gray code paths at $corner"
      continue
    }
    record "gray_skew_$corner" [format "%.1f ps of %.1f ps over %d codes, worst %s" \
                                  $worst $skew_limit $codes [lindex [split $worst_code .] end]]
    if {$worst > $skew_limit} {
      refuse "Gray code skew at $corner"
    }
  }
  close $skew_report
}

# ----------------------------------------------------------------------------
# Port loads and drives
# ----------------------------------------------------------------------------

# Every output must carry a load and every input a driving cell or an input
# slew. They are read back from the constraints as written by the timer.
# Slews are the larger of the two corners.
set port_sdc $::env(REPORTS_DIR)/6_signoff_ports.sdc
write_sdc $port_sdc
set channel [open $port_sdc r]
set loaded  [dict create]
set driven  [dict create]
set limited [dict create]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^(set_load|set_driving_cell|set_input_transition|set_max_transition)\M} \
          $line -> command]
      || !([regexp {\[get_ports \{([^\}]*)\}\]} $line -> names]
           || [regexp {\[get_ports ([^\]\s]*)\]} $line -> names])} {
    continue
  }
  foreach name $names {
    switch $command {
      set_load           { dict set loaded $name 1 }
      set_max_transition { regexp {^set_max_transition\s+(\S+)} $line -> limit
                           dict set limited $name $limit }
      default            { dict set driven $name 1 }
    }
  }
}
close $channel

set unloaded 0
foreach port [all_outputs] {
  if {![dict exists $loaded [get_name $port]]} {
    incr unloaded
  }
}
set undriven 0
foreach port [all_inputs] {
  if {![dict exists $driven [get_name $port]]} {
    incr undriven
  }
}
record ports_unloaded $unloaded
record ports_undriven $undriven
if {$unloaded != 0} {
  refuse "outputs without a load"
}
if {$undriven != 0} {
  refuse "inputs without a driving cell or slew"
}

# Every output has a slew limit, and every output that a tie cell does not
# hold constant meets it at WC
proc tied {port} {
  set bterm [[ord::get_db_block] findBTerm [get_name $port]]
  if {$bterm eq "NULL" || [$bterm getNet] eq "NULL"} {
    return 0
  }
  foreach iterm [[$bterm getNet] getITerms] {
    if {[$iterm isOutputSignal] && [string match TIE* [[[$iterm getInst] getMaster] getName]]} {
      return 1
    }
  }
  return 0
}

set unlimited  0
set over_limit 0
set worst_slew 0.0
set worst_port ""
foreach port [all_outputs] {
  set name [get_name $port]
  if {![dict exists $limited $name]} {
    incr unlimited
    continue
  }
  if {[tied $port]} {
    continue
  }
  set slew 0.0
  foreach rise_fall {rise fall} {
    set slew [expr {max($slew, [get_property $port slew_max_$rise_fall])}]
  }
  if {$slew > [dict get $limited $name]} {
    incr over_limit
  }
  if {$slew > $worst_slew} {
    set worst_slew $slew
    set worst_port $name
  }
}
record output_slew [format "%.1f ps at %s, %d over the limit, %d without one" \
                      $worst_slew $worst_port $over_limit $unlimited]
if {$unlimited != 0} {
  refuse "outputs without a slew limit"
}
if {$over_limit != 0} {
  refuse "outputs over their slew limit"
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
# Link wire
# ----------------------------------------------------------------------------

# A link runs unrepeated over two tile pitches to the neighbour's port
# buffer (BUFx2_ASAP7_75t_R), on M4 to the east and west and on M5 to the
# north and south. Its delay is the Elmore delay of the distributed line
# into that pin, r*l*(c*l/2 + C), from the platform's layer RC in kilohm and
# fF per um. The driver's charge
# of the whole load is in the timed output path, so the wire alone must fit
# the 20 % of the network period left between the two ports' shares.
proc layer_rc {layer} {
  set channel [open $::env(SET_RC_TCL) r]
  set text [read $channel]
  close $channel
  if {![regexp -line "^set_layer_rc -layer $layer -resistance (\\S+) -capacitance (\\S+)" \
          $text -> resistance capacitance]} {
    return {}
  }
  return [list $resistance $capacitance]
}

if {[llength [get_ports -quiet req_in_flit_i*]]} {
  set wire_budget [expr {0.2 * [get_property [get_clocks clk_noc] period]}]
  set pin_cap 0.0
  foreach lib_pin [get_lib_pins -quiet */BUFx2_ASAP7_75t_R/A] {
    set pin_cap [expr {max($pin_cap, [get_property $lib_pin capacitance])}]
  }
  foreach {layer edges pitch} [list M4 east_west [ord::dbu_to_microns [$die dx]] \
                                    M5 north_south [ord::dbu_to_microns [$die dy]]] {
    set rc [layer_rc $layer]
    if {![llength $rc]} {
      refuse "no RC of $layer"
      continue
    }
    lassign $rc resistance capacitance
    set length [expr {2 * $pitch}]
    set delay  [expr {$resistance * $length * ($capacitance * $length / 2 + $pin_cap)}]
    record "link_wire_$edges" [format "%.1f ps over %.0f um of %s, budget %.1f ps" \
                                 $delay $length $layer $wire_budget]
    if {$delay > $wire_budget} {
      refuse "link wire delay on $layer"
    }
  }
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

# ----------------------------------------------------------------------------
# Sections
# ----------------------------------------------------------------------------

# A figure that a section failed to write is refused, as is its section
set required {cells utilization unrouted_nets drc_violations ports_unloaded ports_undriven
              output_slew}
foreach clock [all_clocks] {
  set name [get_name $clock]
  lappend required max_wns_${name}_WC min_wns_${name}_BC
}
if {$crossing} {
  lappend required max_wns_crossing_WC max_wns_crossing_BC gray_skew_WC gray_skew_BC
}
if {[llength [get_ports -quiet req_in_flit_i*]]} {
  lappend required link_wire_east_west link_wire_north_south
}
foreach label $required {
  if {![dict exists $::recorded $label]} {
    refuse "no $label in the summary"
  }
}

# The verdict line stays unpadded, for the check of make pnr
puts $::summary "signoff [expr {[llength $::failures] ? "FAIL" : "PASS"}]"
close $::summary
