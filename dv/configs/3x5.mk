# ============================================================================
# 3x5.mk : odd torus, 512-bit flits, two VCs per class
# ============================================================================

TOP_DEFINES_3x5 := +define+TB_NUM_X=3 +define+TB_NUM_Y=5 +define+TB_FLIT_WIDTH=512 \
                  +define+TB_VC_ADAPTIVE=2 +define+TB_VC_ESCAPE=2 +define+TB_VC_MCAST=2 \
                  +define+TB_BUF_PACKETS=8 +define+TB_LINK_STAGES=2 +define+TB_AXI_ID_WIDTH=5
TOP_TESTS_3x5   := smoke narrow fixed_long multi_packet decerr slverr reorder backpressure random_neighbour random_mixed regs_short random_full err_capture
