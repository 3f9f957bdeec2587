# ============================================================================
# 2x2.mk : two-wide torus with doubled links
# ============================================================================

TOP_DEFINES_2x2 := +define+TB_NUM_X=2 +define+TB_NUM_Y=2 +define+TB_FLIT_WIDTH=128 \
                  +define+TB_AXI_DATA_WIDTH=128 +define+TB_VC_ADAPTIVE=2 +define+TB_BUF_PACKETS=4 \
                  +define+TB_TARG_OUTSTANDING=4 +define+TB_AXI_ID_WIDTH=3 \
                  +define+TB_AXI_ADDR_WIDTH=36 +define+TB_LOCAL_ADDR_WIDTH=16
TOP_TESTS_2x2   := power_on smoke bursts strobes narrow fixed_long multi_packet decerr slverr reorder same_id backpressure reset random_uniform random_transpose random_hotspot random_neighbour random_mixed regs qos_rate err_capture w_early mcast_table_change qos_tile_reset reset_open_time
