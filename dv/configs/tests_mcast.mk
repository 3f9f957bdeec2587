# ============================================================================
# tests_mcast.mk : multicast tests per configuration
# ============================================================================

MCAST_TESTS := mcast_directed mcast_random mcast_dateline mcast_storm

TOP_TESTS_2x2   += $(MCAST_TESTS)
TOP_TESTS_2x2   += mcast_overlap
TOP_TESTS_1x7   += $(MCAST_TESTS)
TOP_TESTS_7x1   += $(MCAST_TESTS)
TOP_TESTS_4x3   += $(MCAST_TESTS)
TOP_TESTS_3x5   += $(MCAST_TESTS)
TOP_TESTS_4x4   += $(MCAST_TESTS) mcast_broadcast mcast_hold
TOP_TESTS_8x8   += mcast_random_short mcast_broadcast mcast_hold_short
TOP_TESTS_16x16 += mcast_random_wide

# Windows of a build without multicast VCs
TOP_TESTS_5x1   += mcast_no_vc

# Link monitor
TOP_SV += $(ROOT)/dv/tb/tb_link_monitor.sv

