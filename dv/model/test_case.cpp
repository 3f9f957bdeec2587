// ============================================================================
// test_case.cpp : test file reader and traffic generators
// ============================================================================

#include "test_case.h"

#include "mcast_model.h"
#include "red_model.h"
#include "reset_plan.h"
#include "tb_checks.h"

#include <fstream>
#include <sstream>

namespace tb {

Bench bench;

bool Bench::traffic_idle() const {
  for (const auto& manager : managers)
    if (!manager->idle()) return false;
  return true;
}

uint64_t Bench::target_packets() const {
  uint64_t count = 0;
  for (const auto& sram : srams) count += sram->packets;
  return count;
}

static uint64_t number(const std::string& text) { return std::stoull(text, nullptr, 0); }

static int resp_code(const std::string& text) {
  if (text == "SLVERR") return kSlverr;
  if (text == "DECERR") return kDecerr;
  return kOkay;
}

// Index list such as 2, 3-4, 1,5, none or all, as a bitmap of size bits
static uint32_t index_bits(const std::string& text, int size) {
  uint32_t bits = 0;
  if (text == "none") return 0;
  if (text == "all") return (1u << size) - 1;
  std::stringstream list(text);
  for (std::string item; std::getline(list, item, ',');) {
    size_t dash = item.find('-');
    int    low  = int(number(item.substr(0, dash)));
    int    high = dash == std::string::npos ? low : int(number(item.substr(dash + 1)));
    for (int index = low; index <= high; ++index) bits |= 1u << (index % size);
  }
  return bits;
}

static int burst_code(const std::string& text) {
  if (text == "fixed") return kFixed;
  if (text == "wrap") return kWrap;
  return kIncr;
}

// ----------------------------------------------------------------------------
// Reading the file
// ----------------------------------------------------------------------------

bool TestCase::load(const std::string& path) {
  std::ifstream file(path);
  if (!file) {
    env.error("cannot open test file %s", path.c_str());
    return false;
  }
  size_t slash = path.find_last_of('/');
  name         = path.substr(slash == std::string::npos ? 0 : slash + 1);
  name         = name.substr(0, name.find('.'));
  phases.assign(1, Phase{});
  phases.back().groups.assign(1, {});

  std::string text;
  int         line = 0;
  while (std::getline(file, text)) {
    ++line;
    text = text.substr(0, text.find('#'));
    std::istringstream       stream(text);
    std::vector<std::string> words;
    for (std::string word; stream >> word;) words.push_back(word);
    if (words.empty()) continue;
    if (!parse_line(words, line)) {
      env.error("%s:%d: cannot read '%s'", path.c_str(), line, text.c_str());
      return false;
    }
  }
  return true;
}

bool TestCase::parse_line(const std::vector<std::string>& words, int line) {
  const std::string& verb = words[0];
  Command            command{words, line};

  if (verb == "seed" && words.size() == 2) {
    seed = number(words[1]);
  } else if (verb == "timeout" && words.size() == 2) {
    timeout = number(words[1]);
  } else if (verb == "limit" && words.size() == 2) {
    limit = number(words[1]);
  } else if (verb == "ids" && words.size() == 2) {
    ids = int(number(words[1]));
  } else if (verb == "strict_reset" && words.size() == 1) {
    strict_reset = true;
  } else if (verb == "open_time" && words.size() == 1) {
    open_time = true;
  } else if (verb == "tile_period" && words.size() == 2) {
    tile_period_ps = number(words[1]);
  } else if (verb == "harvest" && words.size() >= 2) {
    // harvest x=LIST y=LIST, before any command that names a tile. After a
    // reset it gives the straps of the next phase, and a dimension it does
    // not name is zero there.
    bool     later = phases.size() > 1;
    uint32_t x = later ? 0 : disabled_x, y = later ? 0 : disabled_y;
    for (size_t index = 1; index < words.size(); ++index) {
      const std::string& word = words[index];
      if (word.size() < 3 || word[1] != '=' || (word[0] != 'x' && word[0] != 'y')) return false;
      if (word[0] == 'x') x = index_bits(word.substr(2), env.cfg.num_x);
      if (word[0] == 'y') y = index_bits(word.substr(2), env.cfg.num_y);
    }
    if (later) {
      phases.back().straps     = true;
      phases.back().disabled_x = x;
      phases.back().disabled_y = y;
      return true;
    }
    disabled_x = x;
    disabled_y = y;
    env.cfg.harvested = true;
    env.cfg.set_map(disabled_x, disabled_y);
  } else if (verb == "targets" && words.size() == 1) {
    judge_targets = true;
  } else if (verb == "known_miss" && words.size() == 2) {
    known_miss.push_back(words[1]);
  } else if (reg_verb(verb) || qos_verb(verb)) {
    phases.back().groups.back().push_back(command);
  } else if (verb == "cover" && words.size() == 3) {
    cover_min.emplace_back(words[1], number(words[2]));
  } else if (verb == "outstanding" || verb == "resp_ready" || verb == "targ_ready" ||
             verb == "targ_resp" || verb == "w_gap" || verb == "addr_gap" ||
             verb == "targ_latency" || verb == "tile_latency" || verb == "error" ||
             verb == "w_early" ||
             verb == "never_accept" || verb == "targ_hold") {
    knobs_.push_back(command);
  } else if (verb.rfind("mc_", 0) == 0) {
    return mcast_parse(command);
  } else if (verb == "red_slots" && words.size() == 2) {
    red.slots = int(number(words[1]));
  } else if (verb.rfind("red_", 0) == 0) {
    phases.back().groups.back().push_back(command);
  } else if (verb == "sync") {
    phases.back().groups.emplace_back();
  } else if (verb == "reset" && words.size() == 3) {
    // A share such as 50% resets once that part of the phase's transactions has completed
    bool share                = words[1].back() == '%';
    phases.back().reset       = true;
    phases.back().reset_after = share ? 0 : number(words[1]);
    phases.back().reset_share = share ? int(number(words[1].substr(0, words[1].size() - 1))) : 0;
    phases.back().reset_len   = number(words[2]);
    phases.emplace_back();
    phases.back().groups.assign(1, {});
  } else if (verb == "read" || verb == "write" || verb == "wait" || verb == "delay" ||
             verb == "random" || verb == "pairs" || verb == "sweep" || verb == "latency" ||
             verb == "throughput" || verb == "tile_reset" || verb == "net_reset" ||
             verb == "repeat" || verb == "deadline" || verb == "during" || verb == "saturate") {
    phases.back().groups.back().push_back(command);
  } else if (reset_plan.parse(command)) {
  } else {
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Knobs, applied after the models exist
// ----------------------------------------------------------------------------

void TestCase::apply_knobs() {
  ids = std::max(1, std::min(ids, 1 << std::min(env.cfg.axi_id_width, 16)));
  for (const Command& command : knobs_) {
    const auto& words = command.words;
    const auto& verb  = words[0];
    if (verb == "outstanding") {
      for (auto& manager : bench.managers) {
        manager->max_reads  = int(number(words[1]));
        manager->max_writes = int(number(words[2]));
      }
    } else if (verb == "resp_ready") {
      for (auto& manager : bench.managers) manager->resp_ready_pct = int(number(words[1]));
    } else if (verb == "w_gap") {
      for (auto& manager : bench.managers) manager->w_gap_pct = int(number(words[1]));
    } else if (verb == "addr_gap") {
      for (auto& manager : bench.managers) manager->addr_gap_pct = int(number(words[1]));
    } else if (verb == "w_early") {
      for (auto& manager : bench.managers) manager->w_early_pct = int(number(words[1]));
    } else if (verb == "targ_ready") {
      for (auto& sram : bench.srams) sram->ready_pct = int(number(words[1]));
    } else if (verb == "targ_resp") {
      for (auto& sram : bench.srams) sram->resp_pct = int(number(words[1]));
    } else if (verb == "targ_latency") {
      for (auto& sram : bench.srams) {
        sram->latency_min = int(number(words[1]));
        sram->latency_max = int(number(words[2]));
      }
    } else if (verb == "tile_latency") {
      AxiSram& sram    = *bench.srams[dest_tile(words[1], source_tile("0"))];
      sram.latency_min = int(number(words[2]));
      sram.latency_max = int(number(words[3]));
    } else if (verb == "never_accept") {
      bench.srams[dest_tile(words[1], source_tile("0"))]->never_accept = true;
    } else if (verb == "targ_hold") {
      bench.srams[dest_tile(words[1], source_tile("0"))]->hold_until = number(words[2]);
    } else if (verb == "error") {
      model.error_ranges[dest_tile(words[1], source_tile("0"))].push_back(
          RefModel::ErrorRange{number(words[2]), number(words[3]), resp_code(words[4])});
    }
  }
}

// ----------------------------------------------------------------------------
// Tiles and addresses named in a test
// ----------------------------------------------------------------------------

// Tiles are named on the logical grid of the enabled tiles and returned as
// physical indices. Without a harvest map both are the same.
int TestCase::source_tile(const std::string& token) const {
  const Config& cfg = env.cfg;
  if (token == "last") return cfg.logical_at(cfg.logical_tiles() - 1);
  if (token == "mid") return cfg.logical_tile(cfg.map_x.span() / 2, cfg.map_y.span() / 2);
  return cfg.logical_at(int(number(token)) % cfg.logical_tiles());
}

int TestCase::dest_tile(const std::string& token, int src) const {
  const Config& cfg = env.cfg;
  int           x   = cfg.logical_x(src);
  int           y   = cfg.logical_y(src);
  if (token == "self") return src;
  if (token == "east") return cfg.logical_tile(x + 1, y);
  if (token == "west") return cfg.logical_tile(x - 1, y);
  if (token == "north") return cfg.logical_tile(x, y + 1);
  if (token == "south") return cfg.logical_tile(x, y - 1);
  if (token == "far") return cfg.logical_tile(x + cfg.map_x.span() / 2, y + cfg.map_y.span() / 2);
  return source_tile(token);
}

uint64_t TestCase::dest_addr(const std::string& token, int src, uint64_t local) const {
  const Config& cfg = env.cfg;
  if (token == "outside") return cfg.outside_addr(local);
  if (token.rfind("xy:", 0) == 0) {
    size_t comma = token.find(',');
    int    x     = int(number(token.substr(3, comma - 3)));
    int    y     = int(number(token.substr(comma + 1)));
    return cfg.net_addr(x, y, local);
  }
  return cfg.tile_addr(dest_tile(token, src), local);
}

int TestCase::pattern_dest(const std::string& pattern, int src) {
  const Config& cfg = env.cfg;
  int           x   = cfg.logical_x(src);
  int           y   = cfg.logical_y(src);
  if (pattern == "transpose") return cfg.logical_tile(y % cfg.map_x.span(), x % cfg.map_y.span());
  if (pattern == "hotspot" && env.chance(50)) return source_tile("mid");
  if (pattern == "neighbour") {
    static const char* sides[] = {"east", "west", "north", "south"};
    return dest_tile(sides[env.rand_below(4)], src);
  }
  if (pattern == "self") return src;
  return cfg.logical_at(int(env.rand_below(uint64_t(cfg.logical_tiles()))));
}

// ----------------------------------------------------------------------------
// Transactions
// ----------------------------------------------------------------------------

TxnPtr TestCase::make_txn(int src, bool write, uint64_t addr, int len, int size, int burst,
                          uint32_t id, const std::string& strobes, int prot, int qos, int lock,
                          int cache) {
  auto txn    = std::make_shared<Txn>();
  txn->serial = ++serial_;
  txn->src    = src;
  txn->write  = write;
  txn->id     = id;
  txn->addr   = addr & env.cfg.addr_mask();
  txn->len    = len;
  txn->size   = size;
  txn->burst  = burst;
  txn->lock   = lock;
  txn->cache  = cache;
  txn->prot   = prot;
  txn->qos    = qos;

  int data_bytes = env.cfg.data_bytes();
  if (write) {
    std::vector<uint64_t> addrs = beat_addresses(txn->addr, len, size, burst);
    txn->data.assign(len + 1, Bytes(data_bytes, 0));
    txn->strb.assign(len + 1, Bytes(data_bytes, 0));
    for (int beat = 0; beat <= len; ++beat) {
      int low, high;
      beat_lanes(addrs[beat], size, data_bytes, low, high);
      for (int lane = 0; lane < data_bytes; ++lane) {
        txn->data[beat][lane] = uint8_t(env.rng());
        bool on               = strobes == "full"     ? true
                                : strobes == "random" ? env.chance(50)
                                : strobes == "sparse" ? env.chance(10)
                                                      : false;
        txn->strb[beat][lane] = lane >= low && lane <= high && on;
      }
    }
  }
  if (size < env.cfg.max_size()) env.cover("narrow");
  if (addr & ((1ull << size) - 1)) env.cover("unaligned");
  env.cover(std::string(write ? "write_" : "read_") + burst_name(burst));
  if (env.cfg.num_x == 1) env.cover("x_one_wide");
  if (env.cfg.num_y == 1) env.cover("y_one_wide");
  model.prepare(*txn);
  if (txn->packets.size() > 1) env.cover(std::string("multi_packet_") + burst_name(burst));
  return txn;
}

TxnPtr TestCase::random_txn(int src, int dst, const std::string& kind) {
  const Config& cfg   = env.cfg;
  int           max   = cfg.max_size();
  bool          write = kind == "w256" || (kind != "r256" && env.chance(50));
  int           burst = kIncr;
  int           size  = env.rand_range(0, max);
  int           len   = 0;
  uint64_t      page  = env.rand_below(16) * 4096;
  uint64_t      offset = env.rand_below(4096);
  std::string   strobes = "full";
  uint32_t      id    = uint32_t(env.rand_below(uint64_t(ids)));

  if (kind == "w256" || kind == "r256" || kind == "rw256") {
    // Each source cycles through 256 blocks of its own, so no two writes wait on one block
    static std::vector<uint64_t> next_block(cfg.tiles(), 0);
    size   = max;
    len    = 256 / cfg.data_bytes() - 1;
    uint64_t local = ((uint64_t(src) << 16) + (next_block[src]++ % 256) * 256) &
                     ((1ull << cfg.local_addr_width) - 1);
    page   = local & ~uint64_t(4095);
    offset = local & 4095;
  } else if (kind == "long") {
    size   = max;
    len    = std::min(255, 4096 / cfg.data_bytes() - 1);
    offset = 0;
  } else if (kind == "narrow") {
    size   = env.rand_range(0, std::max(0, max - 1));
    len    = env.rand_range(0, 31);
  } else {
    int pick = env.rand_range(0, 99);
    burst    = pick < 60 ? kIncr : pick < 80 ? kWrap : kFixed;
    int class_pick = env.rand_range(0, 99);
    bool small     = kind == "small";
    if (burst == kWrap) {
      static const int lengths[] = {1, 3, 7, 15};
      len = lengths[env.rand_below(small ? 2 : 4)];
    } else if (burst == kFixed) {
      len = env.rand_range(0, small ? 3 : 15);
    } else {
      len = small ? env.rand_range(0, 3)
            : class_pick < 50 ? env.rand_range(0, 3)
            : class_pick < 85 ? env.rand_range(0, 15)
                              : env.rand_range(0, 255);
    }
    int strobe_pick = env.rand_range(0, 99);
    strobes = strobe_pick < 60 ? "full" : strobe_pick < 85 ? "random" : "sparse";
  }

  uint64_t bytes = 1ull << size;
  if (burst == kWrap || env.chance(70)) offset &= ~(bytes - 1);
  if (burst == kFixed) offset = std::min<uint64_t>(offset, 4096 - bytes);
  if (burst == kIncr) {
    int room = int((4096 - (offset & ~(bytes - 1))) / bytes);
    len      = std::min(len, room - 1);
  }
  uint64_t addr = cfg.tile_addr(dst, page + offset);
  return make_txn(src, write, addr, len, size, burst, id, strobes, int(env.rand_below(8)),
                  int(env.rand_below(16)), 0, int(env.rand_below(16)));
}

void TestCase::push(int src, const TxnPtr& txn) {
  AxiManager::Item item;
  item.kind = AxiManager::Item::kTxn;
  item.txn  = txn;
  bench.managers[src]->pending.push_back(item);
}

void TestCase::push_wait(int src) {
  AxiManager::Item item;
  item.kind = AxiManager::Item::kWait;
  bench.managers[src]->pending.push_back(item);
}

// ----------------------------------------------------------------------------
// Commands
// ----------------------------------------------------------------------------

void TestCase::directed(const Command& command, bool write) {
  const auto& words = command.words;
  if (words.size() < 8) {
    env.error("line %d: read and write take SRC DST ADDR LEN SIZE BURST ID", command.line);
    return;
  }
  std::vector<int> sources;
  if (words[1] == "all") {
    for (int tile = 0; tile < env.cfg.tiles(); ++tile)
      if (env.cfg.tile_on(tile)) sources.push_back(tile);
  } else {
    sources.push_back(source_tile(words[1]));
  }
  for (int src : sources) {
    std::string strobes = "full";
    int         prot = 0, qos = 0, lock = 0, cache = 0;
    bool        measure = false;
    for (size_t index = 8; index < words.size(); ++index) {
      const std::string& option = words[index];
      size_t             equal  = option.find('=');
      std::string        key    = option.substr(0, equal);
      std::string        value  = equal == std::string::npos ? "" : option.substr(equal + 1);
      if (key == "strb") strobes = value;
      if (key == "prot") prot = value == "src" ? src % 8 : int(number(value));
      if (key == "qos") qos = int(number(value));
      if (key == "lock") lock = int(number(value));
      if (key == "cache") cache = int(number(value));
      if (key == "measure") measure = true;
    }
    int size = words[5] == "max" ? env.cfg.max_size() : int(number(words[5]));
    if (size > env.cfg.max_size()) size = env.cfg.max_size();
    uint32_t id   = words[7] == "rand" ? uint32_t(env.rand_below(uint64_t(ids)))
                                       : uint32_t(number(words[7]));
    id &= (1u << env.cfg.axi_id_width) - 1;
    uint64_t addr  = dest_addr(words[2], src, number(words[3]));
    int      len   = int(number(words[4]));
    int      burst = burst_code(words[6]);
    if (burst == kIncr) {
      // Keep INCR bursts inside their 4 KB page when the data width is wide
      uint64_t start = (addr & 4095) & ~((1ull << size) - 1);
      len            = std::min(len, int((4096 - start) >> size) - 1);
    }
    TxnPtr txn = make_txn(src, write, addr, len, size, burst, id, strobes, prot, qos, lock, cache);
    txn->measure  = measure;
    push(src, txn);
  }
}

// With overlap, each run of 16 pairs is queued as its writes and then its
// reads, so the pairs overlap. A page is written again only after the read of
// its last pair. Without it every read follows its own write.
void TestCase::sweep(int src, const std::string& dst, bool overlap) {
  const size_t pages = 16;
  int          max   = env.cfg.max_size();
  uint64_t     page  = 0;

  std::vector<std::pair<TxnPtr, TxnPtr>> batch;
  auto flush = [&]() {
    for (const auto& pair : batch) push(src, pair.first);
    for (const auto& pair : batch) push(src, pair.second);
    batch.clear();
  };

  for (int burst : {kIncr, kWrap, kFixed}) {
    for (int size = 0; size <= max; ++size) {
      uint64_t         bytes = 1ull << size;
      std::vector<int> lengths;
      if (burst == kIncr) lengths = {0, 1, 2, 7, 15, std::min(255, int(4096 / bytes) - 1)};
      if (burst == kWrap) lengths = {1, 3, 7, 15};
      if (burst == kFixed) lengths = {0, 1, 15};
      for (int len : lengths) {
        for (int shift : {0, 1}) {
          if (shift && (burst == kWrap || size == 0)) continue;
          uint64_t local = 0x10000 + (page++ % pages) * 4096 + (burst == kWrap ? bytes * 3 : shift);
          if (burst == kIncr && shift) len = std::min(len, int(4096 / bytes) - 2);
          uint64_t addr  = dest_addr(dst, src, local);
          uint32_t id    = uint32_t(env.rand_below(uint64_t(ids)));
          TxnPtr   write = make_txn(src, true, addr, len, size, burst, id, "random", 0, 0, 0, 0);
          TxnPtr   read  = make_txn(src, false, addr, len, size, burst, id, "full", 0, 0, 0, 0);
          batch.emplace_back(write, read);
          if (!overlap || batch.size() == pages) flush();
        }
      }
    }
  }
  flush();
}

void TestCase::run_group(const std::vector<Command>& group) {
  const Config& cfg = env.cfg;
  reset_plan.group_start();
  for (const Command& command : group) {
    const auto& words = command.words;
    const auto& verb  = words[0];
    if (reset_plan.take(command)) continue;
    if (verb == "read" || verb == "write") {
      directed(command, verb == "write");
    } else if (reg_verb(verb)) {
      reg_run(*this, command);
    } else if (qos_verb(verb)) {
      qos_run(*this, command);
    } else if (verb == "wait") {
      if (words[1] == "all") {
        for (int tile = 0; tile < cfg.tiles(); ++tile)
          if (cfg.tile_on(tile)) push_wait(tile);
      } else {
        push_wait(source_tile(words[1]));
      }
    } else if (verb == "delay") {
      AxiManager::Item item;
      item.kind   = AxiManager::Item::kDelay;
      item.cycles = number(words[2]);
      bench.managers[source_tile(words[1])]->pending.push_back(item);
    } else if (verb == "random") {
      for (int src = 0; src < cfg.tiles(); ++src)
        if (cfg.tile_on(src))
          for (uint64_t count = 0; count < number(words[2]); ++count)
          push(src, random_txn(src, pattern_dest(words[1], src), words[3]));
    } else if (verb == "pairs") {
      for (int src = 0; src < cfg.tiles(); ++src) {
        if (!cfg.tile_on(src)) continue;
        int index = 0;
        for (const char* side : {"self", "east", "west", "north", "south", "far"}) {
          int      dst   = dest_tile(side, src);
          uint64_t local = 0x1000 + 0x100 * uint64_t(src) + 0x40 * uint64_t(index++);
          uint64_t addr  = cfg.tile_addr(dst, local);
          uint32_t id    = uint32_t(index % ids);
          push(src, make_txn(src, true, addr, 0, cfg.max_size(), kIncr, id, "full", 0, 0, 0, 0));
          push(src, make_txn(src, false, addr, 0, cfg.max_size(), kIncr, id, "full", 0, 0, 0, 0));
        }
      }
    } else if (verb == "sweep") {
      sweep(source_tile(words[1]), words[2], words.size() > 3 && words[3] == "overlap");
    } else if (verb == "saturate") {
      saturate(command);
    } else if (verb.rfind("mc_", 0) == 0) {
      mcast_command(command);
    } else if (verb.rfind("red_", 0) == 0) {
      red_command(command);
    } else if (verb == "latency") {
      int src     = source_tile(words[1]);
      latency_run = true;
      for (int dst = 0; dst < cfg.tiles(); ++dst) {
        if (!cfg.tile_on(dst)) continue;
        uint64_t addr = cfg.tile_addr(dst, 0x400);
        for (bool write : {false, true}) {
          TxnPtr txn   = make_txn(src, write, addr, 0, cfg.max_size(), kIncr, 0, "full", 0, 0, 0, 0);
          txn->measure = true;
          push(src, txn);
          push_wait(src);
        }
        if (words.size() > 2 && words[2] == "full") {
          uint64_t block = cfg.tile_addr(dst, 0x800);
          int      len   = 256 / cfg.data_bytes() - 1;
          TxnPtr txn = make_txn(src, true, block, len, cfg.max_size(), kIncr, 0, "full", 0, 0, 0, 0);
          txn->measure = true;
          push(src, txn);
          push_wait(src);
        }
      }
    } else if (verb == "throughput") {
      Throughput run;
      run.active     = true;
      run.pattern    = words[1];
      run.warm_start = env.noc_cycle;
      run.count_at_step = bench.target_packets();
      run.warm_end   = env.noc_cycle + number(words[2]);
      run.window_end = run.warm_end + number(words[3]);
      uint64_t stop  = run.window_end;
      if (run.pattern == "broadcast") {
        // throughput broadcast WARM WINDOW SRCS: 256-byte writes through entry 0
        for (int src : source_list(words.size() > 4 ? words[4] : "all")) {
          run.senders++;
          run.sources.push_back(src);
          bench.managers[src]->stream = [this, src, stop]() -> TxnPtr {
            static std::vector<uint64_t> next_block(env.cfg.tiles(), 0);
            const Config&  cfg    = env.cfg;
            const McEntry& window = mcast.tables[src][0];
            if (env.noc_cycle >= stop) return nullptr;
            uint64_t local = ((uint64_t(src) << 16) + (next_block[src]++ % 256) * 256) &
                             ((1ull << cfg.local_addr_width) - 1);
            uint64_t addr  = (window.base & window.mask) | (local & ~window.mask);
            uint32_t id    = uint32_t(env.rand_below(uint64_t(ids)));
            return make_txn(src, true, addr, 256 / cfg.data_bytes() - 1, cfg.max_size(), kIncr, id,
                            "full", 0, 0, 0, 0);
          };
        }
        throughput.push_back(run);
        continue;
      }
      for (int src = 0; src < cfg.tiles(); ++src) {
        if (!cfg.tile_on(src)) continue;
        int dst = pattern_dest(run.pattern, src);
        if (run.pattern == "transpose" && dst == src) continue;
        run.senders++;
        std::string pattern = run.pattern;
        bench.managers[src]->stream = [this, src, pattern, stop]() -> TxnPtr {
          if (env.noc_cycle >= stop) return nullptr;
          return random_txn(src, pattern_dest(pattern, src), "w256");
        };
      }
      throughput.push_back(run);
    }
  }
}

}  // namespace tb
