// ============================================================================
// test_gate_move.cpp : port gate lists under forward moves of the time
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <numeric>
#include <string>
#include <vector>

#include "Vrbt_top.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_gate_lists.h"
#include "verilated.h"

namespace tb {

void test_gate_move(Env& env);

using namespace gate_lists;

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr int      MOVE_PARTS     = 5;
constexpr int      PHASE_PART     = 4;
constexpr int      MOVES_PER_PART = 130;
constexpr uint64_t GAP_MIN        = 300;
constexpr uint64_t GAP_MAX        = 600;
constexpr int64_t  MOVE_MIN_NS    = 4;
constexpr int64_t  MOVE_MAX_NS    = 16;
constexpr int64_t  STEP_NS        = 17;
constexpr size_t   LIST_ENTRIES   = 20;
constexpr uint32_t INTERVAL_MIN   = 16;
constexpr uint32_t INTERVAL_MAX   = 60;
constexpr uint32_t CUT_MAX        = 10;
constexpr uint64_t CHANGE_LEAD    = 3500;
constexpr uint64_t LIST_LEAD      = 48;
constexpr uint64_t AFTER_MOVE     = 120;
constexpr uint64_t LAG_LIMIT      = 2000;
constexpr uint64_t FOREVER_NS     = ~0ull;

// Phase corrections of part e, in units of the time unit (a third of a ps)
constexpr uint64_t CORRECTION_MIN = 1 * 3000;
constexpr uint64_t CORRECTION_MAX = 13 * 3000;

const std::vector<int> LISTED_PORTS = {0, 2};
const std::vector<int> FRESH_PORTS  = {1, 3, 4, 5, 6, 7};

enum Kind { RANDOM, ENTRY_EDGE, CUT_CYCLE_END, CUT_END_AHEAD, CHANGE, FIRST_CHANGE, EXTENSION, KINDS };
const char* const KIND_NAMES[KINDS] = {"random", "entry_edge", "cut_cycle_end", "cut_end_ahead",
                                       "change", "first_change", "extension"};

uint64_t sample_at(uint64_t units) { return units / 3000; }

// ----------------------------------------------------------------------------
// Lists
// ----------------------------------------------------------------------------
// Twenty entries, each with gate states of its own, two runs of three 16 ns
// entries, and a cycle that matches the intervals, cuts the last entry to
// 1 to 10 ns or outlasts it.
ScheduleList move_list(std::mt19937_64& rng) {
  std::vector<uint8_t> gates(256);
  std::iota(gates.begin(), gates.end(), 0);
  std::shuffle(gates.begin(), gates.end(), rng);

  ScheduleList list;
  for (size_t i = 0; i < LIST_ENTRIES; i++) {
    uint32_t interval = INTERVAL_MIN + static_cast<uint32_t>(rng() % (INTERVAL_MAX - INTERVAL_MIN + 1));
    int      op       = RBT_SCH_OP_SET_GATES;
    if (rng() % 4 == 0) op = rng() % 2 ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    list.entries.push_back(entry(gates[i], interval, op));
  }
  size_t first_run  = 1 + rng() % 6;
  size_t second_run = 10 + rng() % 7;
  for (size_t i = 0; i < 3; i++) {
    list.entries[first_run + i].interval  = INTERVAL_MIN;
    list.entries[second_run + i].interval = INTERVAL_MIN;
  }

  uint32_t total = list_length(list);
  uint32_t last  = list.entries.back().interval;
  switch (rng() % 20) {
    case 0: case 1: case 2: case 3: case 4: case 5: case 6: case 7:
      list.cycle = total;
      break;
    case 8: case 9: case 10: case 11: case 12: case 13: case 14: {
      // The cut entry and entry 0 carry opposite hold operations, so that a
      // move across both shows only the net value.
      list.cycle = total - last + 1 + static_cast<uint32_t>(rng() % CUT_MAX);
      bool hold  = rng() % 2;
      list.entries.back().op  = hold ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
      list.entries.front().op = hold ? RBT_SCH_OP_SET_AND_RELEASE : RBT_SCH_OP_SET_AND_HOLD;
      break;
    }
    default:
      list.cycle = total + INTERVAL_MIN + static_cast<uint32_t>(rng() % INTERVAL_MAX);
      break;
  }
  list.ext = rng() % 2 ? 0 : list.cycle / 4 + static_cast<uint32_t>(rng() % (list.cycle / 4));
  return list;
}

// Constant stretches of the port schedule that overlap [from, to)
std::vector<GateSegment> segments(const SchedModel& model, int port, uint64_t from, uint64_t to) {
  std::vector<GateSegment> parts;
  uint64_t                 time = from;
  while (time < to) {
    GateSegment part = model.segment(port, time);
    parts.push_back(part);
    if (part.end <= time) break;
    time = part.end;
  }
  return parts;
}

// Start of the oper cycle that holds a time, and whether a change at that
// time extends the cycle before it
uint64_t cycle_start_at(const ScheduleList& oper, uint64_t time_ns) {
  return time_ns - (time_ns - oper.base) % oper.cycle;
}

bool extends(const ScheduleList& oper, uint64_t change) {
  uint64_t start = cycle_start_at(oper, change);
  return change > start && change - start < oper.ext;
}

// ----------------------------------------------------------------------------
// Mover
// ----------------------------------------------------------------------------
// Plans each move 300 to 600 cycles after the one before and applies it at
// the start of its cycle. A move is placed only where the six advances before
// it are 2 ns, and the time unit puts the next 3 ns advance twelve cycles
// after it, so that every seven cycles advance by at most 15 ns with the
// move counted as 3 ns. In part e a move is a phase correction of 1 to 13 ns
// at any cycle, and the clock keeps the phase it lands on, so the next 3 ns
// advance can follow within the same seven cycles.
struct Target {
  Kind     kind       = RANDOM;
  int      port       = -1;
  uint64_t landing    = 0;
  uint64_t before_min = 0;
  uint64_t before_max = FOREVER_NS;
};

struct Mover {
  Env&     env;
  bool     phase         = false;
  bool     active        = false;
  uint64_t planned_cycle = 0;
  int64_t  planned_move  = 0;
  uint64_t planned_units = 0;
  Target   planned;
  uint64_t last_cycle    = 0;
  int64_t  last_move     = 0;
  uint64_t applied       = 0;
  uint64_t of_largest    = 0;
  uint64_t fallbacks     = 0;
  uint64_t after_three   = 0;
  std::array<uint64_t, KINDS> of_kind{};
  std::string error;

  explicit Mover(Env& environment) : env(environment) {}

  uint64_t time_at(uint64_t cycle) const {
    return sample_at(env.time.units() + (cycle - env.cycle) * UNITS_PER_CYCLE);
  }
  bool room_at(uint64_t cycle) const { return phase || time_at(cycle - 1) - time_at(cycle - 7) == 12; }

  uint64_t units_at(uint64_t cycle) const { return env.time.units() + (cycle - env.cycle) * UNITS_PER_CYCLE; }

  // Corrections that bring the sample of a cycle to first_ns to last_ns
  bool correction_range(uint64_t cycle, uint64_t first_ns, uint64_t last_ns, uint64_t& low, uint64_t& high) const {
    uint64_t natural = units_at(cycle);
    low              = std::max(CORRECTION_MIN, first_ns * 3000 > natural ? first_ns * 3000 - natural : 0);
    high             = CORRECTION_MAX;
    if (last_ns != FOREVER_NS) {
      if ((last_ns + 1) * 3000 <= natural) return false;
      high = std::min(high, (last_ns + 1) * 3000 - 1 - natural);
    }
    return low <= high;
  }

  // Largest advance over seven cycles around a correction, the move counted
  // as 3 ns
  int64_t peak_short(uint64_t cycle, uint64_t units) const {
    auto sample = [&](uint64_t at) { return static_cast<int64_t>((units_at(at) + (at >= cycle ? units : 0)) / 3000); };
    int64_t peak = 0;
    for (uint64_t first = cycle - RULE_SHORT_CYCLES; first < cycle; first++) {
      int64_t sum = 0;
      for (uint64_t at = first + 1; at <= first + RULE_SHORT_CYCLES; at++)
        sum += std::min<int64_t>(3, sample(at) - sample(at - 1));
      peak = std::max(peak, sum);
    }
    return peak;
  }

  // Half of the corrections are taken among those that make seven cycles
  // advance by 17 ns, where the range holds any.
  uint64_t choose_units(uint64_t cycle, uint64_t low, uint64_t high) {
    if (env.rng() % 2) {
      std::vector<uint64_t> peaks;
      uint64_t              stride = std::max<uint64_t>(1, (high - low) / 64);
      for (uint64_t units = low; units <= high; units += stride)
        if (peak_short(cycle, units) == RULE_SHORT_NS) peaks.push_back(units);
      if (!peaks.empty()) return peaks[env.rng() % peaks.size()];
    }
    return low + env.rng() % (high - low + 1);
  }

  void start() {
    active = true;
    plan();
  }

  void on_cycle() {
    if (!active || env.cycle != planned_cycle) return;
    const GateChecker& checker = env.gate_checker;
    bool               three   = checker.time_at(env.cycle - 1) - checker.time_at(env.cycle - 7) != 12;
    if (three && !phase) {
      if (error.empty())
        error = format("testbench: the move planned for cycle %llu follows an advance of 3 ns",
                       (unsigned long long)env.cycle);
      plan();
      return;
    }
    if (three) after_three++;
    if (phase) env.time.correct(planned_units);
    else env.time.move(planned_move);
    if (planned.kind != RANDOM && env.time.ns() != planned.landing && error.empty())
      error = format("testbench: %s move lands at %llu ns, planned %llu ns", KIND_NAMES[planned.kind],
                     (unsigned long long)env.time.ns(), (unsigned long long)planned.landing);
    if (env.options.trace)
      std::printf("move cycle %llu by %lld ns to %llu ns, %s port %d\n", (unsigned long long)env.cycle,
                  (long long)planned_move, (unsigned long long)env.time.ns(), KIND_NAMES[planned.kind], planned.port);
    last_cycle = env.cycle;
    last_move  = planned_move;
    applied++;
    of_kind[planned.kind]++;
    if (planned_move == MOVE_MAX_NS) of_largest++;
    plan();
  }

  // Cycles of the window from which a move of 4 to 16 ns lands on the
  // target, with the sample before it within the bounds of the target
  bool take(const Target& target) {
    struct Found {
      uint64_t cycle;
      int64_t  move;
      uint64_t low;
      uint64_t high;
    };
    std::vector<Found> found;
    for (uint64_t cycle = env.cycle + GAP_MIN; cycle <= env.cycle + GAP_MAX; cycle++) {
      uint64_t before = time_at(cycle - 1);
      if (!room_at(cycle) || before < target.before_min || before >= target.before_max) continue;
      if (target.landing < before + MOVE_MIN_NS || target.landing > before + MOVE_MAX_NS) continue;
      uint64_t low  = 0;
      uint64_t high = 0;
      if (phase && !correction_range(cycle, target.landing, target.landing, low, high)) continue;
      found.push_back({cycle, static_cast<int64_t>(target.landing - before), low, high});
    }
    if (found.empty()) return false;
    const Found& pick = found[env.rng() % found.size()];
    planned           = target;
    planned_cycle     = pick.cycle;
    planned_move      = pick.move;
    if (phase) planned_units = choose_units(pick.cycle, pick.low, pick.high);
    return true;
  }

  // A move of random size at a random cycle of the window. With a target
  // ahead, it lands 640 to 1,240 ns before it, so that the next window can
  // reach the target.
  void take_random(uint64_t ahead_of) {
    if (phase) {
      take_correction(ahead_of);
      return;
    }
    std::vector<std::pair<uint64_t, int64_t>> found;
    for (uint64_t cycle = env.cycle + GAP_MIN; cycle <= env.cycle + GAP_MAX; cycle++) {
      if (!room_at(cycle)) continue;
      int64_t before = static_cast<int64_t>(time_at(cycle - 1));
      int64_t low    = MOVE_MIN_NS;
      int64_t high   = MOVE_MAX_NS;
      if (ahead_of != FOREVER_NS) {
        low  = std::max<int64_t>(low, static_cast<int64_t>(ahead_of) - 1240 - before);
        high = std::min<int64_t>(high, static_cast<int64_t>(ahead_of) - 640 - before);
      }
      if (low > high) continue;
      int64_t move = env.rng() % 4 == 0 ? high : low + static_cast<int64_t>(env.rng() % (high - low + 1));
      found.push_back({cycle, move});
    }
    if (found.empty() && ahead_of != FOREVER_NS) {
      take_random(FOREVER_NS);
      return;
    }
    auto pick     = found[env.rng() % found.size()];
    planned       = Target{};
    planned_cycle = pick.first;
    planned_move  = pick.second;
  }

  // A correction of random size at a random cycle of the window, with the
  // same landing bounds as take_random
  void take_correction(uint64_t ahead_of) {
    std::vector<std::array<uint64_t, 3>> found;
    for (uint64_t cycle = env.cycle + GAP_MIN; cycle <= env.cycle + GAP_MAX; cycle++) {
      uint64_t first = 0;
      uint64_t last  = FOREVER_NS;
      if (ahead_of != FOREVER_NS) {
        first = ahead_of - 1240;
        last  = ahead_of - 640;
      }
      uint64_t low  = 0;
      uint64_t high = 0;
      if (correction_range(cycle, first, last, low, high)) found.push_back({cycle, low, high});
    }
    if (found.empty() && ahead_of != FOREVER_NS) {
      take_correction(FOREVER_NS);
      return;
    }
    const auto& pick = found[env.rng() % found.size()];
    planned          = Target{};
    planned_cycle    = pick[0];
    planned_units    = choose_units(pick[0], pick[1], pick[2]);
    planned_move     = static_cast<int64_t>((units_at(pick[0]) + planned_units) / 3000 - time_at(pick[0] - 1));
  }

  // Pending changes come first, then entry edges and cut cycle ends
  void plan() {
    const SchedModel& model = env.model.sched;
    uint64_t          from  = time_at(env.cycle + GAP_MIN);
    uint64_t          to    = time_at(env.cycle + GAP_MAX) + MOVE_MAX_NS;

    std::vector<Target> urgent;
    uint64_t            later = FOREVER_NS;
    for (int p = 0; p < NUM_PORTS; p++) {
      if (!model.enabled(p) || !model.pending(p)) continue;
      uint64_t change = model.pending_time(p);
      Target   target;
      target.port    = p;
      target.landing = change + env.rng() % 3;
      target.kind    = model.running(p) ? CHANGE : FIRST_CHANGE;
      if (model.running(p)) {
        const ScheduleList& oper  = model.oper(p);
        uint64_t            start = cycle_start_at(oper, change);
        if (extends(oper, change)) {
          Target ending  = target;
          ending.kind    = EXTENSION;
          ending.landing = start - 2 + env.rng() % 5;
          urgent.push_back(ending);
        } else if (change > start && change - start <= 2 && env.rng() % 2) {
          target.before_max = start;
        }
      }
      urgent.push_back(target);
    }
    std::shuffle(urgent.begin(), urgent.end(), env.rng);
    auto ending =
        std::find_if(urgent.begin(), urgent.end(), [](const Target& target) { return target.kind == EXTENSION; });
    if (ending != urgent.end() && env.rng() % 3) std::iter_swap(urgent.begin(), ending);
    for (const Target& target : urgent) {
      if (target.landing >= from && target.landing < to && take(target)) return;
      if (target.landing >= to) later = std::min(later, target.landing);
    }
    if (later != FOREVER_NS && later < to + 1240) {
      take_random(later);
      return;
    }

    // Edges of a running list: 0 to 2 ns past the start of a 16 ns entry
    // whose next entry is 16 ns too, past a cycle end that cut the last
    // entry short, or 44 to 48 ns before such a cut entry, so that the move
    // brings it and the cycle end within the 48 ns the lists run ahead. A
    // cycle that a pending change may extend is left out.
    int choice = static_cast<int>(env.rng() % 10);
    if (choice >= 4) {
      std::vector<Target> targets;
      for (int p = 0; p < NUM_PORTS; p++) {
        if (!model.enabled(p) || !model.running(p)) continue;
        const ScheduleList&      oper  = model.oper(p);
        uint64_t                 limit = FOREVER_NS;
        if (model.pending(p)) limit = cycle_start_at(oper, model.pending_time(p)) - oper.cycle;
        std::vector<GateSegment> parts = segments(model, p, from - MOVE_MAX_NS, to + LIST_LEAD);
        for (size_t i = 0; i + 1 < parts.size() && parts[i + 1].end < limit; i++) {
          const GateSegment& part   = parts[i];
          uint64_t           length = part.end - part.start;
          Target             target;
          target.port    = p;
          target.landing = part.start + env.rng() % 3;
          if (choice < 7 && length == INTERVAL_MIN && parts[i + 1].end - parts[i + 1].start == INTERVAL_MIN) {
            target.kind = ENTRY_EDGE;
            targets.push_back(target);
          }
          bool cut = part.index + 1 == static_cast<int>(oper.entries.size()) &&
                     length < oper.entries.back().interval && length <= CUT_MAX;
          if (choice >= 7 && cut && choice < 9) {
            target.kind    = CUT_CYCLE_END;
            target.landing = part.end + env.rng() % 3;
            if (env.rng() % 3) target.before_max = part.start;
            else target.before_min = part.start;
            targets.push_back(target);
          }
          if (choice == 9 && cut) {
            target.kind       = CUT_END_AHEAD;
            target.landing    = part.start - LIST_LEAD + env.rng() % 5;
            target.before_max = part.start - LIST_LEAD;
            targets.push_back(target);
          }
        }
      }
      std::shuffle(targets.begin(), targets.end(), env.rng);
      for (const Target& target : targets)
        if (take(target)) return;
      fallbacks++;
    }
    take_random(FOREVER_NS);
  }
};

// ----------------------------------------------------------------------------
// Edge watch
// ----------------------------------------------------------------------------
// Gives each change of the expected gate states of a port its lag: the
// cycle in which o_gate_state first shows it less the cycle of the first
// sample at or after the edge.
struct EdgeWatch {
  struct Port {
    uint8_t  expected = 0xFF;
    uint8_t  before   = 0xFF;
    uint64_t since    = 0;
    uint64_t wrong    = 0;
    uint64_t settled  = 0;
    bool     waiting  = false;
    bool     near     = false;
  };

  Env&                          env;
  const Mover&                  mover;
  bool                          active = false;
  std::array<Port, NUM_PORTS>   ports{};
  std::array<uint64_t, 4>       lags{};
  uint64_t                      edges         = 0;
  uint64_t                      near_edges    = 0;
  uint64_t                      passed_over   = 0;
  uint64_t                      never_shown   = 0;
  uint64_t                      lag_max       = 0;
  uint64_t                      near_lag_max  = 0;
  uint64_t                      wrong_max     = 0;
  std::string                   first_late;

  EdgeWatch(Env& environment, const Mover& moves) : env(environment), mover(moves) {}

  void restart() {
    for (int p = 0; p < NUM_PORTS; p++) {
      ports[p]          = Port{};
      ports[p].expected = env.model.sched.expect(p).gates;
      ports[p].before   = ports[p].expected;
    }
    active = true;
  }

  void record(int p, uint64_t lag, bool shown) {
    Port& port = ports[p];
    edges++;
    lags[std::min<uint64_t>(lag, lags.size() - 1)]++;
    lag_max = std::max(lag_max, lag);
    if (port.near) {
      near_edges++;
      near_lag_max = std::max(near_lag_max, lag);
    }
    if (lag > 2 && first_late.empty())
      first_late = format("port %d %s 0x%02x %llu cycles after its first sample at %llu ns, %lld cycles after "
                          "the last move",
                          p, shown ? "showed" : "had not shown", port.expected, (unsigned long long)lag,
                          (unsigned long long)env.gate_checker.time_at(port.since),
                          (long long)port.since - (long long)mover.last_cycle);
    port.waiting = false;
  }

  void on_cycle() {
    if (!active || env.cycle < 2) return;
    for (int p = 0; p < NUM_PORTS; p++) {
      Port&   port  = ports[p];
      uint8_t model = env.model.sched.expect(p).gates;
      uint8_t gates = static_cast<uint8_t>(env.top->o_gate_state >> (8 * p));

      // The write that sets GATE_ENABLE may take effect in any of its cycles.
      if (!env.model.sched.enabled(p)) port.settled = env.cycle + 3;
      if (env.cycle <= port.settled) {
        port.expected = model;
        port.before   = model;
        continue;
      }

      if (port.waiting && gates == port.expected) record(p, env.cycle - port.since, true);
      if (model != port.expected) {
        if (port.waiting) {
          passed_over++;
          record(p, env.cycle - port.since, false);
        }
        port.expected = model;
        port.since    = env.cycle - 1;
        port.waiting  = gates != model;
        port.near     = mover.applied && port.since - mover.last_cycle < AFTER_MOVE;
      }
      if (port.waiting && env.cycle - port.since > LAG_LIMIT) {
        never_shown++;
        record(p, env.cycle - port.since, false);
      }

      // longest run of cycles that show neither of the last two samples
      port.wrong  = gates == model || gates == port.before ? 0 : port.wrong + 1;
      port.before = model;
      wrong_max   = std::max(wrong_max, port.wrong);
    }
  }
};

// ----------------------------------------------------------------------------
// Register polling
// ----------------------------------------------------------------------------
struct StatusReads {
  uint64_t    list_reads     = 0;
  uint64_t    restarting     = 0;
  uint64_t    count_reads    = 0;
  uint64_t    count_nonzero  = 0;
  std::string first_restarting;
  std::string first_count;
};

// LIST_STATUS of every gated port in turn and STEP_COUNT every eighth read,
// until the time given
void poll(Env& env, const Mover& mover, StatusReads& reads, uint64_t until_ns) {
  int turn = 0;
  while (env.time.ns() < until_ns) {
    if (turn++ % 8 == 7) {
      uint32_t count = env.read_ok(RBT_SCH_STEP_COUNT);
      reads.count_reads++;
      if (count && reads.count_nonzero++ == 0)
        reads.first_count = format("STEP_COUNT reads %u, %lld cycles after a move of %lld ns", count,
                                   (long long)(env.cycle - mover.last_cycle), (long long)mover.last_move);
      continue;
    }
    std::vector<int> gated;
    for (int p = 0; p < NUM_PORTS; p++)
      if (env.model.sched.enabled(p)) gated.push_back(p);
    if (gated.empty()) {
      env.run(8);
      continue;
    }
    int      port   = gated[turn % gated.size()];
    uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(port));
    reads.list_reads++;
    if ((status & RBT_SCH_STATUS_RESTARTING) && reads.restarting++ == 0)
      reads.first_restarting = format("port %d: LIST_STATUS 0x%08x %lld cycles after a move of %lld ns", port,
                                      status, (long long)(env.cycle - mover.last_cycle), (long long)mover.last_move);
  }
}

// ----------------------------------------------------------------------------
// Verdict
// ----------------------------------------------------------------------------


}  // namespace

// ----------------------------------------------------------------------------
// gate_move_a to _e
// ----------------------------------------------------------------------------
// Ports 0 (10 Gb/s) and 2 (1 Gb/s) run lists from the start, and the other
// ports wait on their admin gate states until a first change, which a move
// lands on. List changes follow one another on random ports. Part e moves the
// time by phase corrections.
void test_gate_move(Env& env) {
  int part = part_of(env, MOVE_PARTS);
  start(env);
  env.rng.seed(env.options.seed * 1000003ull + 104729ull * static_cast<uint64_t>(part + 1));
  env.gate_checker.count_mismatches = true;
  env.figure("gate_move_part", part, "");

  int         wanted    = MOVES_PER_PART;
  const char* moves_arg = env.context->commandArgsPlusMatch("moves=");
  if (moves_arg[0]) wanted = std::atoi(moves_arg + std::strlen("+moves="));

  Verdict  verdict;
  uint32_t threshold = env.read_ok(RBT_SCH_TIME_STEP_THRESH);
  env.figure("time_step_thresh", threshold, "ns");
  verdict.expect(threshold == SchedModel::STEP_THRESH_RESET,
                 format("TIME_STEP_THRESH reads %u after reset, expected %u", threshold,
                        SchedModel::STEP_THRESH_RESET));

  // running lists on a 10 Gb/s and a 1 Gb/s port
  std::vector<uint64_t> changes;
  for (int p : LISTED_PORTS) {
    ScheduleList list = move_list(env.rng);
    list.base         = future_base(env, 4000);
    program(env, p, list);
    changes.push_back(request_change(env, p));
  }
  for (size_t i = 0; i < LISTED_PORTS.size(); i++) finish_change(env, LISTED_PORTS[i], changes[i]);
  env.run(1000);

  Mover       mover(env);
  EdgeWatch   watch(env, mover);
  StatusReads reads;
  TimeRule    rule{TimeRuleKind::moves, false};
  mover.phase       = part == PHASE_PART;
  env.on_cycle_hook = [&] {
    rule.sample(env.cycle - 1, env.gate_checker.time_at(env.cycle - 1));
    mover.on_cycle();
    watch.on_cycle();
  };
  watch.restart();
  rule.active = true;
  mover.start();

  // one list change at a time, every third on a port that runs no list yet
  size_t fresh       = 0;
  int    changes_run = 0;
  int    extended    = 0;
  for (int round = 0; static_cast<int>(mover.applied) < wanted; round++) {
    int port = LISTED_PORTS[env.rng() % LISTED_PORTS.size()];
    if (round % 3 == 2 && fresh < FRESH_PORTS.size()) port = FRESH_PORTS[fresh++];
    else if (fresh && env.rng() % 3 == 0) port = FRESH_PORTS[env.rng() % fresh];

    ScheduleList list = move_list(env.rng);
    uint8_t      admin = 0xFF;
    if (env.model.sched.running(port)) {
      const ScheduleList& oper  = env.model.sched.oper(port);
      uint64_t            start = cycle_start_at(oper, env.time.ns() + CHANGE_LEAD) + oper.cycle;
      uint64_t            offset = 0;
      switch (env.rng() % 4) {
        case 0:  offset = 0; break;
        case 1:  offset = 1 + env.rng() % 2; break;
        case 2:  offset = oper.ext > 3 ? 3 + env.rng() % (oper.ext - 3) : 3 + env.rng() % (oper.cycle - 3); break;
        default: offset = 3 + env.rng() % (oper.cycle - 3); break;
      }
      list.base = start + offset;
      if (extends(oper, list.base)) extended++;
    } else {
      list.base = future_base(env, CHANGE_LEAD + env.rng() % 800);
      admin     = static_cast<uint8_t>(env.rng());
    }
    program(env, port, list);
    uint64_t change = request_change(env, port, admin);
    changes_run++;
    poll(env, mover, reads, change + 200);
    finish_change(env, port, change);
    poll(env, mover, reads, env.time.ns() + 1000 + env.rng() % 4000);
  }
  mover.active = false;
  poll(env, mover, reads, env.time.ns() + 2000);
  rule.active = false;
  uint32_t count_after_moves = env.read_ok(RBT_SCH_STEP_COUNT);
  watch.active = false;

  // One move of 17 ns, above the threshold at its reset value, is a step.
  // Every running list restarts, and LIST_STATUS shows it until the end.
  std::vector<int> running;
  for (int p = 0; p < NUM_PORTS; p++)
    if (env.model.sched.enabled(p) && env.model.sched.running(p)) running.push_back(p);
  uint64_t restarts_before = env.gate_checker.restarts;
  env.move_time(STEP_NS);
  uint64_t step_cycle = env.cycle;
  env.run(3);

  std::array<bool, NUM_PORTS>     seen_restarting{};
  std::array<uint64_t, NUM_PORTS> restart_end{};
  size_t                          ended = 0;
  while (ended < running.size() && env.cycle - step_cycle < 2 * GateChecker::RESTART_LIMIT) {
    for (int p : running) {
      if (restart_end[p]) continue;
      uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(p));
      if (status & RBT_SCH_STATUS_RESTARTING) {
        seen_restarting[p] = true;
      } else {
        restart_end[p] = env.cycle - step_cycle;
        ended++;
      }
    }
  }
  uint32_t count_after_step = env.read_ok(RBT_SCH_STEP_COUNT);
  env.run(2000);
  env.on_cycle_hook = nullptr;

  int         never_restarting = 0;
  int         still_restarting = 0;
  uint64_t    restart_read_max = 0;
  std::string first_restart_error;
  for (int p : running) {
    restart_read_max = std::max(restart_read_max, restart_end[p]);
    if (!seen_restarting[p]) never_restarting++;
    if (!restart_end[p]) still_restarting++;
    if ((!seen_restarting[p] || !restart_end[p]) && first_restart_error.empty())
      first_restart_error = format("port %d: LIST_STATUS bit 1 %s", p,
                                   restart_end[p] ? "never read set after the step"
                                                  : "still set 2,000 cycles after the step");
  }

  env.finish();
  report_gates(env);
  env.figure("moves_applied", static_cast<double>(mover.applied), "moves");
  for (int kind = 0; kind < KINDS; kind++)
    env.figure(format("moves_%s", KIND_NAMES[kind]), static_cast<double>(mover.of_kind[kind]), "moves");
  env.figure("moves_of_16_ns", static_cast<double>(mover.of_largest), "moves");
  env.figure("moves_without_target", static_cast<double>(mover.fallbacks), "moves");
  env.figure("moves_after_3_ns_advance", static_cast<double>(mover.after_three), "moves");
  env.figure("time_over_7_cycles_max", static_cast<double>(rule.short_max), "ns");
  env.figure("time_windows_at_17_ns", static_cast<double>(rule.short_top), "windows");
  env.figure("time_over_112_cycles_max", static_cast<double>(rule.long_max), "ns");
  env.figure("move_spacing_min", static_cast<double>(rule.gap_min), "cycles");
  env.figure("list_changes_requested", changes_run, "changes");
  env.figure("list_changes_extending", extended, "changes");
  env.figure("edges_checked", static_cast<double>(watch.edges), "edges");
  env.figure("edges_within_120_after_move", static_cast<double>(watch.near_edges), "edges");
  for (size_t lag = 0; lag < watch.lags.size(); lag++)
    env.figure(format("edges_at_delay_%zu%s", lag, lag + 1 == watch.lags.size() ? "_or_more" : ""),
               static_cast<double>(watch.lags[lag]), "edges");
  env.figure("edge_delay_max", static_cast<double>(watch.lag_max), "cycles");
  env.figure("edge_delay_after_move_max", static_cast<double>(watch.near_lag_max), "cycles");
  env.figure("states_passed_over", static_cast<double>(watch.passed_over), "edges");
  env.figure("cycles_against_schedule_run_max", static_cast<double>(watch.wrong_max), "cycles");
  env.figure("list_status_reads", static_cast<double>(reads.list_reads), "reads");
  env.figure("list_status_restarting", static_cast<double>(reads.restarting), "reads");
  env.figure("step_count_reads", static_cast<double>(reads.count_reads), "reads");
  env.figure("step_count_nonzero", static_cast<double>(reads.count_nonzero), "reads");
  env.figure("step_count_after_moves", count_after_moves, "steps");
  env.figure("step_count_after_step", count_after_step, "steps");
  env.figure("ports_running_at_step", static_cast<double>(running.size()), "ports");
  env.figure("ports_restarted_by_step", static_cast<double>(env.gate_checker.restarts - restarts_before), "ports");
  env.figure("restart_read_clear_after_step_max", static_cast<double>(restart_read_max), "cycles");
  env.figure("restart_cycles_max", static_cast<double>(env.gate_checker.restart_max), "cycles");

  verdict.expect(mover.error.empty(), mover.error);
  verdict.expect(rule.broken == 0, format("testbench: the time broke the rule of the Gate Control Lists section %llu "
                                          "times, first: %s",
                                          (unsigned long long)rule.broken, rule.first_broken.c_str()));
  if (mover.phase && wanted >= MOVES_PER_PART) {
    verdict.expect(rule.short_top > 0, "testbench: no seven cycles advanced by 17 ns");
    verdict.expect(mover.after_three > 0, "testbench: no correction followed an advance of 3 ns within six cycles");
  }
  verdict.expect(static_cast<int>(mover.applied) >= wanted,
                 format("testbench: %llu moves applied, %d wanted", (unsigned long long)mover.applied, wanted));
  for (int kind = 0; kind < KINDS && wanted >= MOVES_PER_PART; kind++)
    verdict.expect(mover.of_kind[kind] > 0, format("testbench: no move of kind %s", KIND_NAMES[kind]));
  verdict.expect(env.gate_checker.mismatches == 0,
                 format("%llu cycles against the schedule, first: %s",
                        (unsigned long long)env.gate_checker.mismatches, env.gate_checker.first_mismatch.c_str()));
  verdict.expect(watch.lag_max <= 2,
                 format("a gate edge showed late (worst %llu cycles, %llu never within %llu cycles), Interface "
                        "Specification section 5.1 allows 1 or 2, first: %s",
                        (unsigned long long)watch.lag_max, (unsigned long long)watch.never_shown,
                        (unsigned long long)LAG_LIMIT, watch.first_late.c_str()));
  verdict.expect(reads.restarting == 0, format("%llu of %llu LIST_STATUS reads show a restart without a step, "
                                               "first: %s",
                                               (unsigned long long)reads.restarting,
                                               (unsigned long long)reads.list_reads, reads.first_restarting.c_str()));
  verdict.expect(reads.count_nonzero == 0 && count_after_moves == 0,
                 format("STEP_COUNT counts moves within TIME_STEP_THRESH (%u after the moves), first: %s",
                        count_after_moves, reads.first_count.c_str()));
  verdict.expect(env.model.sched.steps() == 1,
                 format("testbench: the model declared %llu steps, one was made",
                        (unsigned long long)env.model.sched.steps()));
  verdict.expect(count_after_step == count_after_moves + 1,
                 format("STEP_COUNT reads %u after a move of 17 ns, expected %u", count_after_step,
                        count_after_moves + 1));
  verdict.expect(env.gate_checker.restarts - restarts_before == running.size(),
                 format("testbench: the model restarted %llu of %zu running lists after a move of 17 ns",
                        (unsigned long long)(env.gate_checker.restarts - restarts_before), running.size()));
  verdict.expect(!never_restarting && !still_restarting,
                 format("after a move of 17 ns, %d ports never showed LIST_STATUS bit 1 and %d kept it, first: %s",
                        never_restarting, still_restarting, first_restart_error.c_str()));
  verdict.done();
}

}  // namespace tb
