// ============================================================================
// stall_count.cpp : stall causes counted over a throughput window
// ============================================================================

#include "stall_count.h"

#include <cstdint>
#include <vector>

#include "Vtb_noc__Dpi.h"
#include "tb_env.h"

namespace tb {

namespace {

// ----------------------------------------------------------------------------
// Places and causes, numbered as tb_stall_monitor sends them
// ----------------------------------------------------------------------------

enum Where { kLinkX, kLinkY, kInject, kEject, kSource, kWheres };

const int kCauses = 14;

struct Row {
  const char* label;
  int         causes[4];  // -1 ends the list
  bool        detail;
};

// Each cause is in exactly one class, and a detail row splits its class
const Row kPortRows[] = {
    {"flit sent", {0, -1}, false},
    {"no packet wants the output", {1, -1}, false},
    {"downstream VC busy", {2, 3, -1}, false},
    {"tail still in stage 2", {3, -1}, true},
    {"VC free, no room for the whole packet", {4, -1}, false},
    {"VC held, input served another VC", {5, 6, -1}, false},
    {"next flit not arrived", {6, -1}, true},
    {"header fits, lost allocation", {7, 8, 11, 12}, false},
    {"admitted, input read a held VC", {7, -1}, true},
    {"lost the output to another input", {12, -1}, true},
    {"took another output", {11, -1}, true},
    {"input offered another header", {8, -1}, true},
    {"credits in flight, claims, other", {9, 10, 13, -1}, false},
    {"VC claimed by another header", {9, -1}, true},
    {"header admitted, sent next (inject)", {13, -1}, true},
};

const char* const kSourceRows[] = {
    "write header taken",
    "no write packet ready",
    "reorder slots full",
    "hazard hold",
    "multicast queue credit",
    "header channel or crossing full",
    "other (split, net down, local answer)",
};

const int kSourceCauses = int(sizeof kSourceRows / sizeof *kSourceRows);

bool     window_open = false;
uint64_t noc_cycles  = 0;
uint64_t tile_cycles = 0;
uint64_t counts[kWheres][kCauses];
uint64_t totals[kWheres];

std::vector<uint64_t> ejected;

uint64_t row_count(const Row& row, int where) {
  uint64_t sum = 0;
  for (int cause : row.causes) {
    if (cause < 0) break;
    sum += counts[where][cause];
  }
  return sum;
}

double share(uint64_t part, uint64_t whole) { return whole ? double(part) / double(whole) : 0.0; }

}  // namespace

void stall_window(bool open) { window_open = open; }

uint64_t stall_ejected(int tile) { return size_t(tile) < ejected.size() ? ejected[tile] : 0; }

void stall_clock(bool noc_edge, bool tile_edge) {
  if (!window_open) return;
  noc_cycles += noc_edge;
  tile_cycles += tile_edge;
}

// ----------------------------------------------------------------------------
// Report and total check
// ----------------------------------------------------------------------------

void stall_report() {
  const Config& cfg = env.cfg;
  uint64_t      expected[kWheres];
  expected[kLinkX]  = noc_cycles * cfg.tiles() * (cfg.num_x > 1 ? 2 : 0);
  expected[kLinkY]  = noc_cycles * cfg.tiles() * (cfg.num_y > 1 ? 2 : 0);
  expected[kInject] = noc_cycles * cfg.tiles();
  expected[kEject]  = noc_cycles * cfg.tiles();
  expected[kSource] = tile_cycles * cfg.tiles();

  const int ports[] = {kLinkX, kLinkY, kInject, kEject};
  uint64_t  all     = 0;
  for (int where : ports) all += totals[where];

  env.note("");
  env.note("make perf : stall causes over the window, share of request port cycles");
  env.note("  (an indented row splits the row above it)");
  env.note("  %-40s %-7s %-7s %-7s %-7s %s", "cause", "all", "X links", "Y links", "inject",
           "eject");
  for (const Row& row : kPortRows) {
    uint64_t part = 0;
    for (int where : ports) part += row_count(row, where);
    env.note("  %s%-*s %-7.3f %-7.3f %-7.3f %-7.3f %.3f", row.detail ? "    " : "",
             row.detail ? 36 : 40, row.label, share(part, all),
             share(row_count(row, kLinkX), totals[kLinkX]),
             share(row_count(row, kLinkY), totals[kLinkY]),
             share(row_count(row, kInject), totals[kInject]),
             share(row_count(row, kEject), totals[kEject]));
  }
  env.note("  %-40s %-7llu %-7llu %-7llu %-7llu %llu", "port cycles counted",
           (unsigned long long)all, (unsigned long long)totals[kLinkX],
           (unsigned long long)totals[kLinkY], (unsigned long long)totals[kInject],
           (unsigned long long)totals[kEject]);

  env.note("");
  env.note("make perf : initiator write path over the window, share of tile cycles");
  for (int cause = 0; cause < kSourceCauses; ++cause)
    env.note("  %-40s %.3f", kSourceRows[cause], share(counts[kSource][cause], totals[kSource]));
  env.note("  %-40s %llu", "tile cycles counted", (unsigned long long)totals[kSource]);

  const char* const names[] = {"X link", "Y link", "injection", "ejection", "initiator"};
  for (int where = 0; where < kWheres; ++where) {
    if (totals[where] != expected[where] || (expected[where] == 0 && where != kLinkX &&
                                             where != kLinkY))
      env.error("stall monitor counted %llu %s cycles in the window, expected %llu",
                (unsigned long long)totals[where], names[where],
                (unsigned long long)expected[where]);
  }

  for (int where = 0; where < kWheres; ++where) {
    for (int cause = 0; cause < kCauses; ++cause) counts[where][cause] = 0;
    totals[where] = 0;
  }
  noc_cycles  = 0;
  tile_cycles = 0;
}

}  // namespace tb

// ----------------------------------------------------------------------------
// DPI entry points
// ----------------------------------------------------------------------------

void tb_stall_note(int where, int cause) {
  int limit = where == tb::kSource ? tb::kSourceCauses : tb::kCauses;
  if (where < 0 || where >= tb::kWheres || cause < 0 || cause >= limit) {
    tb::env.error("stall monitor sent place %d cause %d, which the report does not know", where,
                  cause);
    return;
  }
  tb::counts[where][cause]++;
  tb::totals[where]++;
}

void tb_stall_ejected(int tile) {
  if (tile < 0) return;
  if (size_t(tile) >= tb::ejected.size()) tb::ejected.resize(tile + 1, 0);
  tb::ejected[tile]++;
}

void tb_stall_ports(int eject, int east, int west, int north, int south, int inject) {
  tb_stall_note(tb::kEject, eject);
  if (east != -1) tb_stall_note(tb::kLinkX, east);
  if (west != -1) tb_stall_note(tb::kLinkX, west);
  if (north != -1) tb_stall_note(tb::kLinkY, north);
  if (south != -1) tb_stall_note(tb::kLinkY, south);
  tb_stall_note(tb::kInject, inject);
}
