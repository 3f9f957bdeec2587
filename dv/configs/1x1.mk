# ============================================================================
# 1x1.mk : single tile addressing itself
# ============================================================================

TOP_DEFINES_1x1 := +define+TB_NUM_X=1 +define+TB_NUM_Y=1 +define+TB_TILE_SYNC=1 \
                  +define+TB_TARG_OUTSTANDING=32 +define+TB_AXI_ID_WIDTH=16 \
                  +define+TB_AXI_ADDR_WIDTH=64 +define+TB_LOCAL_ADDR_WIDTH=32 \
                  +define+TB_NET_BASE_BIT=63
TOP_TESTS_1x1   := power_on smoke bursts strobes narrow fixed_long multi_packet decerr slverr same_id backpressure reset random_mixed regs
