# ============================================================================
# 4x3.mk : three-row torus with unequal multicast halves
# ============================================================================

TOP_CONFIGS     += 4x3
TOP_DEFINES_4x3 := +define+TB_NUM_X=4 +define+TB_NUM_Y=3 +define+TB_TILE_SYNC=1 \
                   +define+TB_FLIT_WIDTH=128 +define+TB_LOCAL_ADDR_WIDTH=16 \
                   +define+TB_AXI_ADDR_WIDTH=32 \
                   +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_TESTS_4x3   := smoke random_uniform
