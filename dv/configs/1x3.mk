# ============================================================================
# 1x3.mk : column of three, 128-bit AXI, fast tile clock
# ============================================================================

TOP_CONFIGS     += 1x3
TOP_DEFINES_1x3 := +define+TB_NUM_X=1 +define+TB_NUM_Y=3 +define+TB_AXI_DATA_WIDTH=128 \
                  +define+TB_LINK_STAGES=1 +define+TB_BUF_PACKETS=4 \
                  +define+TB_VC_ADAPTIVE=1
TOP_RUNARGS_1x3 := +tile_period_ps=1300
TOP_TESTS_1x3   := smoke widths random_mixed
