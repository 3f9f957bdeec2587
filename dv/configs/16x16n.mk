# ============================================================================
# 16x16n.mk : largest torus with 128-bit flits, for the reduction bands
# ============================================================================

# A multicast copy of a 16-wide array carries one row with 128-bit flits, so
# the result of a column group leaves the root in one band per row. Built as
# 16x16 is: synchronous tile clocks, -O2 and no port checkers.
TOP_CONFIGS         += 16x16n
TOP_NO_CHECKERS     += 16x16n
TOP_DEFINES_16x16n  := +define+TB_NUM_X=16 +define+TB_NUM_Y=16 +define+TB_FLIT_WIDTH=128 \
                       +define+TB_AXI_DATA_WIDTH=256 +define+TB_TILE_SYNC=1
TOP_VFLAGS_16x16n   := -O2
TOP_TESTS_16x16n    :=
