// ============================================================================
// reset_plan.h : single-domain resets scheduled by a test
// ============================================================================

#pragma once

#include <functional>
#include <list>
#include <type_traits>
#include <vector>

#include "test_case.h"

namespace tb {

class ResetPlan {
 public:
  bool     parse(const Command& command);
  void     group_start();
  bool     take(const Command& command);
  uint64_t next_event_ps() const;
  void     fire();
  bool     idle() const { return events_.empty() && !asserted(); }
  bool     asserted() const;
  bool     tick();
  bool     noc_low() const { return noc_low_; }
  bool     tile_low(int tile) const { return tile < int(tile_low_.size()) && tile_low_[tile]; }

  uint64_t                                         tile_half_ps = 1667;
  std::function<void(const std::vector<Command>&)> run;
  std::function<void(int)>                         on_tile_release;

 private:
  struct Event {
    uint64_t             at_ps  = 0;
    bool                 net    = false;
    int                  tile   = 0;
    bool                 assert = true;
    std::vector<Command> after;
  };

  int      tile_of(const std::string& token) const;
  uint64_t off_edges(uint64_t at) const;
  void     schedule(const Command& command);
  void     repeat(const Command& command);
  void     run_first(const std::vector<Command>& group);
  bool     credit_progress() const;

  std::list<Event>      events_;
  std::vector<Command>* capture_    = nullptr;
  std::vector<Command>* during_     = nullptr;
  bool                  nested_     = false;
  bool                  knobs_done_ = false;
  std::vector<Command>  knobs_;
  uint64_t              deadline_ = 0;
  bool                  noc_low_  = false;
  std::vector<bool>     tile_low_;
};

extern ResetPlan reset_plan;

// Reset pins of the testbench top, one bit per tile, whatever width the build gives them
template <typename Port>
void drive_tile_resets(Port& port, const ResetPlan& plan, int tiles) {
  if constexpr (std::is_integral_v<Port>) {
    Port value = 0;
    for (int tile = 0; tile < tiles; ++tile)
      if (!plan.tile_low(tile)) value |= Port(1) << tile;
    port = value;
  } else {
    for (int word = 0; word * 32 < tiles; ++word) {
      uint32_t value = 0;
      for (int bit = 0; bit < 32 && word * 32 + bit < tiles; ++bit)
        if (!plan.tile_low(word * 32 + bit)) value |= 1u << bit;
      port[word] = value;
    }
  }
}

}  // namespace tb
