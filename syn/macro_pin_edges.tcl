# ============================================================================
# macro_pin_edges.tcl : M5 blockage along each macro's pin edge
# ============================================================================

# The register-file macros have their signal pins on M4 along one edge, and
# their M4 supply rails end 24 to 72 nm inside those pins. A via dropped
# onto a pin puts its M4 enclosure against a rail, and the vias of
# neighbouring pins crowd each other on M5. M5 is therefore blocked over a
# strip along the pin edge, so that every pin is left on M4 and its via to
# M5 is placed clear of the macro.
set block   [ord::get_db_block]
set m5      [[[ord::get_db] getTech] findLayer M5]
set inside  [ord::microns_to_dbu 0.1]
set outside [ord::microns_to_dbu 0.25]

# ----------------------------------------------------------------------------
# Pin edge of a placed macro
# ----------------------------------------------------------------------------

proc pin_edge {inst} {
  set box   [$inst getBBox]
  set votes [dict create left 0 right 0 bottom 0 top 0]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin  [$iterm getBBox]
    set gaps [dict create \
                left   [expr {[$pin xMin] - [$box xMin]}] \
                right  [expr {[$box xMax] - [$pin xMax]}] \
                bottom [expr {[$pin yMin] - [$box yMin]}] \
                top    [expr {[$box yMax] - [$pin yMax]}]]
    set nearest [lindex [lsort -stride 2 -index 1 -integer $gaps] 0]
    dict incr votes $nearest
  }
  return [lindex [lsort -stride 2 -index 1 -integer -decreasing $votes] 0]
}

# ----------------------------------------------------------------------------
# Blockages
# ----------------------------------------------------------------------------

set count 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x1 y1 x2 y2
  switch [pin_edge $inst] {
    left   { set x2 [expr {$x1 + $inside}]; set x1 [expr {$x1 - $outside}] }
    right  { set x1 [expr {$x2 - $inside}]; set x2 [expr {$x2 + $outside}] }
    bottom { set y2 [expr {$y1 + $inside}]; set y1 [expr {$y1 - $outside}] }
    top    { set y1 [expr {$y2 - $inside}]; set y2 [expr {$y2 + $outside}] }
  }
  odb::dbObstruction_create $block $m5 $x1 $y1 $x2 $y2
  incr count
}
puts "macro pin edges: $count M5 blockages"
