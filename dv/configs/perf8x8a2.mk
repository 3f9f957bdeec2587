# ============================================================================
# perf8x8a2.mk : perf8x8 with two adaptive VCs and two shared packets
# ============================================================================

# A throughput variant for make perf PERF_CONFIG=perf8x8a2, kept out of CI
TOP_DEFINES_perf8x8a2 := +define+TB_NUM_X=8 +define+TB_NUM_Y=8 +define+TB_TILE_SYNC=1 +define+SYNTHESIS \
                      +define+TB_VC_ADAPTIVE=2 +define+TB_BUF_PACKETS=2
TOP_VFLAGS_perf8x8a2  := $(TOP_VFLAGS_perf8x8)
TOP_TESTS_perf8x8a2   :=
PERF_VARIANTS += perf8x8a2
