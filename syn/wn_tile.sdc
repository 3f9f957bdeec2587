# ============================================================================
# wn_tile.sdc : clocks and port timing of one tile
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks (ASAP7 times in picoseconds)
# ----------------------------------------------------------------------------

set noc_period  2222
set tile_period 3333

create_clock -name clk_noc  -period $noc_period  [get_ports clk_noc_i]
create_clock -name clk_tile -period $tile_period [get_ports clk_tile_i]

# The crossings carry gray-coded pointers and packet-mode data only
set_clock_groups -asynchronous -group {clk_noc} -group {clk_tile}

# ----------------------------------------------------------------------------
# Network ports
# ----------------------------------------------------------------------------

# A link runs from an output register in one tile to an input register in the
# next, two tile pitches away, so each end gets 40 % of the cycle.
set noc_in  [get_ports {req_in_flit_i* req_out_credit_i* rsp_in_flit_i* rsp_out_credit_i*}]
set noc_out [get_ports {req_out_flit_o* req_in_credit_o* rsp_out_flit_o* rsp_in_credit_o*}]

set_input_delay  -max [expr {0.6 * $noc_period}] -clock clk_noc $noc_in
set_input_delay  -min 20                         -clock clk_noc $noc_in
set_output_delay -max [expr {0.6 * $noc_period}] -clock clk_noc $noc_out
set_output_delay -min 20                         -clock clk_noc $noc_out

# ----------------------------------------------------------------------------
# Tile ports
# ----------------------------------------------------------------------------

set tile_in  [get_ports {ini_req_i* targ_resp_i* apb_req_i*}]
set tile_out [get_ports {ini_resp_o* targ_req_o* apb_resp_o* irq_o}]

set_input_delay  -max [expr {0.5 * $tile_period}] -clock clk_tile $tile_in
set_input_delay  -min 20                          -clock clk_tile $tile_in
set_output_delay -max [expr {0.5 * $tile_period}] -clock clk_tile $tile_out
set_output_delay -min 20                          -clock clk_tile $tile_out

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# Resets assert asynchronously and are released through synchronizers
set_false_path -from [get_ports {rst_noc_ni rst_tile_ni}]

# Tile coordinates are straps, constant after power-up
set_false_path -from [get_ports {tile_x_i* tile_y_i*}]
