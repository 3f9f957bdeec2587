# ============================================================================
# tests_harvest.mk : disabled rows and columns on the existing builds
# ============================================================================

TOP_TESTS_8x8 += harvest_unicast harvest_mcast harvest_reset
TOP_TESTS_4x4 += harvest_hole harvest_rows harvest_invalid
TOP_TESTS_3x5 += harvest_narrow
TOP_TESTS_1x7 += harvest_line harvest_all_off
TOP_TESTS_2x2 += harvest_all_off

# Straps changed while every reset is asserted, to every tile disabled and to
# one column, then back to zero, and every column disabled from time zero
TOP_TESTS_2x2 += harvest_straps harvest_straps_line harvest_all_off_x
TOP_TESTS_5x1 += harvest_straps harvest_straps_line harvest_all_off harvest_all_off_x

# Zero-load latency and broadcast link counts on the throughput builds are
# checked, and the uniform throughput is a figure only
HARVEST_TESTS := perf_harvest_latency perf_harvest_broadcast perf_harvest_uniform
HARVEST_PERF  := $(foreach test,$(HARVEST_TESTS),$(TOP_DIR)/$(PERF_CONFIG)/$(test).result)
HARVEST_SYNC  := $(foreach test,$(HARVEST_TESTS),$(TOP_DIR)/$(PERF_SYNC)/$(test).result)

test-top: $(HARVEST_PERF)
perf: $(HARVEST_SYNC)
