# ============================================================================
# 2x1.mk : pair in X, 256-bit flits and AXI
# ============================================================================

TOP_CONFIGS     += 2x1
TOP_DEFINES_2x1 := +define+TB_NUM_X=2 +define+TB_NUM_Y=1 +define+TB_AXI_DATA_WIDTH=256 \
                   +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_RUNARGS_2x1 := +tile_period_ps=2903
TOP_TESTS_2x1   := smoke widths random_mixed
