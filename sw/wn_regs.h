// ============================================================================
// wn_regs.h : tile register offsets and fields
// ============================================================================

#ifndef WN_REGS_H
#define WN_REGS_H

// ----------------------------------------------------------------------------
// Register offsets
// ----------------------------------------------------------------------------

#define WN_REG_ID          0x000u
#define WN_REG_COORD       0x004u
#define WN_REG_SIZE        0x008u
#define WN_REG_DATELINE    0x00Cu
#define WN_REG_CONFIG      0x010u
#define WN_REG_HARVEST     0x014u
#define WN_REG_LOGICAL     0x018u
#define WN_REG_ERR_STATUS  0x020u
#define WN_REG_ERR_ADDR_LO 0x024u
#define WN_REG_ERR_ADDR_HI 0x028u
#define WN_REG_ERR_INFO    0x02Cu
#define WN_REG_IRQ_EN      0x030u
#define WN_REG_QOS_CTRL    0x040u
#define WN_REG_QOS_REQ     0x044u
#define WN_REG_QOS_RSP     0x048u
#define WN_REG_RED_STATUS  0x050u
#define WN_REG_RED_CAPTURE 0x054u
#define WN_REG_RED_DROPS   0x058u

#define WN_ID_VALUE        0x574E0100u

// ----------------------------------------------------------------------------
// Multicast table
// ----------------------------------------------------------------------------

#define WN_MC_ENTRIES      16u
#define WN_MC_MAP_WORDS    8u
#define WN_MC_TABLE        0x400u
#define WN_MC_STRIDE       0x040u

#define WN_MC_BASE_LO_OFS  0x00u
#define WN_MC_BASE_HI_OFS  0x04u
#define WN_MC_MASK_LO_OFS  0x08u
#define WN_MC_MASK_HI_OFS  0x0Cu
#define WN_MC_CTRL_OFS     0x10u
#define WN_MC_RECT_OFS     0x14u
#define WN_MC_MAP_OFS      0x20u

#define WN_MC_ENTRY(n)     (WN_MC_TABLE + WN_MC_STRIDE * (unsigned)(n))
#define WN_REG_MC_BASE_LO(n) (WN_MC_ENTRY(n) + WN_MC_BASE_LO_OFS)
#define WN_REG_MC_BASE_HI(n) (WN_MC_ENTRY(n) + WN_MC_BASE_HI_OFS)
#define WN_REG_MC_MASK_LO(n) (WN_MC_ENTRY(n) + WN_MC_MASK_LO_OFS)
#define WN_REG_MC_MASK_HI(n) (WN_MC_ENTRY(n) + WN_MC_MASK_HI_OFS)
#define WN_REG_MC_CTRL(n)    (WN_MC_ENTRY(n) + WN_MC_CTRL_OFS)
#define WN_REG_MC_RECT(n)    (WN_MC_ENTRY(n) + WN_MC_RECT_OFS)
#define WN_REG_MC_MAP(n, w)  (WN_MC_ENTRY(n) + WN_MC_MAP_OFS + 4u * (unsigned)(w))

// ----------------------------------------------------------------------------
// Reduction groups
// ----------------------------------------------------------------------------

#define WN_RED_GROUPS      4u
#define WN_RED_TABLE       0x080u
#define WN_RED_STRIDE      0x020u

#define WN_RED_CTRL_OFS    0x00u
#define WN_RED_ROOT_OFS    0x04u
#define WN_RED_BASE_LO_OFS 0x08u
#define WN_RED_BASE_HI_OFS 0x0Cu
#define WN_RED_MASK_LO_OFS 0x10u
#define WN_RED_MASK_HI_OFS 0x14u
#define WN_RED_ROLE_OFS    0x18u
#define WN_RED_COUNT_OFS   0x1Cu

#define WN_RED_GROUP(g)       (WN_RED_TABLE + WN_RED_STRIDE * (unsigned)(g))
#define WN_REG_RED_CTRL(g)    (WN_RED_GROUP(g) + WN_RED_CTRL_OFS)
#define WN_REG_RED_ROOT(g)    (WN_RED_GROUP(g) + WN_RED_ROOT_OFS)
#define WN_REG_RED_BASE_LO(g) (WN_RED_GROUP(g) + WN_RED_BASE_LO_OFS)
#define WN_REG_RED_BASE_HI(g) (WN_RED_GROUP(g) + WN_RED_BASE_HI_OFS)
#define WN_REG_RED_MASK_LO(g) (WN_RED_GROUP(g) + WN_RED_MASK_LO_OFS)
#define WN_REG_RED_MASK_HI(g) (WN_RED_GROUP(g) + WN_RED_MASK_HI_OFS)
#define WN_REG_RED_ROLE(g)    (WN_RED_GROUP(g) + WN_RED_ROLE_OFS)
#define WN_REG_RED_COUNT(g)   (WN_RED_GROUP(g) + WN_RED_COUNT_OFS)

// ----------------------------------------------------------------------------
// Fields, as shift and in-place mask
// ----------------------------------------------------------------------------

#define WN_COORD_X_SHIFT            0u
#define WN_COORD_X_MASK             0x0000000Fu
#define WN_COORD_Y_SHIFT            8u
#define WN_COORD_Y_MASK             0x00000F00u

#define WN_SIZE_NUM_X_SHIFT         0u
#define WN_SIZE_NUM_X_MASK          0x0000001Fu
#define WN_SIZE_NUM_Y_SHIFT         8u
#define WN_SIZE_NUM_Y_MASK          0x00001F00u

#define WN_DATELINE_X_PLUS_SHIFT    0u
#define WN_DATELINE_X_PLUS_MASK     0x0000000Fu
#define WN_DATELINE_X_MINUS_SHIFT   4u
#define WN_DATELINE_X_MINUS_MASK    0x000000F0u
#define WN_DATELINE_Y_PLUS_SHIFT    8u
#define WN_DATELINE_Y_PLUS_MASK     0x00000F00u
#define WN_DATELINE_Y_MINUS_SHIFT   12u
#define WN_DATELINE_Y_MINUS_MASK    0x0000F000u

#define WN_CONFIG_FLIT_SHIFT        0u
#define WN_CONFIG_FLIT_MASK         0x00000003u
#define WN_CONFIG_FLIT_128          0u
#define WN_CONFIG_FLIT_256          1u
#define WN_CONFIG_FLIT_512          2u
#define WN_CONFIG_VC_ADAPTIVE_SHIFT 2u
#define WN_CONFIG_VC_ADAPTIVE_MASK  0x0000000Cu
#define WN_CONFIG_VC_ESCAPE_SHIFT   4u
#define WN_CONFIG_VC_ESCAPE_MASK    0x00000030u
#define WN_CONFIG_VC_MCAST_SHIFT    6u
#define WN_CONFIG_VC_MCAST_MASK     0x000000C0u
#define WN_CONFIG_BUF_PACKETS_SHIFT 8u
#define WN_CONFIG_BUF_PACKETS_MASK  0x00000F00u
#define WN_CONFIG_LINK_STAGES_SHIFT 12u
#define WN_CONFIG_LINK_STAGES_MASK  0x00003000u
#define WN_CONFIG_TILE_SYNC_SHIFT   14u
#define WN_CONFIG_TILE_SYNC_MASK    0x00004000u

#define WN_HARVEST_COLUMNS_SHIFT    0u
#define WN_HARVEST_COLUMNS_MASK     0x0000FFFFu
#define WN_HARVEST_ROWS_SHIFT       16u
#define WN_HARVEST_ROWS_MASK        0xFFFF0000u

#define WN_LOGICAL_X_SHIFT          0u
#define WN_LOGICAL_X_MASK           0x0000000Fu
#define WN_LOGICAL_Y_SHIFT          8u
#define WN_LOGICAL_Y_MASK           0x00000F00u
#define WN_LOGICAL_NUM_X_SHIFT      16u
#define WN_LOGICAL_NUM_X_MASK       0x001F0000u
#define WN_LOGICAL_NUM_Y_SHIFT      24u
#define WN_LOGICAL_NUM_Y_MASK       0x1F000000u

#define WN_ERR_DECODE               0x00000001u
#define WN_ERR_MCAST_READ           0x00000002u
#define WN_ERR_RESP                 0x00000004u
#define WN_ERR_NET_RESET            0x00000008u
#define WN_ERR_ALL                  0x0000000Fu
#define WN_ERR_MAP_INVALID          0x00000010u
#define WN_ERR_RED                  0x00000020u

#define WN_IRQ_EN_ALL               0x0000003Fu
#define WN_IRQ_EN_RESET             0x00000010u

#define WN_ERR_INFO_ID_SHIFT        0u
#define WN_ERR_INFO_ID_MASK         0x0000FFFFu
#define WN_ERR_INFO_WRITE_SHIFT     16u
#define WN_ERR_INFO_WRITE_MASK      0x00010000u
#define WN_ERR_INFO_RESP_SHIFT      18u
#define WN_ERR_INFO_RESP_MASK       0x000C0000u

#define WN_QOS_CTRL_REQ_EN_SHIFT    0u
#define WN_QOS_CTRL_REQ_EN_MASK     0x00000001u
#define WN_QOS_CTRL_RSP_EN_SHIFT    1u
#define WN_QOS_CTRL_RSP_EN_MASK     0x00000002u
#define WN_QOS_CTRL_THRESH_SHIFT    8u
#define WN_QOS_CTRL_THRESH_MASK     0x00000F00u

#define WN_QOS_RATE_SHIFT           0u
#define WN_QOS_RATE_MASK            0x000001FFu
#define WN_QOS_DEPTH_SHIFT          16u
#define WN_QOS_DEPTH_MASK           0x00FF0000u

#define WN_MC_CTRL_ENABLE_SHIFT     0u
#define WN_MC_CTRL_ENABLE_MASK      0x00000001u
#define WN_MC_CTRL_RECT_SHIFT       1u
#define WN_MC_CTRL_RECT_MASK        0x00000002u

#define WN_MC_RECT_X0_SHIFT         0u
#define WN_MC_RECT_X0_MASK          0x0000000Fu
#define WN_MC_RECT_Y0_SHIFT         4u
#define WN_MC_RECT_Y0_MASK          0x000000F0u
#define WN_MC_RECT_X1_SHIFT         8u
#define WN_MC_RECT_X1_MASK          0x00000F00u
#define WN_MC_RECT_Y1_SHIFT         12u
#define WN_MC_RECT_Y1_MASK          0x0000F000u

#define WN_RED_ERR_GEN              0x00000001u
#define WN_RED_ERR_ROOT             0x00000002u
#define WN_RED_ERR_SLOT             0x00000004u
#define WN_RED_ERR_MISMATCH         0x00000008u
#define WN_RED_ERR_REFUSED          0x00000010u
#define WN_RED_ERR_LANE             0x00000020u
#define WN_RED_ERR_ALL              0x0000003Fu

#define WN_RED_CAPTURE_GROUP_SHIFT  0u
#define WN_RED_CAPTURE_GROUP_MASK   0x00000003u
#define WN_RED_CAPTURE_FAULT_SHIFT  2u
#define WN_RED_CAPTURE_FAULT_MASK   0x0000001Cu
#define WN_RED_CAPTURE_SEQ_SHIFT    8u
#define WN_RED_CAPTURE_SEQ_MASK     0x0000FF00u
#define WN_RED_CAPTURE_X_SHIFT      16u
#define WN_RED_CAPTURE_X_MASK       0x000F0000u
#define WN_RED_CAPTURE_Y_SHIFT      20u
#define WN_RED_CAPTURE_Y_MASK       0x00F00000u
#define WN_RED_CAPTURE_VALID_SHIFT  31u
#define WN_RED_CAPTURE_VALID_MASK   0x80000000u

#define WN_RED_DROPS_COUNT_SHIFT    0u
#define WN_RED_DROPS_COUNT_MASK     0x0000FFFFu

#define WN_RED_CTRL_ENABLE_SHIFT    0u
#define WN_RED_CTRL_ENABLE_MASK     0x00000001u
#define WN_RED_CTRL_OP_SHIFT        1u
#define WN_RED_CTRL_OP_MASK         0x00000002u
#define WN_RED_CTRL_OP_INT          0u
#define WN_RED_CTRL_OP_FP32         1u
#define WN_RED_CTRL_PRIO_SHIFT      2u
#define WN_RED_CTRL_PRIO_MASK       0x00000004u
#define WN_RED_CTRL_MC_INDEX_SHIFT  4u
#define WN_RED_CTRL_MC_INDEX_MASK   0x000000F0u
#define WN_RED_CTRL_GEN_SHIFT       8u
#define WN_RED_CTRL_GEN_MASK        0x00000300u
#define WN_RED_CTRL_ACTIVE_SHIFT    16u
#define WN_RED_CTRL_ACTIVE_MASK     0x00010000u

#define WN_RED_ROOT_X_SHIFT         0u
#define WN_RED_ROOT_X_MASK          0x0000000Fu
#define WN_RED_ROOT_Y_SHIFT         8u
#define WN_RED_ROOT_Y_MASK          0x00000F00u

#define WN_RED_ROLE_NODE_SHIFT      0u
#define WN_RED_ROLE_NODE_MASK       0x00000001u
#define WN_RED_ROLE_MEMBER_SHIFT    1u
#define WN_RED_ROLE_MEMBER_MASK     0x00000002u
#define WN_RED_ROLE_ROOT_SHIFT      2u
#define WN_RED_ROLE_ROOT_MASK       0x00000004u
#define WN_RED_ROLE_PARENT_SHIFT    4u
#define WN_RED_ROLE_PARENT_MASK     0x00000070u
#define WN_RED_ROLE_INPUTS_SHIFT    8u
#define WN_RED_ROLE_INPUTS_MASK     0x00000700u

#define WN_RED_COUNT_SEQ_SHIFT      0u
#define WN_RED_COUNT_SEQ_MASK       0x000000FFu
#define WN_RED_COUNT_DONE_SHIFT     8u
#define WN_RED_COUNT_DONE_MASK      0x0000FF00u
#define WN_RED_COUNT_REFUSED_SHIFT  16u
#define WN_RED_COUNT_REFUSED_MASK   0xFFFF0000u

// Router ports, as RED_ROLE.PARENT gives them
#define WN_PORT_LOCAL               0u
#define WN_PORT_EAST                1u
#define WN_PORT_WEST                2u
#define WN_PORT_NORTH               3u
#define WN_PORT_SOUTH               4u

// Field value from a register word, and a register word from a field value
#define WN_FIELD_GET(word, field) (((word) & field##_MASK) >> field##_SHIFT)
#define WN_FIELD_SET(value, field) (((unsigned)(value) << field##_SHIFT) & field##_MASK)

#endif
