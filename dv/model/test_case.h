// ============================================================================
// test_case.h : test file reader and traffic generators
// ============================================================================

#pragma once

#include <memory>
#include <string>
#include <vector>

#include "apb_driver.h"
#include "axi_sram.h"

namespace tb {

// ----------------------------------------------------------------------------
// Models at every tile
// ----------------------------------------------------------------------------

struct Bench {
  std::vector<std::unique_ptr<AxiManager>> managers;
  std::vector<std::unique_ptr<AxiSram>>    srams;
  std::vector<std::unique_ptr<ApbDriver>>  apbs;

  bool     traffic_idle() const;
  uint64_t target_packets() const;
};

extern Bench bench;

// ----------------------------------------------------------------------------
// Test file
// ----------------------------------------------------------------------------

struct Command {
  std::vector<std::string> words;
  int                      line = 0;
};

struct Phase {
  std::vector<std::vector<Command>> groups;
  bool                              reset       = false;
  uint64_t                          reset_after = 0;
  uint64_t                          reset_len   = 0;
  int                               reset_share = 0;

  // Straps driven from the middle of the reset that starts this phase
  bool                              straps     = false;
  uint32_t                          disabled_x = 0;
  uint32_t                          disabled_y = 0;
};

struct Throughput {
  bool        active     = false;
  std::string pattern;
  uint64_t    warm_start = 0;
  uint64_t    warm_end   = 0;
  uint64_t    window_end = 0;
  uint64_t    count_at_start = 0;
  uint64_t    count_at_end   = 0;
  uint64_t    count_at_step  = 0;
  bool        started    = false;
  bool        ended      = false;
  bool        reported   = false;
  int         senders    = 0;
  std::vector<int> sources;
  uint64_t    ejected_at_start = 0;
  uint64_t    ejected_at_end   = 0;
};

class TestCase {
 public:
  bool load(const std::string& path);
  void apply_knobs();
  void run_group(const std::vector<Command>& group);
  TxnPtr make_txn(int src, bool write, uint64_t addr, int len, int size, int burst, uint32_t id,
                  const std::string& strobes, int prot, int qos, int lock, int cache);
  void   push(int src, const TxnPtr& txn);
  int    dest_tile(const std::string& token, int src) const;
  uint64_t dest_addr(const std::string& token, int src, uint64_t local) const;

  std::string        name;
  uint64_t           seed          = 1;
  uint64_t           timeout       = 20000;
  uint64_t           limit         = 3000000;
  int                ids           = 8;
  std::vector<Phase> phases;
  std::vector<std::pair<std::string, uint64_t>> cover_min;
  std::vector<Throughput>                       throughput;
  bool                                          latency_run  = false;
  bool                                          judge_targets = false;
  bool                                          strict_reset = false;
  bool                                          open_time    = false;
  uint64_t                                      tile_period_ps = 0;
  std::vector<std::string>                      known_miss;
  uint32_t                                      disabled_x = 0;
  uint32_t                                      disabled_y = 0;

 private:
  bool     parse_line(const std::vector<std::string>& words, int line);
  int      source_tile(const std::string& token) const;
  int      pattern_dest(const std::string& pattern, int src);
  TxnPtr   random_txn(int src, int dst, const std::string& kind);
  void     push_wait(int src);
  void     directed(const Command& command, bool write);
  void     sweep(int src, const std::string& dst, bool overlap);
  bool     mcast_parse(const Command& command);
  void     mcast_command(const Command& command);
  void     mcast_window(const Command& command);
  void     mcast_access(const Command& command, bool write);
  void     mcast_random(const Command& command);
  void     red_command(const Command& command);
  void     saturate(const Command& command);
  std::vector<int> source_list(const std::string& token) const;

  std::vector<Command> knobs_;
  uint64_t             serial_ = 0;
};

}  // namespace tb
