# ============================================================================
# 8x8.mk : default configuration, asynchronous tile clocks
# ============================================================================

TOP_DEFINES_8x8 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8
TOP_TESTS_8x8   := power_on smoke reorder random_short random_full
