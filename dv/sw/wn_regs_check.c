// ============================================================================
// wn_regs_check.c : register header against the specified map
// ============================================================================

#include <stdio.h>

#include "reg_map.h"
#include "wn_regs.h"

static int failures;

static void expect(const char *name, unsigned seen, unsigned expected) {
  if (seen == expected) return;
  printf("ERROR  wn_regs.h %s is 0x%08X, the specification gives 0x%08X\n", name, seen, expected);
  failures++;
}

// Field mask in place, from the header's shift and mask pair
#define FIELD(field) (field##_MASK)
#define SHIFT_OK(field) ((field##_MASK >> field##_SHIFT) & 1u)

#define CHECK_FIELD(field, spec)                                              \
  do {                                                                        \
    expect(#field, FIELD(field), spec);                                       \
    expect(#field " shift", SHIFT_OK(field), 1u);                             \
  } while (0)

int main(void) {
  unsigned entry;
  unsigned word;

  // Offsets
  expect("WN_REG_ID", WN_REG_ID, REG_ID);
  expect("WN_REG_COORD", WN_REG_COORD, REG_COORD);
  expect("WN_REG_SIZE", WN_REG_SIZE, REG_SIZE);
  expect("WN_REG_DATELINE", WN_REG_DATELINE, REG_DATELINE);
  expect("WN_REG_CONFIG", WN_REG_CONFIG, REG_CONFIG);
  expect("WN_REG_HARVEST", WN_REG_HARVEST, REG_HARVEST);
  expect("WN_REG_LOGICAL", WN_REG_LOGICAL, REG_LOGICAL);
  expect("WN_REG_ERR_STATUS", WN_REG_ERR_STATUS, REG_ERR_STATUS);
  expect("WN_REG_ERR_ADDR_LO", WN_REG_ERR_ADDR_LO, REG_ERR_ADDR_LO);
  expect("WN_REG_ERR_ADDR_HI", WN_REG_ERR_ADDR_HI, REG_ERR_ADDR_HI);
  expect("WN_REG_ERR_INFO", WN_REG_ERR_INFO, REG_ERR_INFO);
  expect("WN_REG_IRQ_EN", WN_REG_IRQ_EN, REG_IRQ_EN);
  expect("WN_REG_QOS_CTRL", WN_REG_QOS_CTRL, REG_QOS_CTRL);
  expect("WN_REG_QOS_REQ", WN_REG_QOS_REQ, REG_QOS_REQ);
  expect("WN_REG_QOS_RSP", WN_REG_QOS_RSP, REG_QOS_RSP);
  expect("WN_ID_VALUE", WN_ID_VALUE, REG_ID_VALUE);

  // Multicast table
  expect("WN_MC_ENTRIES", WN_MC_ENTRIES, REG_MC_ENTRIES);
  expect("WN_MC_MAP_WORDS", WN_MC_MAP_WORDS, REG_MC_WORDS);
  for (entry = 0; entry < REG_MC_ENTRIES; entry++) {
    expect("WN_REG_MC_BASE_LO", WN_REG_MC_BASE_LO(entry), REG_MC_BASE_LO(entry));
    expect("WN_REG_MC_BASE_HI", WN_REG_MC_BASE_HI(entry), REG_MC_BASE_HI(entry));
    expect("WN_REG_MC_MASK_LO", WN_REG_MC_MASK_LO(entry), REG_MC_MASK_LO(entry));
    expect("WN_REG_MC_MASK_HI", WN_REG_MC_MASK_HI(entry), REG_MC_MASK_HI(entry));
    expect("WN_REG_MC_CTRL", WN_REG_MC_CTRL(entry), REG_MC_CTRL(entry));
    expect("WN_REG_MC_RECT", WN_REG_MC_RECT(entry), REG_MC_RECT(entry));
    for (word = 0; word < REG_MC_WORDS; word++)
      expect("WN_REG_MC_MAP", WN_REG_MC_MAP(entry, word), REG_MC_MAP(entry, word));
  }

  // Fields
  CHECK_FIELD(WN_COORD_X, REG_COORD_X);
  CHECK_FIELD(WN_COORD_Y, REG_COORD_Y);
  CHECK_FIELD(WN_SIZE_NUM_X, REG_SIZE_NUM_X);
  CHECK_FIELD(WN_SIZE_NUM_Y, REG_SIZE_NUM_Y);
  CHECK_FIELD(WN_DATELINE_X_PLUS, REG_DATELINE_X_PLUS);
  CHECK_FIELD(WN_DATELINE_X_MINUS, REG_DATELINE_X_MINUS);
  CHECK_FIELD(WN_DATELINE_Y_PLUS, REG_DATELINE_Y_PLUS);
  CHECK_FIELD(WN_DATELINE_Y_MINUS, REG_DATELINE_Y_MINUS);
  CHECK_FIELD(WN_CONFIG_FLIT, REG_CONFIG_FLIT);
  CHECK_FIELD(WN_CONFIG_VC_ADAPTIVE, REG_CONFIG_VC_ADAPT);
  CHECK_FIELD(WN_CONFIG_VC_ESCAPE, REG_CONFIG_VC_ESCAPE);
  CHECK_FIELD(WN_CONFIG_VC_MCAST, REG_CONFIG_VC_MCAST);
  CHECK_FIELD(WN_CONFIG_BUF_PACKETS, REG_CONFIG_BUF);
  CHECK_FIELD(WN_CONFIG_LINK_STAGES, REG_CONFIG_LINKS);
  CHECK_FIELD(WN_CONFIG_TILE_SYNC, REG_CONFIG_TILE_SYNC);
  CHECK_FIELD(WN_HARVEST_COLUMNS, REG_HARVEST_X);
  CHECK_FIELD(WN_HARVEST_ROWS, REG_HARVEST_Y);
  CHECK_FIELD(WN_LOGICAL_X, REG_LOGICAL_X);
  CHECK_FIELD(WN_LOGICAL_Y, REG_LOGICAL_Y);
  CHECK_FIELD(WN_LOGICAL_NUM_X, REG_LOGICAL_COLUMNS);
  CHECK_FIELD(WN_LOGICAL_NUM_Y, REG_LOGICAL_ROWS);
  expect("WN_CONFIG_FLIT_128", WN_CONFIG_FLIT_128, 0u);
  expect("WN_CONFIG_FLIT_256", WN_CONFIG_FLIT_256, 1u);
  expect("WN_CONFIG_FLIT_512", WN_CONFIG_FLIT_512, 2u);
  expect("WN_ERR_DECODE", WN_ERR_DECODE, REG_ERR_DECODE);
  expect("WN_ERR_MCAST_READ", WN_ERR_MCAST_READ, REG_ERR_MCAST_READ);
  expect("WN_ERR_RESP", WN_ERR_RESP, REG_ERR_RESP);
  expect("WN_ERR_NET_RESET", WN_ERR_NET_RESET, REG_ERR_NET_RESET);
  expect("WN_ERR_ALL", WN_ERR_ALL, REG_IRQ_EN_ALL);
  expect("WN_ERR_MAP_INVALID", WN_ERR_MAP_INVALID, REG_ERR_MAP_INVALID);
  expect("WN_IRQ_EN_ALL", WN_IRQ_EN_ALL, REG_IRQ_EN_MASK);
  expect("WN_IRQ_EN_RESET", WN_IRQ_EN_RESET, REG_IRQ_EN_RESET);
  CHECK_FIELD(WN_ERR_INFO_ID, REG_ERR_INFO_ID);
  CHECK_FIELD(WN_ERR_INFO_WRITE, REG_ERR_INFO_WRITE);
  CHECK_FIELD(WN_ERR_INFO_RESP, REG_ERR_INFO_RESP);
  CHECK_FIELD(WN_QOS_CTRL_REQ_EN, REG_QOS_CTRL_REQ_EN);
  CHECK_FIELD(WN_QOS_CTRL_RSP_EN, REG_QOS_CTRL_RSP_EN);
  CHECK_FIELD(WN_QOS_CTRL_THRESH, REG_QOS_CTRL_THRESH);
  CHECK_FIELD(WN_QOS_RATE, REG_QOS_RATE);
  CHECK_FIELD(WN_QOS_DEPTH, REG_QOS_DEPTH);
  CHECK_FIELD(WN_MC_CTRL_ENABLE, REG_MC_CTRL_ENABLE);
  CHECK_FIELD(WN_MC_CTRL_RECT, REG_MC_CTRL_RECT);
  CHECK_FIELD(WN_MC_RECT_X0, REG_MC_RECT_X0);
  CHECK_FIELD(WN_MC_RECT_Y0, REG_MC_RECT_Y0);
  CHECK_FIELD(WN_MC_RECT_X1, REG_MC_RECT_X1);
  CHECK_FIELD(WN_MC_RECT_Y1, REG_MC_RECT_Y1);

  // Field helpers
  expect("WN_FIELD_GET", WN_FIELD_GET(0x00000A05u, WN_COORD_Y), 0xAu);
  expect("WN_FIELD_SET", WN_FIELD_SET(0x1FFu, WN_QOS_RATE), REG_QOS_RATE);

  printf("%s wn_regs.h: %d mismatches\n", failures ? "FAIL  " : "PASS  ", failures);
  return failures ? 1 : 0;
}
