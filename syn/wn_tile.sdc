# ============================================================================
# wn_tile.sdc : clocks and port timing of a tile or unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ASAP7 times in picoseconds)
# ----------------------------------------------------------------------------

set noc_period  2222
set tile_period 3333
set hold_delay  20

# A unit synthesized alone has clk_i. That is the tile clock in the register
# block, which also has clk_noc_i, and the network clock everywhere else.
# Units without a clock are timed against a virtual network clock.
set noc_clock_port  [get_ports -quiet clk_noc_i]
set tile_clock_port [get_ports -quiet clk_tile_i]
set unit_clock_port [get_ports -quiet clk_i]
set whole_tile      [llength $tile_clock_port]

if {[llength $unit_clock_port]} {
  if {[llength $noc_clock_port]} {
    set tile_clock_port $unit_clock_port
  } else {
    set noc_clock_port $unit_clock_port
  }
}

if {[llength $noc_clock_port]} {
  create_clock -name clk_noc -period $noc_period $noc_clock_port
} else {
  create_clock -name clk_noc -period $noc_period
}

if {[llength $tile_clock_port]} {
  create_clock -name clk_tile -period $tile_period $tile_clock_port
}

# ----------------------------------------------------------------------------
# Port clocks of the whole tile
# ----------------------------------------------------------------------------

# The far end of each port is a register behind a clock tree as deep as
# this one: a neighbour tile on a link, and on the tile side logic that the
# chip balances with this tree. The port delays are therefore taken from
# the clock at the last register of each reset synchronizer, so both ends
# of a port see the same tree at every corner, as in the array. One source
# latency on a virtual clock cannot do that, because the tree at BC is
# about 60 % as deep as at WC.
proc reference_pin {pattern} {
  set names {}
  foreach pin [get_pins -quiet $pattern] {
    lappend names [get_full_name $pin]
  }
  if {![llength $names]} {
    error "wn_tile.sdc: no reference register $pattern"
  }
  return [lindex [lsort $names] 0]
}

if {$whole_tile} {
  set noc_reference  [reference_pin {u_tile.u_noc_rst_sync.chain_q?1?*/CLK}]
  set tile_reference [reference_pin {u_tile.u_tile_rst_sync.chain_q?1?*/CLK}]
}

# The crossings carry gray-coded pointers and packet-mode data only
if {[llength $tile_clock_port]} {
  set_clock_groups -asynchronous -group {clk_noc} -group {clk_tile}
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

proc port_anchor {clock reference} {
  if {$reference eq ""} {
    return [list -clock $clock]
  }
  return [list -clock $clock -reference_pin [get_pins $reference]]
}

proc input_budget {ports clock share {reference {}}} {
  if {![llength $ports]} {
    return
  }
  set period [get_property [get_clocks $clock] period]
  set anchor [port_anchor $clock $reference]
  set_input_delay -max [expr {$share * $period}] {*}$anchor $ports
  set_input_delay -min $::hold_delay             {*}$anchor $ports
}

proc output_budget {ports clock share {reference {}}} {
  if {![llength $ports]} {
    return
  }
  set period [get_property [get_clocks $clock] period]
  set anchor [port_anchor $clock $reference]
  set_output_delay -max [expr {$share * $period}] {*}$anchor $ports
  set_output_delay -min $::hold_delay             {*}$anchor $ports
}

proc ports_except {ports patterns} {
  set kept {}
  foreach port $ports {
    set name [get_name $port]
    set match 0
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        set match 1
      }
    }
    if {!$match} {
      lappend kept $port
    }
  }
  return $kept
}

if {$whole_tile} {

  # A link runs from an output register in one tile to an input register in
  # the next, two tile pitches away, so each end gets 40 % of the cycle.
  set noc_in   [get_ports {req_in_flit_i* req_out_credit_i* rsp_in_flit_i* rsp_out_credit_i*}]
  set noc_out  [get_ports {req_out_flit_o* req_in_credit_o* rsp_out_flit_o* rsp_in_credit_o*}]
  set tile_in  [get_ports {ini_req_i* targ_resp_i* apb_req_i*}]
  set tile_out [get_ports {ini_resp_o* targ_req_o* apb_resp_o* irq_o}]

  input_budget  $noc_in   clk_noc  0.6 $noc_reference
  output_budget $noc_out  clk_noc  0.6 $noc_reference
  input_budget  $tile_in  clk_tile 0.5 $tile_reference
  output_budget $tile_out clk_tile 0.5 $tile_reference

  # Resets and straps are false paths below, and get delays only so that
  # every port carries both limits.
  input_budget [get_ports {rst_noc_ni tile_x_i* tile_y_i* disabled_x_i* disabled_y_i*}] \
    clk_noc 0.5 $noc_reference
  input_budget [get_ports rst_tile_ni]                       clk_tile 0.5 $tile_reference

} else {

  # A unit meets other logic of the tile at every port, so each side of a
  # port gets a quarter of the cycle. Ports named *_noc_* of the register
  # block are on the network clock.
  if {[llength $tile_clock_port]} {
    set unit_clock clk_tile
  } else {
    set unit_clock clk_noc
  }
  set unit_in  [ports_except [all_inputs -no_clocks] {*_noc_*}]
  set unit_out [ports_except [all_outputs] {*_noc_*}]
  set noc_in   [ports_except [get_ports -quiet *_noc_*i*] {clk_*}]
  set noc_out  [get_ports -quiet *_noc_o*]

  input_budget  $unit_in  $unit_clock 0.25
  output_budget $unit_out $unit_clock 0.25
  input_budget  $noc_in   clk_noc     0.25
  output_budget $noc_out  clk_noc     0.25
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# Resets assert asynchronously and are released through synchronizers
set reset_ports [get_ports -quiet rst_*]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}

# Tile coordinates and the harvest map are straps, constant after power-up.
# A unit synthesized alone gets the decoded map as harvest_i.
set strap_ports [get_ports -quiet {tile_x_i* tile_y_i* my_x_i* my_y_i* disabled_x_i* disabled_y_i*
                                   harvest_i*}]
if {[llength $strap_ports]} {
  set_false_path -from $strap_ports
}
