# ============================================================================
# perf8x8async.mk : default configuration, asynchronous tile clocks, for perf
# ============================================================================

TOP_DEFINES_perf8x8async := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+SYNTHESIS
TOP_VFLAGS_perf8x8async  := $(TOP_VFLAGS_perf8x8)

# The harness gives each clock whole picoseconds per half period, so 300 MHz
# runs at 3,334 ps. That is the slow side of 3,333 ps and not a multiple of
# half the network period, so the phase of the two clocks drifts over a run.
TOP_RUNARGS_perf8x8async := +tile_period_ps=3334
TOP_TESTS_perf8x8async   :=
