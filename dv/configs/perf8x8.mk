# ============================================================================
# perf8x8.mk : default size with synchronous tile clocks, for perf
# ============================================================================

# Throughput runs leave the design's assertions out, which the simulator runs
# on a far slower engine; the CI tests run every configuration with them.
TOP_DEFINES_perf8x8 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+TB_TILE_SYNC=1 +define+SYNTHESIS
TOP_VFLAGS_perf8x8  := -O2
TOP_TESTS_perf8x8   := 
