# ============================================================================
# 16x16.mk : largest torus, short runs
# ============================================================================

# Without the model optimisation this build ran past 18 processor minutes
# unfinished, where it takes about 12 with it. At -O1 it ran past 8 processor
# minutes and 8.7 GB unfinished, so it keeps -O2.
TOP_DEFINES_16x16 := +define+TB_NUM_X=16 +define+TB_NUM_Y=16 +define+TB_AXI_DATA_WIDTH=256 \
                  +define+TB_TILE_SYNC=1
TOP_VFLAGS_16x16  := -O2
# The unicast random traffic of this build runs inside mcast_random_wide, so
# that the build pays for its reset, register checks and drain once
TOP_TESTS_16x16   :=
