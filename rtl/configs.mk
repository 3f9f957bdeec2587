# ============================================================================
# configs.mk : shipped build configurations
# ============================================================================

# Each build is a set of defines for wn_build_pkg. Together they cover 128-
# and 512-bit flits, one and two VCs per class, two to eight shared packets,
# every link stage count, every AXI width, sizes 1 and 2, both clock modes,
# and a request network without multicast VCs (5x1).

CONFIGS := default 4x4 1x7 3x5 16x16 2x2 1x1 5x1

CFG_default :=
CFG_4x4     := -DWN_NUM_X=4 -DWN_NUM_Y=4 -DWN_TILE_SYNC=1
CFG_1x7     := -DWN_NUM_X=1 -DWN_NUM_Y=7 -DWN_FLIT_WIDTH=128 -DWN_AXI_DATA_WIDTH=64 \
               -DWN_LINK_STAGES=1 -DWN_BUF_PACKETS=3 -DWN_VC_ADAPTIVE=1
CFG_3x5     := -DWN_NUM_X=3 -DWN_NUM_Y=5 -DWN_FLIT_WIDTH=512 -DWN_VC_ADAPTIVE=2 \
               -DWN_VC_ESCAPE=2 -DWN_VC_MCAST=2 -DWN_BUF_PACKETS=8 -DWN_LINK_STAGES=2
CFG_16x16   := -DWN_NUM_X=16 -DWN_NUM_Y=16 -DWN_AXI_DATA_WIDTH=256 -DWN_TILE_SYNC=1
CFG_2x2     := -DWN_NUM_X=2 -DWN_NUM_Y=2 -DWN_FLIT_WIDTH=128 -DWN_AXI_DATA_WIDTH=128 \
               -DWN_VC_ADAPTIVE=2 -DWN_BUF_PACKETS=4 -DWN_TARG_OUTSTANDING=4
CFG_1x1     := -DWN_NUM_X=1 -DWN_NUM_Y=1 -DWN_TILE_SYNC=1 -DWN_TARG_OUTSTANDING=32
CFG_5x1     := -DWN_NUM_X=5 -DWN_NUM_Y=1 -DWN_FLIT_WIDTH=128 -DWN_AXI_DATA_WIDTH=256 \
               -DWN_VC_ESCAPE=2 -DWN_VC_MCAST=0 -DWN_LINK_STAGES=1 \
               -DWN_VC_ADAPTIVE=1 -DWN_BUF_PACKETS=2
