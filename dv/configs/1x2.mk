# ============================================================================
# 1x2.mk : pair in Y, 64-bit AXI on 512-bit flits
# ============================================================================

TOP_CONFIGS     += 1x2
TOP_DEFINES_1x2 := +define+TB_NUM_X=1 +define+TB_NUM_Y=2 +define+TB_FLIT_WIDTH=512 \
                  +define+TB_AXI_DATA_WIDTH=64 +define+TB_VC_ADAPTIVE=2 +define+TB_LINK_STAGES=2
TOP_TESTS_1x2   := smoke widths random_mixed
