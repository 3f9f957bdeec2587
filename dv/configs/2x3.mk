# ============================================================================
# 2x3.mk : 128-bit flits, 512-bit AXI, skewed clocks
# ============================================================================

TOP_CONFIGS     += 2x3
TOP_DEFINES_2x3 := +define+TB_NUM_X=2 +define+TB_NUM_Y=3 +define+TB_FLIT_WIDTH=128 \
                  +define+TB_AXI_DATA_WIDTH=512 +define+TB_VC_ADAPTIVE=2 +define+TB_VC_MCAST=2 \
                  +define+TB_BUF_PACKETS=3 +define+TB_LINK_STAGES=2
TOP_RUNARGS_2x3 := +tile_period_ps=2903
TOP_TESTS_2x3   := smoke widths same_id random_mixed
