# ============================================================================
# 5x1.mk : ring in X, no multicast VCs, fast tile clock
# ============================================================================

TOP_CONFIGS     += 5x1
TOP_DEFINES_5x1 := +define+TB_NUM_X=5 +define+TB_NUM_Y=1 +define+TB_FLIT_WIDTH=128 \
                  +define+TB_AXI_DATA_WIDTH=256 +define+TB_VC_ESCAPE=2 +define+TB_VC_MCAST=0 \
                  +define+TB_LINK_STAGES=1 +define+TB_AXI_ID_WIDTH=4 \
                  +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_RUNARGS_5x1 := +tile_period_ps=1500
TOP_TESTS_5x1   := smoke widths reorder backpressure random_uniform random_mixed regs_short
