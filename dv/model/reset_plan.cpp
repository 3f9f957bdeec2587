// ============================================================================
// reset_plan.cpp : single-domain resets scheduled by a test
// ============================================================================

#include "reset_plan.h"

#include <algorithm>

#include "reset_model.h"

namespace tb {

ResetPlan reset_plan;

static uint64_t number(const std::string& text) { return std::stoull(text, nullptr, 0); }

int ResetPlan::tile_of(const std::string& token) const {
  const Config& cfg = env.cfg;
  if (token == "last") return cfg.logical_at(cfg.logical_tiles() - 1);
  if (token == "mid") return cfg.logical_tile(cfg.map_x.span() / 2, cfg.map_y.span() / 2);
  return cfg.logical_at(int(number(token)) % cfg.logical_tiles());
}

// ----------------------------------------------------------------------------
// Test file verbs
// ----------------------------------------------------------------------------

bool ResetPlan::parse(const Command& command) {
  const auto& words = command.words;
  if ((words[0] == "tile_ready" || words[0] == "tile_gap" || words[0] == "tile_w_gap") &&
      words.size() == 3) {
    knobs_.push_back(command);
    return true;
  }
  return false;
}

// Knobs of single tiles override the global ones, which are applied first
void ResetPlan::group_start() {
  if (nested_) return;
  capture_  = nullptr;
  during_   = nullptr;
  deadline_ = 0;
  if (knobs_done_) return;
  knobs_done_ = true;
  tile_low_.assign(env.cfg.tiles(), false);
  for (const Command& command : knobs_) {
    const auto& words = command.words;
    int         tile  = tile_of(words[1]);
    int         pct   = int(number(words[2]));
    if (words[0] == "tile_ready") bench.srams[tile]->ready_pct = pct;
    if (words[0] == "tile_gap") bench.managers[tile]->addr_gap_pct = pct;
    if (words[0] == "tile_w_gap") bench.managers[tile]->w_gap_pct = pct;
  }
}

bool ResetPlan::take(const Command& command) {
  const auto& verb = command.words[0];
  if (capture_ && verb == "during" && command.words.size() > 1) {
    Command each = command;
    each.words.erase(each.words.begin());
    during_->push_back(each);
    return true;
  }
  if (capture_) {
    capture_->push_back(command);
    return true;
  }
  if (verb == "tile_reset" || verb == "net_reset") {
    schedule(command);
    return true;
  }
  if (verb == "repeat") {
    repeat(command);
    return true;
  }
  if (verb == "deadline") {
    deadline_ = env.noc_cycle + number(command.words[1]);
    return true;
  }
  return false;
}

// repeat COUNT STRIDE read|write SRC DST ADDR ...: the address steps by STRIDE
void ResetPlan::repeat(const Command& command) {
  const auto& words = command.words;
  if (words.size() < 11) {
    env.error("line %d: repeat takes COUNT STRIDE and a read or write", command.line);
    return;
  }
  uint64_t count  = number(words[1]);
  uint64_t stride = number(words[2]);
  for (uint64_t index = 0; index < count; ++index) {
    Command each;
    each.line  = command.line;
    each.words.assign(words.begin() + 3, words.end());
    each.words[3] = std::to_string(number(each.words[3]) + index * stride);
    nested_ = true;
    run({each});
    nested_ = false;
  }
}

// ----------------------------------------------------------------------------
// Schedule: assertion and release at instants off every clock edge
// ----------------------------------------------------------------------------

uint64_t ResetPlan::off_edges(uint64_t at) const {
  const uint64_t noc_half = env.noc_period_ps / 2;
  while (at % noc_half == 0 || at % tile_half_ps == 0) at += 37;
  return at;
}

// tile_reset TILE AFTER LENGTH [OFFSET] and net_reset AFTER LENGTH [OFFSET], in
// network cycles from the start of the group and picoseconds after that edge.
// The commands behind it run at release, those marked 'during' at assertion.
void ResetPlan::schedule(const Command& command) {
  const auto& words = command.words;
  bool        net   = words[0] == "net_reset";
  size_t      first = net ? 1 : 2;
  if (words.size() < first + 2 || words.size() > first + 3) {
    env.error("line %d: %s takes %sAFTER LENGTH [OFFSET]", command.line, words[0].c_str(),
              net ? "" : "TILE ");
    return;
  }
  const uint64_t period = env.noc_period_ps;
  uint64_t       offset = words.size() == first + 3 ? number(words[first + 2])
                                                    : uint64_t(env.rand_range(100, int(period) - 100));
  Event start;
  start.net    = net;
  start.tile   = net ? 0 : tile_of(words[1]);
  start.at_ps  = off_edges(env.time_ps + number(words[first]) * period + offset);
  Event finish = start;
  finish.assert = false;
  finish.at_ps  = off_edges(start.at_ps + number(words[first + 1]) * period);

  for (const Event& event : {start, finish}) {
    auto place = events_.begin();
    while (place != events_.end() && place->at_ps <= event.at_ps) ++place;
    auto added = events_.insert(place, event);
    if (event.assert) during_ = &added->after;
    if (!event.assert) capture_ = &added->after;
  }
}

uint64_t ResetPlan::next_event_ps() const {
  return events_.empty() ? ~0ull : events_.front().at_ps;
}

bool ResetPlan::asserted() const {
  if (noc_low_) return true;
  for (bool low : tile_low_)
    if (low) return true;
  return false;
}

// The watchdog sleeps only while a reset is asserted and no tile outside it has work
bool ResetPlan::credit_progress() const {
  if (noc_low_) return true;
  bool any = false;
  for (size_t tile = 0; tile < tile_low_.size(); ++tile) {
    if (tile_low_[tile]) {
      any = true;
    } else if (!bench.managers[tile]->idle()) {
      return false;
    }
  }
  return any;
}

// deadline N: the traffic queued so far must drain within N network cycles
bool ResetPlan::tick() {
  if (deadline_ && bench.traffic_idle()) deadline_ = 0;
  if (deadline_ && env.noc_cycle > deadline_) {
    env.error("traffic did not complete by its deadline");
    for (const auto& manager : bench.managers)
      if (!manager->idle()) manager->dump();
    deadline_ = 0;
  }
  return credit_progress();
}

// Commands issued at assertion go ahead of the traffic already queued
void ResetPlan::run_first(const std::vector<Command>& group) {
  if (group.empty()) return;
  std::vector<size_t> before;
  for (const auto& manager : bench.managers) before.push_back(manager->pending.size());
  run(group);
  for (size_t tile = 0; tile < before.size(); ++tile) {
    auto& pending = bench.managers[tile]->pending;
    std::rotate(pending.begin(), pending.begin() + long(before[tile]), pending.end());
  }
}

void ResetPlan::fire() {
  if (capture_ == &events_.front().after) capture_ = nullptr;
  if (during_ == &events_.front().after) during_ = nullptr;
  Event event = events_.front();
  events_.pop_front();

  if (event.net) {
    noc_low_ = event.assert;
    if (event.assert) {
      reset_model.net_reset_begin();
      run_first(event.after);
    } else {
      reset_model.net_reset_end();
      run(event.after);
    }
    return;
  }

  int tile        = event.tile;
  tile_low_[tile] = event.assert;
  if (event.assert) {
    reset_model.tile_reset_begin(tile);
    bench.managers[tile]->reset();
    bench.srams[tile]->reset();
    bench.apbs[tile]->ops.clear();
    bench.apbs[tile]->psel    = false;
    bench.apbs[tile]->penable = false;
    run_first(event.after);
  } else {
    reset_model.tile_reset_end(tile);
    run(event.after);
    if (on_tile_release) on_tile_release(tile);
  }
}

}  // namespace tb
