# ============================================================================
# 4x4.mk : quick torus, synchronous tile clocks, 16-bit local space
# ============================================================================

TOP_DEFINES_4x4 := +define+TB_NUM_X=4 +define+TB_NUM_Y=4 +define+TB_TILE_SYNC=1 \
                  +define+TB_AXI_ID_WIDTH=4 +define+TB_AXI_ADDR_WIDTH=32 \
                  +define+TB_LOCAL_ADDR_WIDTH=16
TOP_TESTS_4x4   := smoke strobes narrow decerr slverr reorder same_id reset random_uniform random_transpose qos_rate qos_off qos_priority qos_priority_load
