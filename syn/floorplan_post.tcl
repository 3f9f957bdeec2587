# ============================================================================
# floorplan_post.tcl : asynchronous pins timed again after the repair
# ============================================================================

# The pins are looked up again rather than taken from floorplan_pre.tcl,
# because the floorplan step deletes unused registers in between, and a
# deleted pin in the list makes the command fail.
unset_path_exceptions -to [all_registers -async_pins]
