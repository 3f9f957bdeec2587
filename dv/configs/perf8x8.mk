# ============================================================================
# perf8x8.mk : default size with synchronous tile clocks, for perf
# ============================================================================

TOP_DEFINES_perf8x8 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+TB_TILE_SYNC=1
TOP_TESTS_perf8x8   := 
