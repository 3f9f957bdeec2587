# ============================================================================
# tests_red.mk : in-network reduction tests per build, and its perf runs
# ============================================================================

# All-reduce of every tile, integer and FP32, streaming
TOP_TESTS_8x8 += red_allreduce_int red_allreduce_fp

# Group shapes, crossing trees, a stopped group, the root behind a held
# multicast, abort, a shared multicast index, bad inputs and single resets
TOP_TESTS_4x4 += red_rect red_sparse red_cross red_stall red_root_hold red_abort \
                 red_shared_index red_bad_input red_reset_net red_reset_tile

# Window, lanes and mismatches, and the registers, on 128-bit flits
TOP_TESTS_2x2 += red_window red_regs

# Harvested die, ring of seven (128-bit flits), one tile, odd torus (512-bit
# flits), and 16x16 with 128-bit flits (result in bands)
TOP_TESTS_8x8    += red_harvest
TOP_TESTS_1x7    += red_ring
TOP_TESTS_1x1    += red_single red_regs
TOP_TESTS_3x5    += red_odd
TOP_TESTS_16x16n += red_bands

# Groups of a build without a reduction engine
TOP_TESTS_5x1    += red_no_engine

# Figures only, for make perf
RED_PERF := $(foreach test,perf_red_latency perf_red_stream,$(TOP_DIR)/$(PERF_SYNC)/$(test).result)

perf: $(RED_PERF)
