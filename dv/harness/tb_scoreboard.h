// ============================================================================
// tb_scoreboard.h : egress order and content checker
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "tb_common.h"
#include "tb_frame.h"

namespace tb {

struct Expected {
  uint32_t id        = 0;
  int      ingress   = 0;
  int      egress    = 0;
  int      cls       = 0;
  int      handle    = -1;
  bool     express   = true;
  bool     droppable = false;
  bool     bad       = false;
  bool     abortable = false;
  bool     discard   = false;
  uint64_t rx_first  = 0;
  uint64_t rx_last   = 0;
  Bytes    bytes;
  Bytes    alternate;
};

struct LatencyStats {
  uint64_t count = 0;
  uint64_t min   = ~0ull;
  uint64_t max   = 0;
  uint64_t sum   = 0;
  void add(uint64_t value) {
    count++;
    sum += value;
    if (value < min) min = value;
    if (value > max) max = value;
  }
};

class Scoreboard {
 public:
  void expect(const Expected& expected);
  void observe(int port, bool express, const Frame& frame);
  void void_pending();
  void finish();

  size_t pending() const { return expected_.size(); }
  size_t pending_required() const;

  uint64_t delivered = 0;
  uint64_t aborted   = 0;
  uint64_t dropped   = 0;
  uint64_t voided    = 0;
  uint64_t discarded = 0;
  // copies to be discarded for QMAX_SDU that left whole
  uint64_t    discard_leaks = 0;
  std::string first_discard_leak;
  std::array<uint64_t, NUM_PORTS> delivered_per_port{};
  std::array<uint64_t, NUM_PORTS> octets_per_port{};
  std::array<uint64_t, NUM_PORTS> aborts_per_port{};
  std::array<uint64_t, NUM_CLASSES> dropped_per_class{};

  // first-beat and last-beat latency, by ingress rate (0: 10 Gb/s, 1: 1 Gb/s)
  LatencyStats first_beat[2];
  LatencyStats last_beat[2];
  LatencyStats first_beat_from[NUM_PORTS];

 private:
  using FlowKey = std::tuple<int, int, int, int>;
  using CopyKey = std::pair<uint32_t, int>;

  void remove_from_flow(const Expected& expected);

  std::map<CopyKey, Expected>              expected_;
  std::map<FlowKey, std::deque<uint32_t>>  flows_;
  std::set<CopyKey>                        skipped_;
  std::set<uint32_t>                       voided_ids_;
  // Aborted cut-through copies that left before their frame had arrived
  std::map<CopyKey, std::pair<bool, Frame>> early_aborts_;
};

}  // namespace tb
