# ============================================================================
# 3x2.mk : 64-bit AXI on 256-bit flits, slow tile clock
# ============================================================================

TOP_CONFIGS     += 3x2
TOP_DEFINES_3x2 := +define+TB_NUM_X=3 +define+TB_NUM_Y=2 +define+TB_AXI_DATA_WIDTH=64 \
                  +define+TB_VC_ESCAPE=2 +define+TB_BUF_PACKETS=8 +define+TB_AXI_ID_WIDTH=2 \
                  +define+TB_VC_ADAPTIVE=1
TOP_RUNARGS_3x2 := +tile_period_ps=5000
TOP_TESTS_3x2   := smoke widths slverr random_mixed
