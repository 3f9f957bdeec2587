// ============================================================================
// reg_map.h : tile register map as the interface specification gives it
// ============================================================================

#ifndef REG_MAP_H
#define REG_MAP_H

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------

#define REG_ID          0x000u
#define REG_COORD       0x004u
#define REG_SIZE        0x008u
#define REG_DATELINE    0x00Cu
#define REG_CONFIG      0x010u
#define REG_HARVEST     0x014u
#define REG_LOGICAL     0x018u
#define REG_ERR_STATUS  0x020u
#define REG_ERR_ADDR_LO 0x024u
#define REG_ERR_ADDR_HI 0x028u
#define REG_ERR_INFO    0x02Cu
#define REG_IRQ_EN      0x030u
#define REG_QOS_CTRL    0x040u
#define REG_QOS_REQ     0x044u
#define REG_QOS_RSP     0x048u

#define REG_MC_ENTRIES  16u
#define REG_MC_WORDS    8u
#define REG_MC_BASE_LO(n) (0x400u + 0x40u * (unsigned)(n))
#define REG_MC_BASE_HI(n) (0x404u + 0x40u * (unsigned)(n))
#define REG_MC_MASK_LO(n) (0x408u + 0x40u * (unsigned)(n))
#define REG_MC_MASK_HI(n) (0x40Cu + 0x40u * (unsigned)(n))
#define REG_MC_CTRL(n)    (0x410u + 0x40u * (unsigned)(n))
#define REG_MC_RECT(n)    (0x414u + 0x40u * (unsigned)(n))
#define REG_MC_MAP(n, w)  (0x420u + 0x40u * (unsigned)(n) + 4u * (unsigned)(w))

// ----------------------------------------------------------------------------
// Values and fields, masks in place
// ----------------------------------------------------------------------------

#define REG_ID_VALUE          0x574E0100u

#define REG_COORD_X           0x0000000Fu
#define REG_COORD_Y           0x00000F00u
#define REG_SIZE_NUM_X        0x0000001Fu
#define REG_SIZE_NUM_Y        0x00001F00u
#define REG_DATELINE_X_PLUS   0x0000000Fu
#define REG_DATELINE_X_MINUS  0x000000F0u
#define REG_DATELINE_Y_PLUS   0x00000F00u
#define REG_DATELINE_Y_MINUS  0x0000F000u
#define REG_CONFIG_FLIT       0x00000003u
#define REG_CONFIG_VC_ADAPT   0x0000000Cu
#define REG_CONFIG_VC_ESCAPE  0x00000030u
#define REG_CONFIG_VC_MCAST   0x000000C0u
#define REG_CONFIG_BUF        0x00000F00u
#define REG_CONFIG_LINKS      0x00003000u
#define REG_CONFIG_TILE_SYNC  0x00004000u

#define REG_ERR_DECODE        0x00000001u
#define REG_ERR_MCAST_READ    0x00000002u
#define REG_ERR_RESP          0x00000004u
#define REG_ERR_NET_RESET     0x00000008u
#define REG_ERR_MAP_INVALID   0x00000010u
#define REG_ERR_INFO_ID       0x0000FFFFu
#define REG_ERR_INFO_WRITE    0x00010000u
#define REG_ERR_INFO_RESP     0x000C0000u

#define REG_IRQ_EN_ALL        0x0000000Fu
#define REG_IRQ_EN_MASK       0x0000003Fu
#define REG_IRQ_EN_RESET      0x00000010u
#define REG_HARVEST_X         0x0000FFFFu
#define REG_HARVEST_Y         0xFFFF0000u
#define REG_LOGICAL_X         0x0000000Fu
#define REG_LOGICAL_Y         0x00000F00u
#define REG_LOGICAL_COLUMNS   0x001F0000u
#define REG_LOGICAL_ROWS      0x1F000000u
#define REG_QOS_CTRL_REQ_EN   0x00000001u
#define REG_QOS_CTRL_RSP_EN   0x00000002u
#define REG_QOS_CTRL_THRESH   0x00000F00u
#define REG_QOS_CTRL_RESET    0x00000800u
#define REG_QOS_RATE          0x000001FFu
#define REG_QOS_DEPTH         0x00FF0000u
#define REG_QOS_RESET         0x00200100u

#define REG_MC_CTRL_ENABLE    0x00000001u
#define REG_MC_CTRL_RECT      0x00000002u
#define REG_MC_RECT_X0        0x0000000Fu
#define REG_MC_RECT_Y0        0x000000F0u
#define REG_MC_RECT_X1        0x00000F00u
#define REG_MC_RECT_Y1        0x0000F000u

#endif
