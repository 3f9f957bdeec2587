# ============================================================================
# 1x4.mk : column of four, 256-bit AXI on 512-bit flits
# ============================================================================

TOP_CONFIGS     += 1x4
TOP_DEFINES_1x4 := +define+TB_NUM_X=1 +define+TB_NUM_Y=4 +define+TB_FLIT_WIDTH=512 \
                  +define+TB_AXI_DATA_WIDTH=256 +define+TB_LINK_STAGES=1 \
                  +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_RUNARGS_1x4 := +tile_period_ps=2500
TOP_TESTS_1x4   := smoke widths random_mixed
