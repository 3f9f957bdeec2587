# ============================================================================
# floorplan_post.tcl : asynchronous pins timed again after the repair
# ============================================================================

unset_path_exceptions -to $::async_pins
