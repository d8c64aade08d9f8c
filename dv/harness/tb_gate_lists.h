// ============================================================================
// tb_gate_lists.h : port list helpers shared by the gate tests
// ============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"

namespace tb {
namespace gate_lists {

// Gate edges and frame ends may be off by one cycle of 2.083 ns.
constexpr uint64_t TOLERANCE_NS = 3;
// Time from a frame reaching its queue to its first byte on the wire that the
// tests allow the scheduler, buffer and editor
constexpr uint64_t RELEASE_NS   = 1000;

void     check(bool condition, const std::string& reason);
uint64_t station(int port, int index);
uint64_t wire_ns(int port, size_t bytes);

// ----------------------------------------------------------------------------
// Lists
// ----------------------------------------------------------------------------
ScheduleEntry entry(uint8_t gates, uint32_t interval, int op = RBT_SCH_OP_SET_GATES);
ScheduleList  make_list(uint64_t base, uint32_t cycle, uint32_t ext, std::vector<ScheduleEntry> entries);
uint32_t      list_length(const ScheduleList& list);
void          program(Env& env, int port, const ScheduleList& list);
uint64_t      request_change(Env& env, int port, uint8_t admin_gates = 0xFF);
void          finish_change(Env& env, int port, uint64_t change);
uint64_t      future_base(Env& env, uint64_t lead);
void          report_gates(Env& env);
void          start(Env& env);
void          open_all(Env& env, const std::vector<int>& ports, uint64_t lead);

// Failed checks of a test, reported together after its figures
struct Verdict {
  std::vector<std::string> errors;

  void expect(bool condition, const std::string& reason) {
    if (!condition) errors.push_back(reason);
  }

  void done() const;
};

// Part of a test split into runs named _a, _b and so on
int part_of(const Env& env, int parts);

// ----------------------------------------------------------------------------
// Kinds of time
// ----------------------------------------------------------------------------
// The Gate Control Lists section allows a time that advances by at most
// 16 ns over any seven cycles, and a 480 MHz time whose moves lie at least
// 256 cycles apart and, counted as 3 ns, keep 17 ns over seven cycles and
// 240 ns over 112.
constexpr int64_t  SEVEN_NS          = 16;
constexpr int64_t  RULE_SHORT_NS     = 17;
constexpr size_t   RULE_SHORT_CYCLES = 7;
constexpr int64_t  RULE_LONG_NS      = 240;
constexpr size_t   RULE_LONG_CYCLES  = 112;
constexpr uint64_t RULE_MOVE_GAP     = 256;

enum class TimeRuleKind { clock, seven, moves };

// Checks every sample of the time against the kind of time a test drives
struct TimeRule {
  TimeRuleKind        kind;
  bool                active;
  bool                have      = false;
  uint64_t            last_ns   = 0;
  uint64_t            last_move = ~0ull;
  std::deque<int64_t> counted;
  int64_t             short_max = 0;
  uint64_t            short_top = 0;
  int64_t             long_max  = 0;
  uint64_t            gap_min   = ~0ull;
  uint64_t            broken    = 0;
  std::string         first_broken;

  explicit TimeRule(TimeRuleKind chosen, bool on = true) : kind(chosen), active(on) {}

  void fail(const std::string& text);
  void sample(uint64_t cycle, uint64_t time_ns);
};

// ----------------------------------------------------------------------------
// Frames against the gates
// ----------------------------------------------------------------------------
struct WireCheck {
  Env&                                       env;
  std::map<uint32_t, int>                    class_of;
  std::map<uint32_t, uint64_t>               queued_at;
  uint64_t                                   frames     = 0;
  uint64_t                                   checked    = 0;
  uint64_t                                   exempt     = 0;
  uint64_t                                   margin_min = ~0ull;
  std::vector<std::pair<uint64_t, uint64_t>> exempt_spans;

  struct Sent {
    uint32_t id;
    int      port;
    int      cls;
    bool     express;
    uint64_t start;
    uint64_t end;
    size_t   bytes;
  };
  std::vector<Sent> sent;

  explicit WireCheck(Env& environment) : env(environment) {
    env.on_tx_hook = [this](const TxCollected& item) { observe(item); };
    env.on_rx_hook = [this](int, const Frame& frame) {
      queued_at[frame.id] = env.gate_checker.time_at(frame.last_cycle);
    };
  }
  ~WireCheck() {
    env.on_tx_hook = nullptr;
    env.on_rx_hook = nullptr;
  }

  uint32_t send(int ingress, int egress, int cls, size_t length, int index) {
    FrameSpec spec;
    spec.da     = station(egress, 0x100 + index % 64);
    spec.sa     = station(ingress, 0x10 + cls);
    spec.vid    = 10;
    spec.pcp    = cls;
    spec.length = length;
    uint32_t id = env.send(ingress, spec);
    class_of[id] = cls;
    return id;
  }

  void observe(const TxCollected& item) {
    uint32_t id = 0;
    if (!find_id(item.frame.bytes, id)) return;
    auto found = class_of.find(id);
    check(found != class_of.end(), format("port %d: frame id %u of no known class", item.port, id));
    int      cls   = found->second;
    uint64_t start = env.gate_checker.time_at(item.frame.first_cycle);
    uint64_t end   = start + wire_ns(item.port, item.frame.bytes.size());
    frames++;
    sent.push_back(Sent{id, item.port, cls, item.express, start, end, item.frame.bytes.size()});
    if (!env.model.sched.enabled(item.port)) return;
    for (const auto& span : exempt_spans)
      if (start < span.second && end > span.first) {
        exempt++;
        return;
      }

    // no byte of the frame after the close of its gate
    uint64_t close = env.model.sched.next_close(item.port, cls, start + TOLERANCE_NS, end);
    checked++;
    if (close != ~0ull && close + TOLERANCE_NS < end)
      throw Failure(format("port %d: frame id %u of class %d (%zu bytes, %s) on the wire from %llu to %llu ns, "
                           "but its gate closes at %llu ns",
                           item.port, id, cls, item.frame.bytes.size(), item.express ? "express" : "preemptable",
                           (unsigned long long)start, (unsigned long long)end, (unsigned long long)close));
    uint64_t horizon = env.model.sched.next_close(item.port, cls, start + TOLERANCE_NS, end + 100000);
    if (horizon != ~0ull) margin_min = std::min(margin_min, horizon - end);
  }

  void report(const char* prefix) {
    env.figure(format("%s_frames_on_wire", prefix), static_cast<double>(frames), "frames");
    env.figure(format("%s_frames_checked", prefix), static_cast<double>(checked), "frames");
    if (exempt) env.figure(format("%s_frames_across_step", prefix), static_cast<double>(exempt), "frames");
    if (margin_min != ~0ull)
      env.figure(format("%s_close_margin_min", prefix), static_cast<double>(margin_min), "ns");
  }
};

}  // namespace gate_lists
}  // namespace tb
