# ============================================================================
# 7x1.mk : ring of seven in X
# ============================================================================

TOP_CONFIGS     += 7x1
TOP_DEFINES_7x1 := +define+TB_NUM_X=7 +define+TB_NUM_Y=1 +define+TB_TILE_SYNC=1 \
                   +define+TB_AXI_DATA_WIDTH=128 +define+TB_LINK_STAGES=1 \
                   +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_TESTS_7x1   := smoke random_uniform
