// ============================================================================
// wn_regs_lookup.c : register header values for the testbench
// ============================================================================

#include <string.h>

#include "wn_regs.h"

// The simulator may build this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// ----------------------------------------------------------------------------
// Lookup by name
// ----------------------------------------------------------------------------

struct wn_named_value {
  const char *name;
  unsigned    value;
};

static const struct wn_named_value wn_values[] = {
    {"ID",                   WN_REG_ID},
    {"COORD",                WN_REG_COORD},
    {"SIZE",                 WN_REG_SIZE},
    {"DATELINE",             WN_REG_DATELINE},
    {"CONFIG",               WN_REG_CONFIG},
    {"HARVEST",              WN_REG_HARVEST},
    {"LOGICAL",              WN_REG_LOGICAL},
    {"ERR_STATUS",           WN_REG_ERR_STATUS},
    {"ERR_ADDR_LO",          WN_REG_ERR_ADDR_LO},
    {"ERR_ADDR_HI",          WN_REG_ERR_ADDR_HI},
    {"ERR_INFO",             WN_REG_ERR_INFO},
    {"IRQ_EN",               WN_REG_IRQ_EN},
    {"QOS_CTRL",             WN_REG_QOS_CTRL},
    {"QOS_REQ",              WN_REG_QOS_REQ},
    {"QOS_RSP",              WN_REG_QOS_RSP},
    {"ID_VALUE",             WN_ID_VALUE},
    {"COORD_X",              WN_FIELD_SET(0xFu, WN_COORD_X)},
    {"COORD_Y",              WN_FIELD_SET(0xFu, WN_COORD_Y)},
    {"SIZE_NUM_X",           WN_FIELD_SET(0x1Fu, WN_SIZE_NUM_X)},
    {"SIZE_NUM_Y",           WN_FIELD_SET(0x1Fu, WN_SIZE_NUM_Y)},
    {"DATELINE_X_PLUS",      WN_FIELD_SET(0xFu, WN_DATELINE_X_PLUS)},
    {"DATELINE_X_MINUS",     WN_FIELD_SET(0xFu, WN_DATELINE_X_MINUS)},
    {"DATELINE_Y_PLUS",      WN_FIELD_SET(0xFu, WN_DATELINE_Y_PLUS)},
    {"DATELINE_Y_MINUS",     WN_FIELD_SET(0xFu, WN_DATELINE_Y_MINUS)},
    {"CONFIG_FLIT",          WN_FIELD_SET(0x3u, WN_CONFIG_FLIT)},
    {"CONFIG_VC_ADAPTIVE",   WN_FIELD_SET(0x3u, WN_CONFIG_VC_ADAPTIVE)},
    {"CONFIG_VC_ESCAPE",     WN_FIELD_SET(0x3u, WN_CONFIG_VC_ESCAPE)},
    {"CONFIG_VC_MCAST",      WN_FIELD_SET(0x3u, WN_CONFIG_VC_MCAST)},
    {"CONFIG_BUF_PACKETS",   WN_FIELD_SET(0xFu, WN_CONFIG_BUF_PACKETS)},
    {"CONFIG_LINK_STAGES",   WN_FIELD_SET(0x3u, WN_CONFIG_LINK_STAGES)},
    {"CONFIG_TILE_SYNC",     WN_FIELD_SET(0x1u, WN_CONFIG_TILE_SYNC)},
    {"HARVEST_COLUMNS",      WN_FIELD_SET(0xFFFFu, WN_HARVEST_COLUMNS)},
    {"HARVEST_ROWS",         WN_FIELD_SET(0xFFFFu, WN_HARVEST_ROWS)},
    {"LOGICAL_X",            WN_FIELD_SET(0xFu, WN_LOGICAL_X)},
    {"LOGICAL_Y",            WN_FIELD_SET(0xFu, WN_LOGICAL_Y)},
    {"LOGICAL_NUM_X",        WN_FIELD_SET(0x1Fu, WN_LOGICAL_NUM_X)},
    {"LOGICAL_NUM_Y",        WN_FIELD_SET(0x1Fu, WN_LOGICAL_NUM_Y)},
    {"ERR_DECODE",           WN_ERR_DECODE},
    {"ERR_MCAST_READ",       WN_ERR_MCAST_READ},
    {"ERR_RESP",             WN_ERR_RESP},
    {"ERR_NET_RESET",        WN_ERR_NET_RESET},
    {"ERR_MAP_INVALID",      WN_ERR_MAP_INVALID},
    {"IRQ_EN_ALL",           WN_IRQ_EN_ALL},
    {"IRQ_EN_RESET",         WN_IRQ_EN_RESET},
    {"ERR_INFO_ID",          WN_FIELD_SET(0xFFFFu, WN_ERR_INFO_ID)},
    {"ERR_INFO_WRITE",       WN_FIELD_SET(0x1u, WN_ERR_INFO_WRITE)},
    {"ERR_INFO_RESP",        WN_FIELD_SET(0x3u, WN_ERR_INFO_RESP)},
    {"QOS_CTRL_REQ_EN",      WN_FIELD_SET(0x1u, WN_QOS_CTRL_REQ_EN)},
    {"QOS_CTRL_RSP_EN",      WN_FIELD_SET(0x1u, WN_QOS_CTRL_RSP_EN)},
    {"QOS_CTRL_THRESH",      WN_FIELD_SET(0xFu, WN_QOS_CTRL_THRESH)},
    {"QOS_RATE",             WN_FIELD_SET(0x1FFu, WN_QOS_RATE)},
    {"QOS_DEPTH",            WN_FIELD_SET(0xFFu, WN_QOS_DEPTH)},
    {"MC_CTRL_ENABLE",       WN_FIELD_SET(0x1u, WN_MC_CTRL_ENABLE)},
    {"MC_CTRL_RECT",         WN_FIELD_SET(0x1u, WN_MC_CTRL_RECT)},
    {"MC_RECT_X0",           WN_FIELD_SET(0xFu, WN_MC_RECT_X0)},
    {"MC_RECT_Y0",           WN_FIELD_SET(0xFu, WN_MC_RECT_Y0)},
    {"MC_RECT_X1",           WN_FIELD_SET(0xFu, WN_MC_RECT_X1)},
    {"MC_RECT_Y1",           WN_FIELD_SET(0xFu, WN_MC_RECT_Y1)},
    {"RED_STATUS",           WN_REG_RED_STATUS},
    {"RED_CAPTURE",          WN_REG_RED_CAPTURE},
    {"RED_DROPS",            WN_REG_RED_DROPS},
    {"RED_GROUPS",           WN_RED_GROUPS},
    {"ERR_RED",              WN_ERR_RED},
    {"RED_ERR_ALL",          WN_RED_ERR_ALL},
    {"RED_ERR_REFUSED",      WN_RED_ERR_REFUSED},
    {"RED_CAPTURE_GROUP",    WN_FIELD_SET(0x3u, WN_RED_CAPTURE_GROUP)},
    {"RED_CAPTURE_FAULT",    WN_FIELD_SET(0x7u, WN_RED_CAPTURE_FAULT)},
    {"RED_CAPTURE_SEQ",      WN_FIELD_SET(0xFFu, WN_RED_CAPTURE_SEQ)},
    {"RED_CAPTURE_X",        WN_FIELD_SET(0xFu, WN_RED_CAPTURE_X)},
    {"RED_CAPTURE_Y",        WN_FIELD_SET(0xFu, WN_RED_CAPTURE_Y)},
    {"RED_CAPTURE_VALID",    WN_FIELD_SET(0x1u, WN_RED_CAPTURE_VALID)},
    {"RED_CTRL_ENABLE",      WN_FIELD_SET(0x1u, WN_RED_CTRL_ENABLE)},
    {"RED_CTRL_OP",          WN_FIELD_SET(0x1u, WN_RED_CTRL_OP)},
    {"RED_CTRL_PRIO",        WN_FIELD_SET(0x1u, WN_RED_CTRL_PRIO)},
    {"RED_CTRL_MC_INDEX",    WN_FIELD_SET(0xFu, WN_RED_CTRL_MC_INDEX)},
    {"RED_CTRL_GEN",         WN_FIELD_SET(0x3u, WN_RED_CTRL_GEN)},
    {"RED_CTRL_ACTIVE",      WN_FIELD_SET(0x1u, WN_RED_CTRL_ACTIVE)},
    {"RED_ROOT_X",           WN_FIELD_SET(0xFu, WN_RED_ROOT_X)},
    {"RED_ROOT_Y",           WN_FIELD_SET(0xFu, WN_RED_ROOT_Y)},
    {"RED_ROLE_NODE",        WN_FIELD_SET(0x1u, WN_RED_ROLE_NODE)},
    {"RED_ROLE_MEMBER",      WN_FIELD_SET(0x1u, WN_RED_ROLE_MEMBER)},
    {"RED_ROLE_ROOT",        WN_FIELD_SET(0x1u, WN_RED_ROLE_ROOT)},
    {"RED_ROLE_PARENT",      WN_FIELD_SET(0x7u, WN_RED_ROLE_PARENT)},
    {"RED_ROLE_INPUTS",      WN_FIELD_SET(0x7u, WN_RED_ROLE_INPUTS)},
    {"RED_COUNT_SEQ",        WN_FIELD_SET(0xFFu, WN_RED_COUNT_SEQ)},
    {"RED_COUNT_DONE",       WN_FIELD_SET(0xFFu, WN_RED_COUNT_DONE)},
    {"RED_COUNT_REFUSED",    WN_FIELD_SET(0xFFFFu, WN_RED_COUNT_REFUSED)},
    {"MC_ENTRIES",           WN_MC_ENTRIES},
    {"MC_MAP_WORDS",         WN_MC_MAP_WORDS},
};

// An unknown name returns all ones, which no offset or field equals
unsigned wn_regs_value(const char *name) {
  for (unsigned i = 0; i < sizeof(wn_values) / sizeof(wn_values[0]); i++) {
    if (strcmp(wn_values[i].name, name) == 0) return wn_values[i].value;
  }
  return 0xFFFFFFFFu;
}

// Offset of a word of multicast entry n, or of a register of group n
unsigned wn_regs_mc(const char *name, int entry, int word) {
  if (strcmp(name, "MC_BASE_LO") == 0) return WN_REG_MC_BASE_LO(entry);
  if (strcmp(name, "MC_BASE_HI") == 0) return WN_REG_MC_BASE_HI(entry);
  if (strcmp(name, "MC_MASK_LO") == 0) return WN_REG_MC_MASK_LO(entry);
  if (strcmp(name, "MC_MASK_HI") == 0) return WN_REG_MC_MASK_HI(entry);
  if (strcmp(name, "MC_CTRL") == 0) return WN_REG_MC_CTRL(entry);
  if (strcmp(name, "MC_RECT") == 0) return WN_REG_MC_RECT(entry);
  if (strcmp(name, "MC_MAP") == 0) return WN_REG_MC_MAP(entry, word);
  if (strcmp(name, "RED_CTRL") == 0) return WN_REG_RED_CTRL(entry);
  if (strcmp(name, "RED_ROOT") == 0) return WN_REG_RED_ROOT(entry);
  if (strcmp(name, "RED_BASE_LO") == 0) return WN_REG_RED_BASE_LO(entry);
  if (strcmp(name, "RED_BASE_HI") == 0) return WN_REG_RED_BASE_HI(entry);
  if (strcmp(name, "RED_MASK_LO") == 0) return WN_REG_RED_MASK_LO(entry);
  if (strcmp(name, "RED_MASK_HI") == 0) return WN_REG_RED_MASK_HI(entry);
  if (strcmp(name, "RED_ROLE") == 0) return WN_REG_RED_ROLE(entry);
  if (strcmp(name, "RED_COUNT") == 0) return WN_REG_RED_COUNT(entry);
  return 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
