# ============================================================================
# 1x7.mk : ring of seven, 128-bit flits, 64-bit AXI
# ============================================================================

TOP_DEFINES_1x7 := +define+TB_NUM_X=1 +define+TB_NUM_Y=7 +define+TB_FLIT_WIDTH=128 \
                  +define+TB_AXI_DATA_WIDTH=64 +define+TB_LINK_STAGES=1 +define+TB_BUF_PACKETS=3 \
                  +define+TB_AXI_ID_WIDTH=8 +define+TB_AXI_ADDR_WIDTH=48 \
                  +define+TB_LOCAL_ADDR_WIDTH=20 +define+TB_NET_BASE_BIT=47 \
                  +define+TB_VC_ADAPTIVE=1
TOP_TESTS_1x7   := power_on smoke bursts strobes narrow fixed_long multi_packet decerr slverr reorder same_id backpressure reset random_uniform random_hotspot random_mixed err_capture w_early
