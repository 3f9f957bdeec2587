# ============================================================================
# perf8x8a1.mk : perf8x8 with one adaptive VC and two shared packets
# ============================================================================

# The default before the second adaptive VC, for make perf PERF_CONFIG=perf8x8a1,
# kept out of CI
TOP_DEFINES_perf8x8a1 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+TB_TILE_SYNC=1 +define+SYNTHESIS \
                         +define+TB_VC_ADAPTIVE=1 +define+TB_BUF_PACKETS=2
TOP_VFLAGS_perf8x8a1  := $(TOP_VFLAGS_perf8x8)
TOP_TESTS_perf8x8a1   :=
PERF_VARIANTS += perf8x8a1
