# ============================================================================
# 3x1.mk : ring of three, 128-bit AXI on 512-bit flits
# ============================================================================

TOP_CONFIGS     += 3x1
TOP_DEFINES_3x1 := +define+TB_NUM_X=3 +define+TB_NUM_Y=1 +define+TB_FLIT_WIDTH=512 \
                  +define+TB_AXI_DATA_WIDTH=128 +define+TB_VC_MCAST=0 +define+TB_BUF_PACKETS=3 \
                  +define+TB_VC_ADAPTIVE=1
TOP_RUNARGS_3x1 := +tile_period_ps=1777
TOP_TESTS_3x1   := smoke widths random_mixed
