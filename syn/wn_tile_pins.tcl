# ============================================================================
# wn_tile_pins.tcl : tile pin edges for the torus array
# ============================================================================

# Port indices of the link buses: 1 east, 2 west, 3 north, 4 south
set link_buses {req_out_flit_o req_in_flit_i req_out_credit_i req_in_credit_o
                rsp_out_flit_o rsp_in_flit_i rsp_out_credit_i rsp_in_credit_o}
set link_edges {1 right 2 left 3 top 4 bottom}

set die_box   [[ord::get_db_block] getDieArea]
set die_width [ord::dbu_to_microns [$die_box dx]]

# ----------------------------------------------------------------------------
# Bit names of a bus
# ----------------------------------------------------------------------------

# A packed port array [4:1] is flattened with port 1 in the low bits, so
# each port owns one quarter of the bus.
proc bus_bits {bus} {
  set bits {}
  foreach port [get_ports -quiet "${bus}\[*\]"] {
    set name [get_name $port]
    if {[regexp {\[(\d+)\]$} $name -> index]} {
      lappend bits [list $index $name]
    }
  }
  if {![llength $bits]} {
    error "wn_tile_pins: no pins of $bus"
  }
  return [lsort -integer -index 0 $bits]
}

proc link_pins {bus link} {
  set bits  [bus_bits $bus]
  set share [expr {[llength $bits] / 4}]
  if {$share * 4 != [llength $bits]} {
    error "wn_tile_pins: $bus does not split into four ports"
  }
  set first [expr {($link - 1) * $share}]
  set names {}
  foreach bit [lrange $bits $first [expr {$first + $share - 1}]] {
    lappend names [lindex $bit 1]
  }
  return $names
}

# ----------------------------------------------------------------------------
# Links on their own edge
# ----------------------------------------------------------------------------

# The south links share the bottom edge with the tile side, so they keep to
# its west 30 %, which holds their 1,200 pins at every second track. The
# tile side has about 2,600 pins and takes the rest.
foreach {link edge} $link_edges {
  set names {}
  foreach bus $link_buses {
    lappend names {*}[link_pins $bus $link]
  }
  if {$edge eq "bottom"} {
    set region "bottom:0-[expr {0.3 * $die_width}]"
  } else {
    set region "$edge:*"
  }
  set_io_pin_constraint -pin_names $names -region $region
}

# ----------------------------------------------------------------------------
# Tile side on the bottom edge
# ----------------------------------------------------------------------------

set tile_names {}
foreach pattern {ini_req_i* ini_resp_o* targ_req_o* targ_resp_i* apb_req_i* apb_resp_o*
                 irq_o clk_noc_i clk_tile_i rst_noc_ni rst_tile_ni tile_x_i* tile_y_i*
                 disabled_x_i* disabled_y_i*} {
  foreach port [get_ports -quiet $pattern] {
    lappend tile_names [get_name $port]
  }
}
set_io_pin_constraint -pin_names $tile_names \
  -region "bottom:[expr {0.3 * $die_width}]-$die_width"
