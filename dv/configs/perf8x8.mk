# ============================================================================
# perf8x8.mk : default size with synchronous tile clocks, for perf
# ============================================================================

# Throughput runs leave the design's assertions out, which the simulator runs
# on a far slower engine; the CI tests run every configuration with them.
TOP_DEFINES_perf8x8 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+TB_TILE_SYNC=1 +define+SYNTHESIS

# X assignments take their fastest value here. Every log stayed the same, and
# the short throughput runs were 7 to 14 % faster. Registers still start
# random, and the functional builds keep a random value for every X assignment.
TOP_VFLAGS_perf8x8  := -O2 --x-assign fast
TOP_TESTS_perf8x8   := 
