# ============================================================================
# tests_reset.mk : single-domain reset tests
# ============================================================================

RESET_TESTS := reset_tile_init reset_tile_targ reset_net

# reset_open_time in the 2x2 list runs the stimulus of reset_response_crossing
# with the port opening judged, so that test runs by hand only
TOP_TESTS_2x2 += $(RESET_TESTS) reset_first_access reset_mid_packet reset_held_response \
                 reset_slow_target reset_stale_write reset_long_hold
TOP_TESTS_4x4 += $(RESET_TESTS) reset_first_access reset_mid_packet
TOP_TESTS_1x7 += $(RESET_TESTS)
