# ============================================================================
# floorplan_pre.tcl : data pins only in the floorplan repair
# ============================================================================

# The reset trees are not buffered until placement, so their recovery and
# removal checks fail by tens of nanoseconds here. The asynchronous pins are
# left out of this step's repair, and floorplan_post.tcl takes the exception
# back before the constraints are written for the later steps.
set ::async_pins [all_registers -async_pins]
set_false_path -to $::async_pins
puts "floorplan: [llength $::async_pins] asynchronous pins left out of the repair"
