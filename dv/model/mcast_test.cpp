// ============================================================================
// mcast_test.cpp : test file commands for multicast windows and writes
// ============================================================================

#include <sstream>

#include "mcast_model.h"
#include "test_case.h"

namespace tb {

static uint64_t value_of(const std::string& text) { return std::stoull(text, nullptr, 0); }

// Value of KEY=VALUE among the trailing words, or the fallback
static std::string option(const std::vector<std::string>& words, size_t from,
                          const std::string& key, const std::string& fallback) {
  for (size_t index = from; index < words.size(); ++index)
    if (words[index].rfind(key + "=", 0) == 0) return words[index].substr(key.size() + 1);
  return fallback;
}

// A coordinate as a number below size, or as mid or last of the logical span
static int coord(const std::string& text, int size, int span) {
  if (text == "last") return span - 1;
  if (text == "mid") return span / 2;
  return int(value_of(text)) % size;
}

static bool flag(const std::vector<std::string>& words, size_t from, const std::string& key) {
  for (size_t index = from; index < words.size(); ++index)
    if (words[index] == key) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Parsing: a write from "each" source becomes one group per source
// ----------------------------------------------------------------------------

bool TestCase::mcast_parse(const Command& command) {
  const auto& words = command.words;
  const auto& verb  = words[0];
  if (verb == "mc_window" && words.size() >= 4) {
    phases.back().groups.back().push_back(command);
  } else if ((verb == "mc_write" || verb == "mc_read") && words.size() >= 8) {
    if (words[1] != "each") {
      phases.back().groups.back().push_back(command);
      return true;
    }
    for (int tile = 0; tile < env.cfg.logical_tiles(); ++tile) {
      Command single  = command;
      single.words[1] = std::to_string(tile);
      phases.back().groups.back().push_back(single);
      phases.back().groups.emplace_back();
    }
  } else if (verb == "mc_random" && words.size() >= 2) {
    phases.back().groups.back().push_back(command);
  } else {
    return false;
  }
  return true;
}

std::vector<int> TestCase::source_list(const std::string& token) const {
  const Config&    cfg = env.cfg;
  std::vector<int> tiles;
  // Lists joined with '+', and ranges of columns or rows as cols:A-B, rows:A-B
  if (token.find('+') != std::string::npos) {
    std::stringstream list(token);
    for (std::string item; std::getline(list, item, '+');)
      for (int tile : source_list(item))
        if (std::find(tiles.begin(), tiles.end(), tile) == tiles.end()) tiles.push_back(tile);
    return tiles;
  }
  // The set of multicast entry N as logical tile 0 holds it
  if (token.rfind("set:", 0) == 0) return mcast.set_of(mcast.tables[cfg.logical_at(0)][value_of(token.substr(4)) % kMcEntries]);
  // Logical indices A-B
  size_t dash = token.find('-');
  if (dash != std::string::npos && dash > 0 && isdigit(token[0]) && token.find(':') == std::string::npos) {
    int low  = int(value_of(token.substr(0, dash)));
    int high = int(value_of(token.substr(dash + 1)));
    for (int index = low; index <= high && index < cfg.logical_tiles(); ++index)
      tiles.push_back(cfg.logical_at(index));
    return tiles;
  }
  if (token.rfind("cols:", 0) == 0 || token.rfind("rows:", 0) == 0) {
    bool   columns = token[0] == 'c';
    size_t dash    = token.find('-');
    int    span    = columns ? cfg.map_x.span() : cfg.map_y.span();
    int    low     = coord(token.substr(5, dash - 5), span, span);
    int    high    = dash == std::string::npos ? low : coord(token.substr(dash + 1), span, span);
    for (int tile = 0; tile < cfg.tiles(); ++tile) {
      if (!cfg.tile_on(tile)) continue;
      int at = columns ? cfg.logical_x(tile) : cfg.logical_y(tile);
      if (at >= low && at <= high) tiles.push_back(tile);
    }
    return tiles;
  }
  int              span_x = cfg.map_x.span(), span_y = cfg.map_y.span();
  for (int tile = 0; tile < cfg.tiles(); ++tile) {
    if (!cfg.tile_on(tile)) continue;
    bool take = token == "all";
    if (token.rfind("col:", 0) == 0)
      take = cfg.logical_x(tile) == coord(token.substr(4), span_x, span_x);
    if (token.rfind("row:", 0) == 0)
      take = cfg.logical_y(tile) == coord(token.substr(4), span_y, span_y);
    if (take) tiles.push_back(tile);
  }
  if (token.rfind("xy:", 0) == 0) {
    size_t comma = token.find(',');
    int    x     = coord(token.substr(3, comma - 3), span_x, span_x);
    int    y     = coord(token.substr(comma + 1), span_y, span_y);
    tiles.push_back(cfg.logical_tile(x, y));
  }
  if (tiles.empty() && token != "all" && token.find(':') == std::string::npos)
    tiles.push_back(source_tile(token));
  return tiles;
}

void TestCase::mcast_command(const Command& command) {
  const auto& verb = command.words[0];
  if (verb == "mc_window") mcast_window(command);
  if (verb == "mc_write") mcast_access(command, true);
  if (verb == "mc_read") mcast_access(command, false);
  if (verb == "mc_random") mcast_random(command);
}

// ----------------------------------------------------------------------------
// mc_window TILES ENTRY SPEC [over=TILE] [base=ADDR mask=ADDR]
// ----------------------------------------------------------------------------

void TestCase::mcast_window(const Command& command) {
  const Config& cfg   = env.cfg;
  const auto&   words = command.words;
  int           entry = int(value_of(words[2])) % kMcEntries;
  std::string   spec  = words[3];
  std::string   over  = option(words, 4, "over", "");
  std::string   base  = option(words, 4, "base", "");
  std::string   mask  = option(words, 4, "mask", "");

  for (int tile : source_list(words[1])) {
    McEntry value;
    value.enable = true;
    value.base   = mcast.window_base(entry);
    value.mask   = mcast.window_mask();
    value.map.assign(256, false);
    if (!over.empty()) {
      value.base = cfg.tile_addr(dest_tile(over, tile), 0);
    }
    if (!base.empty()) value.base = value_of(base);
    if (!mask.empty()) value.mask = value_of(mask);

    // Register bits above the address width and map bits of missing tiles
    // are written as noise, because the registers must drop them
    uint64_t noise = ~cfg.addr_mask() & env.rng();
    value.base |= noise;
    value.mask |= noise;

    if (spec == "off") {
      value.enable = false;
    } else if (spec == "all") {
      std::fill(value.map.begin(), value.map.begin() + cfg.tiles(), true);
    } else if (spec == "none") {
    } else if (spec == "row" || spec == "col") {
      // Map bit b is logical tile (b mod num_x, b div num_x)
      int line = spec == "row" ? coord(words[4], cfg.num_y, cfg.map_y.span())
                               : coord(words[4], cfg.num_x, cfg.map_x.span());
      for (int index = 0; index < cfg.tiles(); ++index)
        value.map[index] = (spec == "row" ? index / cfg.num_x : index % cfg.num_x) == line;
    } else if (spec == "tiles") {
      std::stringstream list(words[4]);
      for (std::string item; std::getline(list, item, ',');) {
        int target = dest_tile(item, tile);
        value.map[cfg.logical_y(target) * cfg.num_x + cfg.logical_x(target)] = true;
      }
    } else if (spec == "rect" && words.size() >= 8) {
      // Bounds are register values, so any number up to 15 can be given
      value.rect = true;
      value.x0   = coord(words[4], 16, cfg.map_x.span());
      value.y0   = coord(words[5], 16, cfg.map_y.span());
      value.x1   = coord(words[6], 16, cfg.map_x.span());
      value.y1   = coord(words[7], 16, cfg.map_y.span());
      if (value.x0 > value.x1 || value.y0 > value.y1) env.cover("mcast_rect_wrap");
    } else if (spec == "random") {
      int pick = env.rand_range(0, 99);
      if (pick < 45) {
        value.rect = true;
        // A bound at or above the size now and then, which selects nothing
        auto bound = [&](int size) { return env.rand_range(0, env.chance(10) ? 15 : size - 1); };
        value.x0   = bound(cfg.num_x);
        value.y0   = bound(cfg.num_y);
        value.x1   = bound(cfg.num_x);
        value.y1   = bound(cfg.num_y);
        if (value.x0 > value.x1 || value.y0 > value.y1) env.cover("mcast_rect_wrap");
      } else if (pick < 90) {
        static const int density[] = {5, 25, 50, 90};
        int              percent   = density[env.rand_below(4)];
        for (int index = 0; index < 256; ++index)
          value.map[index] = index >= cfg.tiles() ? env.chance(50) : env.chance(percent);
      } else if (pick < 95) {
        for (int index = cfg.tiles(); index < 256; ++index) value.map[index] = env.chance(50);
      } else {
        value.enable = false;
      }
    } else {
      env.error("line %d: unknown window kind %s", command.line, spec.c_str());
      return;
    }

    // Registers, then a read-back of what they must hold
    auto&    ops    = bench.apbs[tile]->ops;
    uint32_t offset = 0x400 + 0x40 * uint32_t(entry);
    auto     access = [&](bool write, uint32_t addr, uint32_t data, const char* name) {
      ApbOp op;
      op.kind = write ? ApbOp::kWrite : ApbOp::kRead;
      op.addr = offset + addr;
      op.data = data;
      op.name = name;
      ops.push_back(op);
    };
    uint32_t ctrl = uint32_t(value.enable) | uint32_t(value.rect) << 1;
    uint32_t rect = uint32_t(value.x0) | uint32_t(value.y0) << 4 | uint32_t(value.x1) << 8 |
                    uint32_t(value.y1) << 12;
    access(true, 0x00, uint32_t(value.base), "MC_BASE_LO");
    access(true, 0x04, uint32_t(value.base >> 32), "MC_BASE_HI");
    access(true, 0x08, uint32_t(value.mask), "MC_MASK_LO");
    access(true, 0x0C, uint32_t(value.mask >> 32), "MC_MASK_HI");
    access(true, 0x14, rect, "MC_RECT");
    std::vector<uint32_t> words_of_map(8, 0);
    for (int index = 0; index < 256; ++index)
      if (value.map[index]) words_of_map[index / 32] |= 1u << (index % 32);
    for (int word = 0; word < 8; ++word)
      access(true, 0x20 + 4 * uint32_t(word), words_of_map[word], "MC_MAP");
    access(true, 0x10, ctrl, "MC_CTRL");

    mcast.program(tile, entry, value);
    const McEntry& held = mcast.tables[tile][entry];
    access(false, 0x00, uint32_t(held.base), "MC_BASE_LO");
    access(false, 0x04, uint32_t(held.base >> 32), "MC_BASE_HI");
    access(false, 0x08, uint32_t(held.mask), "MC_MASK_LO");
    access(false, 0x0C, uint32_t(held.mask >> 32), "MC_MASK_HI");
    access(false, 0x10, ctrl, "MC_CTRL");
    access(false, 0x14, rect, "MC_RECT");
    for (int word = 0; word < 8; ++word) {
      uint32_t kept = 0;
      for (int bit = 0; bit < 32; ++bit)
        if (32 * word + bit < cfg.tiles() && held.map[32 * word + bit]) kept |= 1u << bit;
      access(false, 0x20 + 4 * uint32_t(word), kept, "MC_MAP");
    }
    if (value.enable) env.cover(value.rect ? "mcast_window_rect" : "mcast_window_bitmap");
  }
}

// ----------------------------------------------------------------------------
// mc_write / mc_read SRCS ENTRY LOCAL LEN SIZE BURST ID [strb=] [stride=] [measure]
// ----------------------------------------------------------------------------

void TestCase::mcast_access(const Command& command, bool write) {
  const Config& cfg     = env.cfg;
  const auto&   words   = command.words;
  int           entry   = int(value_of(words[2])) % kMcEntries;
  uint64_t      stride  = value_of(option(words, 8, "stride", "0"));
  std::string   strobes = option(words, 8, "strb", "full");
  bool          measure = flag(words, 8, "measure");
  uint64_t      local_mask = (1ull << cfg.local_addr_width) - 1;

  int index = 0;
  for (int src : source_list(words[1])) {
    const McEntry& window = mcast.tables[src][entry];
    uint64_t       local  = (value_of(words[3]) + stride * uint64_t(index++)) & local_mask;
    uint64_t       addr   = (window.base & window.mask) | (local & ~window.mask);
    int            size   = words[5] == "max" ? cfg.max_size() : int(value_of(words[5]));
    size                  = std::min(size, cfg.max_size());
    // LEN "block" is one 256-byte block of full beats
    int len = words[4] == "block" ? 256 / cfg.data_bytes() - 1 : int(value_of(words[4]));
    int      burst        = words[6] == "fixed" ? kFixed : words[6] == "wrap" ? kWrap : kIncr;
    uint32_t id = words[7] == "rand" ? uint32_t(env.rand_below(uint64_t(ids)))
                                     : uint32_t(value_of(words[7]));
    id &= (1u << cfg.axi_id_width) - 1;
    if (burst == kIncr) {
      uint64_t start = (addr & 4095) & ~((1ull << size) - 1);
      len            = std::min(len, int((4096 - start) >> size) - 1);
    }
    TxnPtr txn   = make_txn(src, write, addr, len, size, burst, id, strobes, 0, 0, 0, 0);
    txn->measure = measure;
    push(src, txn);
  }
}

// ----------------------------------------------------------------------------
// mc_random COUNT [mcast=PCT] [avoid=TILE] [kind=small]
// ----------------------------------------------------------------------------

// Multicast writes go to any entry of the source's table, so disabled and
// empty windows, multicast reads and unicast traffic are mixed in.
void TestCase::mcast_random(const Command& command) {
  const Config& cfg     = env.cfg;
  const auto&   words   = command.words;
  uint64_t      count   = value_of(words[1]);
  int           percent = int(value_of(option(words, 2, "mcast", "30")));
  std::string   avoid   = option(words, 2, "avoid", "");
  std::string   kind    = option(words, 2, "kind", "");
  int           skip    = avoid.empty() ? -1 : source_tile(avoid);

  for (int src = 0; src < cfg.tiles(); ++src) {
    if (src == skip || !cfg.tile_on(src)) continue;
    for (uint64_t done = 0; done < count; ++done) {
      int dst = cfg.logical_at(int(env.rand_below(uint64_t(cfg.logical_tiles()))));
      while (dst == skip) dst = cfg.logical_at(int(env.rand_below(uint64_t(cfg.logical_tiles()))));
      if (!env.chance(percent)) {
        push(src, random_txn(src, dst, kind));
        continue;
      }

      // Shape from the unicast generator, address moved into a window
      TxnPtr txn = random_txn(src, src, kind);
      for (int tries = 0; tries < 8 && !txn->write && !env.chance(5); ++tries)
        txn = random_txn(src, src, kind);
      const McEntry& window = mcast.tables[src][env.rand_below(kMcEntries)];
      txn->addr = ((window.base & window.mask) | (txn->local & ~window.mask)) & cfg.addr_mask();
      model.prepare(*txn);
      if (skip >= 0 && txn->mcast &&
          std::find(txn->dests.begin(), txn->dests.end(), skip) != txn->dests.end())
        continue;
      push(src, txn);
    }
  }
}

}  // namespace tb
