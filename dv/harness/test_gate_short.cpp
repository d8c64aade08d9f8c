// ============================================================================
// test_gate_short.cpp : port gate lists with cycles of 16 to 33 ns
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

void test_gate_short(Env& env);

using namespace gate_lists;

namespace {

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
constexpr uint64_t NEVER          = ~0ull;
constexpr uint32_t CYCLE_MIN      = 16;
constexpr uint32_t CYCLE_MAX      = 24;
constexpr uint32_t CUT_MAX        = 4;
constexpr uint32_t INTERVAL_MIN   = 16;
constexpr uint32_t INTERVAL_SPAN  = 25;
constexpr uint64_t FIRST_LEAD     = 1200;
constexpr uint64_t FIRST_QUIET    = 3000;
constexpr uint64_t SETTLE_NS      = 150;
constexpr uint64_t LAG_LIMIT      = 2000;
constexpr size_t   HISTORY        = 64;
constexpr uint64_t FAILURES_SHOWN = 8;
constexpr uint64_t WAIT_LIMIT     = 400000;

// Moves of the second kind of time
constexpr uint64_t MOVE_GAP_SPAN     = 200;
constexpr int64_t  MOVE_MIN_NS       = 4;
constexpr int64_t  MOVE_MAX_NS       = 16;

// Extended cycles of part e
constexpr uint32_t STRETCH_CYCLE_MIN = 17;
constexpr uint32_t STRETCH_CYCLE_MAX = 33;
constexpr uint32_t STRETCH_SPAN      = 5;
constexpr uint32_t EXT_MAX           = 33;
constexpr uint32_t CASE_CYCLE        = 17;
constexpr uint32_t CASE_PAST_NS      = 16;
constexpr uint64_t SLOT_NS           = 800;
constexpr uint64_t SLOT_SPAN         = 100;
constexpr int64_t  AIM_MOVE_MIN_NS   = 10;
constexpr int64_t  AIM_NEAR_NS       = 20;
constexpr int64_t  AIM_FAR_NS        = 40;
constexpr uint64_t OUTCOME_MARGIN_NS = 20;
constexpr uint64_t POLL_LIMIT        = 20000;

enum TimeKind { CLOCK, SEVEN, MOVES, AIMED, TIME_KINDS };
const char* const TIME_NAMES[TIME_KINDS] = {"480 MHz clock", "16 ns per seven cycles", "480 MHz clock with moves",
                                            "480 MHz clock, moves before extended cycles"};

enum Landing { ON_START, EARLY, IN_CUT, MIDDLE, LANDINGS };
const char* const LANDING_NAMES[LANDINGS] = {"on_start", "early", "in_cut", "middle"};

enum Stretch { BY_ONE_OR_TWO, PAST_ENTRY, TO_LIMIT, ANYWHERE, AT_LIMIT, ON_CYCLE_START, STRETCHES };
const char* const STRETCH_NAMES[STRETCHES] = {"extended_by_1_to_2_ns", "extended_past_an_entry_start",
                                              "extended_to_the_limit", "extended_anywhere", "cut_at_the_limit",
                                              "on_a_cycle_start"};

enum Outcome { AT_CHANGE, CUT_SHORT, EXTENDED, REFUSED, OUTCOMES };
const char* const OUTCOME_NAMES[OUTCOMES] = {"at_the_change_time", "cut_short", "extended", "refused"};

enum Pattern { TICK_16, TICK_8, TICK_4, TWO_THREE, SCATTERED, PATTERNS };
const char* const PATTERN_NAMES[PATTERNS] = {"tick_16", "tick_8", "tick_4", "two_three", "scattered"};

struct Part {
  TimeKind         time;
  bool             fixed_lists;
  bool             stretch;
  std::vector<int> ports;
  int              steady_port;
  int              case_port;
  int              rounds;
  uint64_t         lead_min;
  uint64_t         lead_max;
  uint64_t         quiet_min;
  uint64_t         quiet_max;
};

// Part a runs the two lists of 17 ns of fixed_list with changes pending for
// at least 2 us. Parts b to d sweep the lists and times that the Gate
// Control Lists section allows, each on its own kind of time. Part e lands
// its changes just past a cycle end of the running list, so that the cycle
// is extended, and its case port runs the lists of stretch_case.
//                 time   fixed  stretch  ports             steady  case  rounds  lead        quiet
const Part PARTS[] = {
    {CLOCK, true,  false, {0, 2, 5},       7, -1, 8,  2100, 2700, 300, 600},
    {CLOCK, false, false, {0, 1, 3, 6},    4, -1, 20, 1000, 3000, 400, 2500},
    {SEVEN, false, false, {0, 2, 3, 7},    5, -1, 20, 1000, 3000, 400, 2500},
    {MOVES, false, false, {1, 2, 4, 6},    0, -1, 20, 1000, 3000, 400, 2500},
    {AIMED, false, true,  {2, 0, 3, 5, 6}, 7, 2,  16, 1000, 3000, 400, 1500},
};
constexpr int SHORT_PARTS = sizeof PARTS / sizeof PARTS[0];

// ----------------------------------------------------------------------------
// Lists
// ----------------------------------------------------------------------------
ScheduleList fixed_list(bool second) {
  if (second)
    return make_list(0, 17, 0,
                     {entry(0xF7, 16, RBT_SCH_OP_SET_AND_HOLD), entry(0x9D, 18, RBT_SCH_OP_SET_AND_RELEASE)});
  return make_list(0, 17, 0, {entry(0xED, 16, RBT_SCH_OP_SET_AND_HOLD), entry(0x87, 16, RBT_SCH_OP_SET_AND_RELEASE)});
}

uint8_t other_gates(std::mt19937_64& rng, uint8_t unlike) {
  uint8_t gates = static_cast<uint8_t>(rng());
  while (gates == unlike) gates = static_cast<uint8_t>(rng());
  return gates;
}

// Two or three entries. Entry 0 ends 1 to 4 ns before the cycle end, so
// entry 1 is cut to that, and a third entry starts past the cycle end and
// never runs. A cycle of 16 ns runs entry 0 alone.
ScheduleList short_list(std::mt19937_64& rng, uint32_t cycle) {
  uint32_t cut   = cycle == CYCLE_MIN ? 0 : 1 + static_cast<uint32_t>(rng() % std::min(CUT_MAX, cycle - CYCLE_MIN));
  size_t   count = 2 + rng() % 2;

  ScheduleList list;
  list.cycle = cycle;
  list.ext   = 0;
  uint8_t previous = static_cast<uint8_t>(rng());
  for (size_t i = 0; i < count; i++) {
    uint32_t interval = i == 0 ? cycle - cut : INTERVAL_MIN + static_cast<uint32_t>(rng() % INTERVAL_SPAN);
    uint8_t  gates    = i == 1 && rng() % 8 == 0 ? previous : other_gates(rng, previous);
    list.entries.push_back(entry(gates, interval, static_cast<int>(rng() % 3)));
    previous = gates;
  }

  // opposite hold operations on entry 0 and the cut entry in half the lists
  if (rng() % 2) {
    bool hold          = rng() % 2;
    list.entries[0].op = hold ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    list.entries[1].op = hold ? RBT_SCH_OP_SET_AND_RELEASE : RBT_SCH_OP_SET_AND_HOLD;
  }
  return list;
}

uint32_t cut_of(const ScheduleList& list) { return list.cycle - std::min(list.cycle, list.entries[0].interval); }

// Three entries of 16 ns in a cycle of 17 ns. Entry 2 runs only when a
// change 16 ns past a cycle end extends the cycle, from 32 to 33 ns.
ScheduleList stretch_case(bool second) {
  uint8_t first = second ? 0xA5 : 0x3C;
  uint8_t last  = second ? 0x69 : 0x5A;
  return make_list(0, CASE_CYCLE, CASE_CYCLE,
                   {entry(first, 16, RBT_SCH_OP_SET_GATES),
                    entry(static_cast<uint8_t>(~first), 16, RBT_SCH_OP_SET_AND_RELEASE),
                    entry(last, 16, RBT_SCH_OP_SET_AND_HOLD)});
}

std::vector<uint64_t> entry_starts(const ScheduleList& list) {
  std::vector<uint64_t> starts;
  uint64_t              begin = 0;
  for (const ScheduleEntry& item : list.entries) {
    starts.push_back(begin);
    begin += item.interval;
  }
  return starts;
}

// Length the cycle end leaves to the last entry that starts in the cycle,
// 0 when that entry runs whole
uint32_t cut_length(const ScheduleList& list) {
  std::vector<uint64_t> starts = entry_starts(list);
  size_t                last   = 0;
  while (last + 1 < starts.size() && starts[last + 1] < list.cycle) last++;
  uint64_t left = list.cycle - starts[last];
  return list.entries[last].interval > left ? static_cast<uint32_t>(left) : 0;
}

// Two to four entries of 16 to 20 ns. Up to a cycle of 24 ns entry 1 is cut
// to 1 to 4 ns, from 25 to 31 ns to 5 to 15 ns. At 32 ns entry 2 starts on
// the cycle end, and at 33 ns it is cut to 1 ns. Entries that start at or
// past the cycle end run only in an extended cycle, and each holds or
// releases, the opposite of the entry before it.
ScheduleList stretch_list(std::mt19937_64& rng, uint32_t cycle, uint32_t ext) {
  size_t count = 2 + rng() % 3;
  if (cycle >= 2 * INTERVAL_MIN) count = std::max<size_t>(count, 3);

  std::vector<uint32_t> intervals(count);
  for (uint32_t& interval : intervals) interval = INTERVAL_MIN + static_cast<uint32_t>(rng() % STRETCH_SPAN);
  uint32_t widest = INTERVAL_MIN + STRETCH_SPAN - 1;
  if (cycle <= widest + CUT_MAX) {
    uint32_t low  = cycle > widest ? cycle - widest : 1;
    uint32_t high = std::min(CUT_MAX, cycle - INTERVAL_MIN);
    intervals[0]  = cycle - (low + static_cast<uint32_t>(rng() % (high - low + 1)));
  } else if (cycle >= 2 * INTERVAL_MIN) {
    intervals[0] = intervals[1] = INTERVAL_MIN;
  }

  ScheduleList list;
  list.cycle = cycle;
  list.ext   = ext;
  uint8_t previous = static_cast<uint8_t>(rng());
  for (size_t i = 0; i < count; i++) {
    uint8_t gates = other_gates(rng, previous);
    list.entries.push_back(entry(gates, intervals[i], static_cast<int>(rng() % 3)));
    previous = gates;
  }

  // hold and release past the cycle end
  std::vector<uint64_t> starts = entry_starts(list);
  bool                  hold   = rng() % 2;
  for (size_t i = 1; i < count; i++) {
    if (starts[i] < cycle) continue;
    if (starts[i - 1] < cycle) list.entries[i - 1].op = hold ? RBT_SCH_OP_SET_AND_RELEASE : RBT_SCH_OP_SET_AND_HOLD;
    list.entries[i].op = hold ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    hold               = !hold;
  }
  return list;
}

std::string describe(const ScheduleList& list) {
  std::string text = list.ext ? format("cycle %u ext %u,", list.cycle, list.ext) : format("cycle %u,", list.cycle);
  for (const ScheduleEntry& item : list.entries) text += format(" %02X/%d/%u", item.gates, item.op, item.interval);
  return text;
}

// ----------------------------------------------------------------------------
// Schedule
// ----------------------------------------------------------------------------
// Gates and hold of one port as the Gate Control Lists and List Change
// sections give them. Each list runs from its change time to the next, and
// its base is its change time. A list whose last cycle was extended runs
// that cycle from stretch to the change time.
struct Expect {
  uint8_t gates = 0xFF;
  int     hold  = 0;
  bool operator==(const Expect& other) const { return gates == other.gates && hold == other.hold; }
  bool operator!=(const Expect& other) const { return !(*this == other); }
};

uint64_t cycle_start(const ScheduleList& list, uint64_t time_ns) {
  return time_ns - (time_ns - list.base) % list.cycle;
}

struct Span {
  ScheduleList list;
  uint64_t     from    = 0;
  uint64_t     until   = NEVER;
  uint64_t     stretch = NEVER;

  uint64_t begun(uint64_t time_ns) const { return time_ns >= stretch ? stretch : cycle_start(list, time_ns); }
  uint64_t length(uint64_t start) const { return start == stretch ? until - start : list.cycle; }
};

size_t entry_at(const ScheduleList& list, uint64_t position) {
  uint64_t begin = 0;
  for (size_t i = 0; i + 1 < list.entries.size(); i++) {
    begin += list.entries[i].interval;
    if (position < begin) return i;
  }
  return list.entries.size() - 1;
}

struct PortSchedule {
  std::deque<Span> spans;
  int              hold = 0;

  void change(const ScheduleList& list, uint64_t at, uint64_t stretch = NEVER) {
    if (!spans.empty()) {
      spans.back().until   = at;
      spans.back().stretch = stretch;
    }
    Span span;
    span.list      = list;
    span.list.base = at;
    span.from      = at;
    spans.push_back(span);
    while (spans.size() > 3) spans.pop_front();
  }

  void cancel() {
    spans.pop_back();
    if (spans.empty()) return;
    spans.back().until   = NEVER;
    spans.back().stretch = NEVER;
  }

  const Span* span_at(uint64_t time_ns) const {
    for (const Span& span : spans)
      if (time_ns >= span.from && time_ns < span.until) return &span;
    return nullptr;
  }

  uint8_t gates_at(uint64_t time_ns) const {
    const Span* span = span_at(time_ns);
    if (!span) return 0xFF;
    const ScheduleList& list = span->list;
    return list.entries[entry_at(list, time_ns - span->begun(time_ns))].gates;
  }

  // Entry starts in [low, high], a change time included as the start of
  // entry 0, and none at or after the change time that ends the list
  template <typename Visit>
  void starts(uint64_t low, uint64_t high, Visit visit) const {
    for (const Span& span : spans) {
      uint64_t first = std::max(low, span.from);
      uint64_t last  = span.until == NEVER ? high : std::min(high, span.until - 1);
      if (first > last) continue;
      const ScheduleList& list = span.list;
      for (uint64_t start = span.begun(first); start <= last; start += span.length(start)) {
        uint64_t begin = 0;
        for (const ScheduleEntry& item : list.entries) {
          if (begin >= span.length(start)) break;
          uint64_t at = start + begin;
          if (at >= first && at <= last) visit(at, item.op);
          begin += item.interval;
        }
      }
    }
  }

  // Operations of every entry that starts after one sample and at or before
  // the next, in list order
  void pass(uint64_t after, uint64_t upto) {
    if (upto <= after) return;
    starts(after + 1, upto, [&](uint64_t, int op) {
      if (op == RBT_SCH_OP_SET_AND_HOLD) hold = 1;
      if (op == RBT_SCH_OP_SET_AND_RELEASE) hold = 0;
    });
  }
};

// ----------------------------------------------------------------------------
// Time
// ----------------------------------------------------------------------------
// Drives i_time_ns for the kinds of time other than the plain clock. It runs
// at the start of each cycle, before the time of the cycle is driven.
struct TimeSource {
  Env&                                       env;
  TimeKind                                   kind;
  const std::array<PortSchedule, NUM_PORTS>& schedules;
  bool                                       active = false;

  std::array<int64_t, 7>         pattern{};
  size_t                         phase = 0;
  std::deque<uint64_t>           sampled;
  std::vector<Pattern>           deck;
  std::array<uint64_t, PATTERNS> of_pattern{};

  uint64_t next_move  = 0;
  uint64_t moves      = 0;
  uint64_t aimed      = 0;
  uint64_t of_largest = 0;

  std::deque<uint64_t> targets;
  uint64_t             missed    = 0;
  int64_t              ahead_min = AIM_FAR_NS;
  int64_t              ahead_max = 0;

  TimeSource(Env& environment, TimeKind chosen, const std::array<PortSchedule, NUM_PORTS>& ports)
      : env(environment), kind(chosen), schedules(ports) {}

  void choose_pattern() {
    pattern.fill(0);
    std::array<size_t, 7> slots;
    std::iota(slots.begin(), slots.end(), 0);
    std::shuffle(slots.begin(), slots.end(), env.rng);
    if (deck.empty()) {
      for (int item = 0; item < PATTERNS; item++) deck.push_back(static_cast<Pattern>(item));
      std::shuffle(deck.begin(), deck.end(), env.rng);
    }
    Pattern chosen = deck.back();
    deck.pop_back();
    switch (chosen) {
      case TICK_16: pattern[slots[0]] = 16; break;
      case TICK_8:  pattern[slots[0]] = pattern[slots[1]] = 8; break;
      case TICK_4:
        for (size_t i = 0; i < 4; i++) pattern[slots[i]] = 4;
        break;
      case TWO_THREE:
        pattern.fill(2);
        pattern[slots[0]] = pattern[slots[1]] = 3;
        break;
      default:
        for (int64_t unit = 0; unit < SEVEN_NS; unit++) pattern[env.rng() % 7]++;
        break;
    }
    of_pattern[chosen]++;
  }

  void start() {
    active = true;
    if (kind == SEVEN) choose_pattern();
    next_move = env.cycle + RULE_MOVE_GAP;
  }

  void on_cycle() {
    sampled.push_back(env.time.last_sample());
    if (sampled.size() > 7) sampled.pop_front();
    if (!active) return;
    if (kind == SEVEN) seven();
    if (kind == MOVES) move();
    if (kind == AIMED) aim();
  }

  void aim_at(uint64_t target) { targets.insert(std::upper_bound(targets.begin(), targets.end(), target), target); }

  // The advance is cut where the six before it and the pattern would pass
  // 16 ns, which happens only after a change of pattern. Advances before
  // the first samples seen count as 3 ns.
  void seven() {
    int64_t before = 3 * static_cast<int64_t>(7 - sampled.size());
    if (sampled.size() > 1) before += static_cast<int64_t>(sampled.back() - sampled.front());
    int64_t  advance = std::max<int64_t>(0, std::min(pattern[phase++ % 7], SEVEN_NS - before));
    uint64_t target  = env.time.last_sample() + static_cast<uint64_t>(advance);
    env.time.step(static_cast<int64_t>(target) - static_cast<int64_t>(env.time.ns()));
  }

  // A move takes the place of an advance of 3 ns, and the next one comes
  // twelve cycles later. Half of the moves land 0 to 2 ns past an entry start
  // or change time.
  void move() {
    if (env.cycle < next_move || env.time.next_advance() != 3) return;
    uint64_t last = env.time.last_sample();

    std::vector<uint64_t> targets;
    for (const PortSchedule& schedule : schedules)
      schedule.starts(last + MOVE_MIN_NS, last + MOVE_MAX_NS, [&](uint64_t at, int) { targets.push_back(at); });
    int64_t advance = MOVE_MIN_NS + static_cast<int64_t>(env.rng() % (MOVE_MAX_NS - MOVE_MIN_NS + 1));
    if (env.rng() % 4 == 0) advance = MOVE_MAX_NS;
    if (!targets.empty() && env.rng() % 2) {
      uint64_t landing = std::min(targets[env.rng() % targets.size()] + env.rng() % 3, last + MOVE_MAX_NS);
      advance          = static_cast<int64_t>(landing - last);
      aimed++;
    }
    env.time.move(advance);
    moves++;
    if (advance == MOVE_MAX_NS) of_largest++;
    next_move = env.cycle + RULE_MOVE_GAP + env.rng() % MOVE_GAP_SPAN;
  }

  // A move of 10 to 16 ns takes the place of an advance of 3 ns, and its
  // sample lands 20 to 40 ns before the start of a cycle that a change will
  // extend.
  void aim() {
    int64_t last = static_cast<int64_t>(env.time.last_sample());
    while (!targets.empty() && last + AIM_MOVE_MIN_NS > static_cast<int64_t>(targets.front()) - AIM_NEAR_NS) {
      targets.pop_front();
      missed++;
    }
    if (targets.empty() || env.cycle < next_move || env.time.next_advance() != 3) return;

    int64_t target = static_cast<int64_t>(targets.front());
    int64_t low    = std::max(AIM_MOVE_MIN_NS, target - AIM_FAR_NS - last);
    int64_t high   = std::min(MOVE_MAX_NS, target - AIM_NEAR_NS - last);
    if (low > high) return;
    int64_t advance = low + static_cast<int64_t>(env.rng() % static_cast<uint64_t>(high - low + 1));
    env.time.move(advance);
    targets.pop_front();
    moves++;
    aimed++;
    if (advance == MOVE_MAX_NS) of_largest++;
    ahead_min = std::min(ahead_min, target - last - advance);
    ahead_max = std::max(ahead_max, target - last - advance);
    next_move = env.cycle + RULE_MOVE_GAP;
  }
};


// ----------------------------------------------------------------------------
// Output watch
// ----------------------------------------------------------------------------
// Outputs seen at the start of a cycle are those of the cycle before, whose
// rising edge sampled the last time. By the edge rule they show the schedule
// at that sample or at the one before it, gates and hold together.
struct Watch {
  struct Port {
    std::array<Expect, HISTORY> history{};
    bool                        waiting      = false;
    Expect                      target;
    Expect                      seen;
    uint64_t                    since        = 0;
    uint64_t                    mismatches   = 0;
    uint64_t                    commit_cycle = NEVER;
    uint64_t                    change       = NEVER;
  };

  Env&                                 env;
  std::array<PortSchedule, NUM_PORTS>& schedules;
  TimeRule&                            rule;
  bool                                 active  = false;
  uint64_t                             samples = 0;
  uint64_t                             last_ns = 0;
  std::array<Port, NUM_PORTS>          ports{};

  uint64_t                 cycles             = 0;
  uint64_t                 gate_edges         = 0;
  uint64_t                 hold_edges         = 0;
  uint64_t                 shown              = 0;
  uint64_t                 passed_over        = 0;
  uint64_t                 never_shown        = 0;
  uint64_t                 delay_max          = 0;
  std::array<uint64_t, 4>  delays{};
  uint64_t                 mismatches         = 0;
  uint64_t                 pending_mismatches = 0;
  uint64_t                 after_change_max   = 0;
  uint64_t                 wrong_run          = 0;
  uint64_t                 wrong_max          = 0;
  uint64_t                 disagreements      = 0;
  std::vector<std::string> failures;
  std::string              first_disagreement;
  std::string              first_without_change;

  Watch(Env& environment, std::array<PortSchedule, NUM_PORTS>& port_schedules, TimeRule& time_rule)
      : env(environment), schedules(port_schedules), rule(time_rule) {}

  const Expect& at(const Port& port, uint64_t back) const { return port.history[(samples - back) % HISTORY]; }

  std::string context(int p, uint64_t cycle, uint64_t time_ns) const {
    const Port& port = ports[p];
    std::string text;
    if (port.change != NEVER && time_ns < port.change)
      text = format("change to %llu ns pending, committed %llu cycles before, %llu ns ahead",
                    (unsigned long long)port.change, (unsigned long long)(cycle - port.commit_cycle),
                    (unsigned long long)(port.change - time_ns));
    else if (port.change != NEVER)
      text = format("no change pending, last change at %llu ns, %llu ns before", (unsigned long long)port.change,
                    (unsigned long long)(time_ns - port.change));
    else if (port.commit_cycle != NEVER)
      text = format("change requested %llu cycles before", (unsigned long long)(cycle - port.commit_cycle));
    else
      text = "no list yet";
    const Span* span = schedules[p].span_at(time_ns);
    if (span) text += format(", list %s", describe(span->list).c_str());
    return text;
  }

  void mismatch(int p, uint64_t cycle, uint64_t time_ns, const Expect& seen) {
    Port& port    = ports[p];
    bool  pending = port.commit_cycle != NEVER && (port.change == NEVER || time_ns < port.change);
    mismatches++;
    if (pending) pending_mismatches++;
    if (!pending && port.change != NEVER) after_change_max = std::max(after_change_max, time_ns - port.change);
    wrong_run++;
    port.mismatches++;
    bool first_quiet = !pending && first_without_change.empty();
    if (failures.size() >= FAILURES_SHOWN && !first_quiet) return;

    std::string behind = "in none of the last 64 samples";
    for (uint64_t back = 0; back < std::min<uint64_t>(samples + 1, HISTORY); back++)
      if (at(port, back) == seen) {
        behind = format("the schedule %llu samples before", (unsigned long long)back);
        break;
      }
    const Expect& first  = at(port, 0);
    const Expect& second = at(port, 1);
    std::string text =
        format("port %d cycle %llu time %llu ns: seen gates 0x%02X hold %d, expected 0x%02X hold %d (this sample) or "
               "0x%02X hold %d (sample at %llu ns), seen matches %s; %s",
               p, (unsigned long long)cycle, (unsigned long long)time_ns, seen.gates, seen.hold, first.gates,
               first.hold, second.gates, second.hold, (unsigned long long)last_ns, behind.c_str(),
               context(p, cycle, time_ns).c_str());
    if (first_quiet) first_without_change = text;
    if (failures.size() < FAILURES_SHOWN) failures.push_back(text);
    std::printf("against the schedule: %s\n", text.c_str());
  }

  void edge_shown(uint64_t delay) {
    shown++;
    delay_max = std::max(delay_max, delay);
    delays[std::min<uint64_t>(delay, delays.size()) - 1]++;
  }

  void on_cycle() {
    if (!active) return;
    uint64_t cycle   = env.cycle - 1;
    uint64_t time_ns = env.time.last_sample();
    rule.sample(cycle, time_ns);
    bool first_sample = samples == 0 && cycles == 0;
    if (!first_sample) samples++;
    cycles++;

    bool any_wrong = false;
    for (int p = 0; p < NUM_PORTS; p++) {
      Port&         port     = ports[p];
      PortSchedule& schedule = schedules[p];
      if (!first_sample) schedule.pass(last_ns, time_ns);
      Expect now;
      now.gates                       = schedule.gates_at(time_ns);
      now.hold                        = schedule.hold;
      port.history[samples % HISTORY] = now;

      // own schedule against the model of the testbench
      const PortExpect& model = env.model.sched.expect(p);
      if ((model.gates != now.gates || (model.hold >= 0 && model.hold != now.hold)) && disagreements++ == 0)
        first_disagreement = format("port %d at %llu ns: model 0x%02X hold %d, own schedule 0x%02X hold %d", p,
                                    (unsigned long long)time_ns, model.gates, model.hold, now.gates, now.hold);
      if (first_sample) continue;

      Expect seen;
      seen.gates = static_cast<uint8_t>(env.top->o_gate_state >> (8 * p));
      seen.hold  = (env.top->o_mm_hold >> p) & 1;
      const Expect& before = at(port, 1);

      // Edges and the cycle each first shows in. An edge of the sample
      // before is judged first, as it may show in this cycle too. An edge
      // back to a state that the output never left is passed over.
      if (port.waiting && seen == port.target) {
        edge_shown(samples - port.since + 1);
        port.waiting = false;
      }
      if (now != before) {
        if (now.gates != before.gates) gate_edges++;
        if (now.hold != before.hold) hold_edges++;
        if (port.waiting) passed_over++;
        port.waiting = true;
        port.target  = now;
        port.since   = samples;
        if (seen == now && port.seen == now) {
          passed_over++;
          port.waiting = false;
        } else if (seen == now) {
          edge_shown(1);
          port.waiting = false;
        }
      } else if (port.waiting && samples - port.since >= LAG_LIMIT) {
        never_shown++;
        delay_max    = std::max<uint64_t>(delay_max, LAG_LIMIT);
        port.waiting = false;
      }

      if (seen != now && seen != before) {
        mismatch(p, cycle, time_ns, seen);
        any_wrong = true;
      }
      port.seen = seen;
    }
    if (!any_wrong) wrong_run = 0;
    wrong_max = std::max(wrong_max, wrong_run);
    last_ns   = time_ns;
  }
};

// ----------------------------------------------------------------------------
// Change outcome
// ----------------------------------------------------------------------------
// Change time of List Change for T + 256 ns
uint64_t due_change(const ScheduleList& admin, uint64_t earliest) {
  if (admin.base >= earliest) return admin.base;
  return admin.base + (earliest - admin.base + admin.cycle - 1) / admin.cycle * admin.cycle;
}

// Outcome by the table of List Change, and the start of the cycle that holds
// the change time
Outcome placement(const PortSchedule& schedule, uint64_t change, uint64_t earliest, uint64_t& begun) {
  begun = change;
  if (schedule.spans.empty()) return AT_CHANGE;
  const ScheduleList& oper = schedule.spans.back().list;
  begun                    = cycle_start(oper, change);
  if (oper.ext == 0 || change == begun) return AT_CHANGE;
  if (change - begun >= oper.ext) return CUT_SHORT;
  return begun >= earliest ? EXTENDED : REFUSED;
}

// Offset of a change past a cycle start of the running list
uint64_t stretch_offset(const ScheduleList& oper, Stretch& where, std::mt19937_64& rng) {
  uint64_t reach = std::min(oper.ext, oper.cycle);
  reach          = reach ? reach - 1 : 0;

  std::vector<uint64_t> reachable;
  for (uint64_t start : entry_starts(oper))
    if (start >= oper.cycle && start - oper.cycle < reach) reachable.push_back(start - oper.cycle);

  if (where == AT_LIMIT && oper.ext >= oper.cycle) where = TO_LIMIT;
  if (where == PAST_ENTRY && reachable.empty()) where = ANYWHERE;
  if (where != AT_LIMIT && reach == 0) where = ON_CYCLE_START;
  switch (where) {
    case BY_ONE_OR_TWO: return 1 + rng() % std::min<uint64_t>(2, reach);
    case PAST_ENTRY: {
      uint64_t past = reachable[rng() % reachable.size()] + 1;
      return past + rng() % std::min<uint64_t>(2, reach - past + 1);
    }
    case TO_LIMIT:  return reach;
    case ANYWHERE:  return 1 + rng() % reach;
    case AT_LIMIT:  return oper.ext;
    default:        return 0;
  }
}

// ----------------------------------------------------------------------------
// Verdict
// ----------------------------------------------------------------------------


template <typename Item>
Item deal(std::vector<Item>& deck, const std::vector<Item>& full, std::mt19937_64& rng) {
  if (deck.empty()) {
    deck = full;
    std::shuffle(deck.begin(), deck.end(), rng);
  }
  Item item = deck.back();
  deck.pop_back();
  return item;
}

void run_to(Env& env, uint64_t time_ns, const char* what) {
  env.run_until([&] { return env.time.last_sample() >= time_ns; }, WAIT_LIMIT, what);
}

}  // namespace

// ----------------------------------------------------------------------------
// gate_short_a to _e
// ----------------------------------------------------------------------------
// Every port is checked in every cycle once the bridge is initialized. The ports of the part
// take a first list and then one change per round, each committed with its
// change time lead ns ahead and followed by a quiet time without a pending
// change. The steady port runs one list throughout.
void test_gate_short(Env& env) {
  int         part = part_of(env, SHORT_PARTS);
  const Part& plan = PARTS[part];
  start(env);
  env.rng.seed(env.options.seed * 1000003ull + 7919ull * static_cast<uint64_t>(part + 1));
  env.gate_checker.count_mismatches = true;

  int         rounds     = plan.rounds;
  const char* rounds_arg = env.context->commandArgsPlusMatch("rounds=");
  if (rounds_arg[0]) rounds = std::atoi(rounds_arg + std::strlen("+rounds="));

  Verdict  verdict;
  uint32_t threshold = env.read_ok(RBT_SCH_TIME_STEP_THRESH);
  verdict.expect(threshold == SchedModel::STEP_THRESH_RESET,
                 format("TIME_STEP_THRESH reads %u after reset, expected %u", threshold,
                        SchedModel::STEP_THRESH_RESET));

  std::array<PortSchedule, NUM_PORTS> schedules;
  TimeRule                            rule(plan.time == CLOCK   ? TimeRuleKind::clock
                                             : plan.time == SEVEN ? TimeRuleKind::seven
                                                                  : TimeRuleKind::moves);
  Watch                               watch(env, schedules, rule);
  TimeSource                          source(env, plan.time, schedules);
  env.on_cycle_hook = [&] {
    watch.on_cycle();
    source.on_cycle();
  };
  watch.active = true;
  source.start();

  // decks of cycle times, extensions and landings
  uint32_t              cycle_min = plan.stretch ? STRETCH_CYCLE_MIN : CYCLE_MIN;
  uint32_t              cycle_max = plan.stretch ? STRETCH_CYCLE_MAX : CYCLE_MAX;
  std::vector<uint32_t> all_cycles;
  for (uint32_t cycle = cycle_min; cycle <= cycle_max; cycle++) all_cycles.push_back(cycle);
  std::vector<uint32_t> all_exts;
  for (uint32_t ext = 1; ext <= EXT_MAX; ext++) all_exts.push_back(ext);
  std::vector<Landing> all_landings  = {ON_START, EARLY, IN_CUT, MIDDLE};
  std::vector<Stretch> all_stretches = {BY_ONE_OR_TWO, PAST_ENTRY, PAST_ENTRY, PAST_ENTRY,
                                        TO_LIMIT,      ANYWHERE,   AT_LIMIT,   ON_CYCLE_START};
  std::vector<uint32_t> cycle_deck;
  std::vector<uint32_t> ext_deck;
  std::vector<Landing>  landing_deck;
  std::vector<Stretch>  stretch_deck;

  std::array<uint64_t, STRETCH_CYCLE_MAX + 1> of_cycle{};
  std::array<uint64_t, STRETCH_CYCLE_MAX + 1> of_cut{};
  std::array<uint64_t, LANDINGS>              of_landing{};
  std::array<int, NUM_PORTS>                  fixed_turn{};
  uint64_t changes     = 0;
  uint64_t long_leads  = 0;
  uint64_t pending_min = NEVER;
  uint64_t pending_max = 0;
  uint64_t pending_sum = 0;
  uint64_t three_entry = 0;
  uint64_t quiet_sum   = 0;

  // part e
  std::array<uint64_t, STRETCHES> of_stretch{};
  std::array<uint64_t, OUTCOMES>  of_outcome{};
  std::array<uint64_t, 5>         of_length{};
  std::array<bool, NUM_PORTS>     pending{};
  std::vector<std::string>        outcome_errors;
  uint64_t case_changes      = 0;
  uint64_t past_end_entries  = 0;
  uint64_t past_end_holds    = 0;
  uint64_t past_end_releases = 0;
  uint64_t extension_max     = 0;
  uint64_t ext_wide          = 0;
  uint64_t late_outcomes     = 0;

  auto next_list = [&](int p) {
    if (plan.fixed_lists) return fixed_list(fixed_turn[p]++ % 2);
    if (plan.stretch && p == plan.case_port) return stretch_case(fixed_turn[p]++ % 2);
    if (plan.stretch) {
      uint32_t     cycle = deal(cycle_deck, all_cycles, env.rng);
      ScheduleList list  = stretch_list(env.rng, cycle, deal(ext_deck, all_exts, env.rng));
      of_cycle[list.cycle]++;
      of_cut[cut_length(list)]++;
      of_length[list.entries.size()]++;
      if (list.ext >= list.cycle) ext_wide++;
      return list;
    }
    ScheduleList list = short_list(env.rng, deal(cycle_deck, all_cycles, env.rng));
    of_cycle[list.cycle]++;
    of_cut[cut_of(list)]++;
    if (list.entries.size() == 3) three_entry++;
    return list;
  };

  // Part e commits a list with its change time past a cycle start E of the
  // running list, at least lead ns ahead. The outcome is taken from the
  // table of List Change with T from CHANGE_MIN, and the schedule follows it
  // before E. A refusal that the table gives is counted, any other outcome
  // that differs from it fails. Returns the change time, 0 when refused.
  auto commit_stretched = [&](int p, ScheduleList list, uint64_t lead, bool aim) -> uint64_t {
    program(env, p, list);
    PortSchedule& schedule = schedules[p];
    ScheduleList  old      = schedule.spans.empty() ? ScheduleList() : schedule.spans.back().list;
    uint64_t      now      = env.time.last_sample();
    if (schedule.spans.empty()) {
      list.base = now + lead;
    } else {
      uint64_t start = cycle_start(old, now + lead) + old.cycle;
      uint64_t past  = CASE_PAST_NS;
      if (p == plan.case_port) {
        case_changes++;
      } else {
        Stretch where = deal(stretch_deck, all_stretches, env.rng);
        past          = stretch_offset(old, where, env.rng);
        of_stretch[where]++;
      }
      list.base = start + past;
      if (aim && past > 0 && past < old.ext) source.aim_at(start - old.cycle);
    }
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(p), static_cast<uint32_t>(list.base));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(p), static_cast<uint32_t>(list.base >> 32));
    uint64_t last_change        = watch.ports[p].change;
    watch.ports[p].commit_cycle = env.cycle;
    watch.ports[p].change       = NEVER;
    uint64_t written            = env.time.last_sample();
    env.write_ok(RBT_SCH_PORT_CTRL(p), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));

    auto fail = [&](const std::string& text) {
      std::printf("change outcome: port %d: %s\n", p, text.c_str());
      outcome_errors.push_back(format("port %d: %s", p, text.c_str()));
    };

    // change time or refusal
    uint32_t status = 0;
    uint64_t polled = env.cycle;
    do {
      check(env.cycle - polled < POLL_LIMIT, format("port %d: list change neither valid nor refused after %llu cycles",
                                                    p, (unsigned long long)POLL_LIMIT));
      status = env.read_ok(RBT_SCH_LIST_STATUS(p));
    } while ((status & RBT_SCH_STATUS_PENDING) && !(status & RBT_SCH_STATUS_CHANGE_VALID));
    uint64_t earliest = env.read64(RBT_SCH_CHANGE_MIN_LO(p));
    uint64_t read_at  = env.time.last_sample();
    if (earliest < written + SchedModel::CHANGE_LEAD_NS || earliest > read_at + SchedModel::CHANGE_LEAD_NS)
      fail(format("CHANGE_MIN reads %llu ns, outside T + 256 ns for a T between the write at %llu ns and the read "
                  "at %llu ns",
                  (unsigned long long)earliest, (unsigned long long)written, (unsigned long long)read_at));
    uint64_t due    = due_change(list, earliest);
    uint64_t change = due;

    // CHANGE counts only if the change time is still valid after it is read,
    // because a change refused at the placement can show bit 3 for a while.
    if (status & RBT_SCH_STATUS_PENDING) {
      uint64_t value = env.read64(RBT_SCH_CHANGE_LO(p));
      status         = env.read_ok(RBT_SCH_LIST_STATUS(p));
      if ((status & RBT_SCH_STATUS_PENDING) && value != due)
        fail(format("CHANGE reads %llu ns, expected %llu ns", (unsigned long long)value, (unsigned long long)due));
      if (status & RBT_SCH_STATUS_PENDING) change = value;
    }
    bool        refused  = !(status & RBT_SCH_STATUS_PENDING);
    uint64_t    begun    = 0;
    Outcome     expected = placement(schedule, change, earliest, begun);
    std::string where    = format("change at %llu ns, C - E %llu ns, OPER_CYCLE_EXT %u, E - (T + 256 ns) %lld ns",
                                  (unsigned long long)change, (unsigned long long)(change - begun), old.ext,
                                  (long long)(begun - earliest));

    // the schedule follows the outcome before the cycle end E
    bool installed = false;
    auto install   = [&](Outcome as) {
      if (env.time.last_sample() >= begun) late_outcomes++;
      schedule.change(list, change, as == EXTENDED ? begun - old.cycle : NEVER);
      env.model.sched.confirm_change(p, change);
      installed = true;
    };
    if (!refused && expected != REFUSED) install(expected);
    if (expected == REFUSED) env.model.sched.refuse_change(p);

    // a refusal at the placement comes before T + 256 ns
    while (!refused && env.time.last_sample() < earliest + OUTCOME_MARGIN_NS &&
           env.time.last_sample() + OUTCOME_MARGIN_NS < change) {
      status  = env.read_ok(RBT_SCH_LIST_STATUS(p));
      refused = !(status & RBT_SCH_STATUS_PENDING);
    }
    if (refused && (!(status & RBT_SCH_STATUS_REFUSED) || (status & RBT_SCH_STATUS_CHANGE_VALID)))
      fail(format("LIST_STATUS 0x%08x with pending clear before the change time, expected bit 2 set and bit 3 "
                  "clear",
                  status));
    if (refused && expected != REFUSED) {
      fail(format("list change refused, expected %s (%s)", OUTCOME_NAMES[expected], where.c_str()));
      if (installed) schedule.cancel();
      env.model.sched.refuse_change(p);
    } else if (!refused && expected == REFUSED) {
      fail(format("list change taken, expected refused (%s)", where.c_str()));
      install(EXTENDED);
    }

    // admission result, accepted also when refused at the placement
    uint64_t waited = env.cycle;
    uint32_t result = 0;
    do {
      check(env.cycle - waited < POLL_LIMIT, format("port %d: no admission result for the list change", p));
      result = env.read_ok(RBT_AD_RES_STATUS);
    } while (!RBT_AD_RES_VALID(result));
    if (RBT_AD_RES_KIND(result) != 2 || !RBT_AD_RES_ACCEPTED(result) || RBT_AD_RES_ID(result) != uint32_t(p))
      fail(format("RES_STATUS 0x%08x after a list change, expected an accepted list change of the port", result));
    env.write_ok(RBT_AD_RES_POP, 1);

    Outcome seen = refused ? REFUSED : expected == REFUSED ? EXTENDED : expected;
    of_outcome[seen]++;
    pending[p] = !refused;
    if (refused) {
      watch.ports[p].change = last_change;
      return 0;
    }

    if (seen == EXTENDED) {
      uint64_t              length = change - (begun - old.cycle);
      std::vector<uint64_t> starts = entry_starts(old);
      extension_max                = std::max(extension_max, change - begun);
      for (size_t i = 0; i < old.entries.size(); i++) {
        if (starts[i] < old.cycle || starts[i] >= length) continue;
        past_end_entries++;
        if (old.entries[i].op == RBT_SCH_OP_SET_AND_HOLD) past_end_holds++;
        if (old.entries[i].op == RBT_SCH_OP_SET_AND_RELEASE) past_end_releases++;
      }
    }
    watch.ports[p].change = change;
    changes++;
    if (!old.entries.empty()) {
      pending_min = std::min(pending_min, change - written);
      pending_max = std::max(pending_max, change - written);
      pending_sum += change - written;
    }
    return change;
  };

  // Commits a list. A port that runs a list takes the change at a point of
  // an old cycle that starts at least lead ns ahead. The base is written
  // after the entries, so that the lead counts from the request.
  auto commit = [&](int p, ScheduleList list, uint64_t lead) {
    if (plan.stretch) return commit_stretched(p, list, lead, false);
    program(env, p, list);
    uint64_t now = env.time.last_sample();
    bool        had_list = !schedules[p].spans.empty();
    const Span* running  = had_list ? &schedules[p].spans.back() : nullptr;
    if (!running) {
      list.base = now + lead;
    } else {
      const ScheduleList& old    = running->list;
      uint64_t            start  = cycle_start(old, now + lead) + old.cycle;
      uint32_t            first  = old.entries[0].interval;
      uint32_t            cut    = cut_of(old);
      Landing             where  = plan.fixed_lists ? MIDDLE : deal(landing_deck, all_landings, env.rng);
      uint64_t            offset = 0;
      switch (where) {
        case ON_START: offset = 0; break;
        case EARLY:    offset = 1 + env.rng() % 2; break;
        case IN_CUT:   offset = cut ? first + env.rng() % cut : old.cycle - 1 - env.rng() % 2; break;
        default:       offset = plan.fixed_lists ? env.rng() % old.cycle : 3 + env.rng() % (first - 3); break;
      }
      of_landing[where]++;
      list.base = start + offset;
    }
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(p), static_cast<uint32_t>(list.base));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(p), static_cast<uint32_t>(list.base >> 32));
    watch.ports[p].commit_cycle = env.cycle;
    watch.ports[p].change       = NEVER;
    uint64_t requested          = env.time.last_sample();
    uint64_t change             = request_change(env, p);
    verdict.expect(change == list.base, format("port %d: change time %llu ns, expected the base %llu ns", p,
                                               (unsigned long long)change, (unsigned long long)list.base));
    schedules[p].change(list, change);
    watch.ports[p].change = change;
    changes++;
    if (had_list) {
      pending_min = std::min(pending_min, change - requested);
      pending_max = std::max(pending_max, change - requested);
      pending_sum += change - requested;
    }
    return change;
  };

  // first lists, then a quiet time
  std::vector<int> ports = plan.ports;
  if (plan.steady_port >= 0) ports.push_back(plan.steady_port);
  uint64_t last_change = 0;
  for (int p : ports) {
    ScheduleList list = p == plan.steady_port ? fixed_list(false) : next_list(p);
    last_change       = std::max(last_change, commit(p, list, FIRST_LEAD));
  }
  // oper registers once the change is made
  auto finish = [&](int p) {
    if (plan.stretch && !pending[p]) return;
    finish_change(env, p, watch.ports[p].change);
    if (!plan.stretch) return;
    pending[p]   = false;
    uint32_t ext = env.read_ok(RBT_SCH_OPER_CYCLE_EXT(p));
    verdict.expect(ext == env.model.sched.oper(p).ext, format("port %d: OPER_CYCLE_EXT reads %u after the change, "
                                                              "expected %u",
                                                              p, ext, env.model.sched.oper(p).ext));
  };

  run_to(env, last_change + SETTLE_NS, "the first change times");
  for (int p : ports) finish(p);
  uint64_t quiet = FIRST_QUIET;
  run_to(env, env.time.last_sample() + quiet, "the first quiet time");
  quiet_sum += quiet;

  // one change per port and round, back to back
  for (int round = 0; round < rounds; round++) {
    if (plan.time == SEVEN) source.choose_pattern();
    bool     long_lead = plan.fixed_lists || round % 2 == 0;
    uint64_t latest    = 0;
    if (plan.stretch) {
      // In rounds with moves the changes lie a slot apart, so that each
      // extended cycle takes its own move.
      bool aim = plan.time == AIMED && round % 2 == 0;
      for (size_t slot = 0; slot < plan.ports.size(); slot++) {
        int      p    = plan.ports[slot];
        uint64_t lead = aim ? plan.lead_min + slot * SLOT_NS + env.rng() % SLOT_SPAN
                            : plan.lead_min + env.rng() % (plan.lead_max - plan.lead_min + 1);
        latest = std::max(latest, commit_stretched(p, next_list(p), lead, aim));
      }
    } else {
      for (int p : plan.ports) {
        uint64_t lead = long_lead ? std::max<uint64_t>(plan.lead_min, 1500) : plan.lead_min;
        uint64_t span = long_lead ? plan.lead_max - lead : 300;
        lead += env.rng() % (span + 1);
        latest = std::max(latest, commit(p, next_list(p), lead));
        if (long_lead) long_leads++;
      }
    }
    run_to(env, latest + SETTLE_NS, "the change times of a round");
    for (int p : plan.ports) finish(p);
    quiet = plan.quiet_min + env.rng() % (plan.quiet_max - plan.quiet_min + 1);
    run_to(env, env.time.last_sample() + quiet, "a quiet time");
    quiet_sum += quiet;
  }
  source.active = false;
  watch.active  = false;
  env.on_cycle_hook = nullptr;

  uint32_t step_count = env.read_ok(RBT_SCH_STEP_COUNT);
  uint64_t swaps      = 0;
  for (int p = 0; p < NUM_PORTS; p++) swaps += env.model.sched.swap_count(p);
  env.finish();

  // figures
  env.figure("gate_short_part", part, "");
  env.figure("time_kind", plan.time, "");
  env.figure("cycles_checked", static_cast<double>(watch.cycles), "cycles");
  env.figure("ports_checked", NUM_PORTS, "ports");
  env.figure("edges_checked", static_cast<double>(watch.shown + watch.passed_over + watch.never_shown), "edges");
  env.figure("gate_edges", static_cast<double>(watch.gate_edges), "edges");
  env.figure("hold_edges", static_cast<double>(watch.hold_edges), "edges");
  for (size_t delay = 0; delay < watch.delays.size(); delay++)
    env.figure(format("edges_at_delay_%zu%s", delay + 1, delay + 1 == watch.delays.size() ? "_or_more" : ""),
               static_cast<double>(watch.delays[delay]), "edges");
  env.figure("edges_passed_over", static_cast<double>(watch.passed_over), "edges");
  env.figure("edges_never_shown", static_cast<double>(watch.never_shown), "edges");
  env.figure("edge_delay_max", static_cast<double>(watch.delay_max), "cycles");
  env.figure("cycles_against_schedule", static_cast<double>(watch.mismatches), "port cycles");
  env.figure("cycles_against_schedule_pending", static_cast<double>(watch.pending_mismatches), "port cycles");
  if (watch.mismatches > watch.pending_mismatches)
    env.figure("against_schedule_after_change_max", static_cast<double>(watch.after_change_max), "ns");
  env.figure("cycles_against_schedule_run_max", static_cast<double>(watch.wrong_max), "cycles");
  for (int p = 0; p < NUM_PORTS; p++)
    if (watch.ports[p].mismatches)
      env.figure(format("port_%d_cycles_against_schedule", p), static_cast<double>(watch.ports[p].mismatches),
                 "cycles");
  env.figure("model_checker_mismatches", static_cast<double>(env.gate_checker.mismatches), "cycles");
  env.figure("model_disagreements", static_cast<double>(watch.disagreements), "samples");
  env.figure("changes_made", static_cast<double>(changes), "changes");
  env.figure("changes_with_long_lead", static_cast<double>(long_leads), "changes");
  env.figure("pending_time_min", static_cast<double>(pending_min), "ns");
  env.figure("pending_time_max", static_cast<double>(pending_max), "ns");
  env.figure("pending_time_total", static_cast<double>(pending_sum), "ns");
  env.figure("quiet_time_total", static_cast<double>(quiet_sum), "ns");
  if (!plan.fixed_lists && !plan.stretch) {
    for (uint32_t cycle = CYCLE_MIN; cycle <= CYCLE_MAX; cycle++)
      env.figure(format("lists_of_cycle_%u", cycle), static_cast<double>(of_cycle[cycle]), "lists");
    for (uint32_t cut = 0; cut <= CUT_MAX; cut++)
      env.figure(format("lists_cut_to_%u_ns", cut), static_cast<double>(of_cut[cut]), "lists");
    env.figure("lists_of_three_entries", static_cast<double>(three_entry), "lists");
    for (int where = 0; where < LANDINGS; where++)
      env.figure(format("changes_%s", LANDING_NAMES[where]), static_cast<double>(of_landing[where]), "changes");
  }
  if (plan.stretch) {
    for (uint32_t cycle = STRETCH_CYCLE_MIN; cycle <= STRETCH_CYCLE_MAX; cycle++)
      env.figure(format("lists_of_cycle_%u", cycle), static_cast<double>(of_cycle[cycle]), "lists");
    for (uint32_t cut = 0; cut <= STRETCH_CYCLE_MAX; cut++)
      if (of_cut[cut]) env.figure(format("lists_cut_to_%u_ns", cut), static_cast<double>(of_cut[cut]), "lists");
    for (size_t count = 2; count < of_length.size(); count++)
      env.figure(format("lists_of_%zu_entries", count), static_cast<double>(of_length[count]), "lists");
    env.figure("lists_with_ext_of_a_cycle_or_more", static_cast<double>(ext_wide), "lists");
    for (int where = 0; where < STRETCHES; where++)
      env.figure(format("changes_%s", STRETCH_NAMES[where]), static_cast<double>(of_stretch[where]), "changes");
    env.figure("changes_of_the_33_ns_case", static_cast<double>(case_changes), "changes");
    for (int outcome = 0; outcome < OUTCOMES; outcome++)
      env.figure(format("outcome_%s", OUTCOME_NAMES[outcome]), static_cast<double>(of_outcome[outcome]), "changes");
    env.figure("outcomes_against_the_table", static_cast<double>(outcome_errors.size()), "changes");
    env.figure("extension_max", static_cast<double>(extension_max), "ns");
    env.figure("entries_run_past_the_cycle_end", static_cast<double>(past_end_entries), "entries");
    env.figure("holds_past_the_cycle_end", static_cast<double>(past_end_holds), "entries");
    env.figure("releases_past_the_cycle_end", static_cast<double>(past_end_releases), "entries");
  }
  if (plan.time == SEVEN)
    for (int pattern = 0; pattern < PATTERNS; pattern++)
      env.figure(format("pattern_%s", PATTERN_NAMES[pattern]), static_cast<double>(source.of_pattern[pattern]),
                 "rounds");
  if (plan.time == MOVES || plan.time == AIMED) {
    env.figure("moves_applied", static_cast<double>(source.moves), "moves");
    env.figure("moves_aimed", static_cast<double>(source.aimed), "moves");
    if (plan.time == AIMED) {
      env.figure("moves_missed", static_cast<double>(source.missed), "moves");
      env.figure("move_landing_before_cycle_min", static_cast<double>(source.ahead_min), "ns");
      env.figure("move_landing_before_cycle_max", static_cast<double>(source.ahead_max), "ns");
    }
    env.figure("moves_of_16_ns", static_cast<double>(source.of_largest), "moves");
    env.figure("move_spacing_min", static_cast<double>(rule.gap_min), "cycles");
    env.figure("time_over_112_cycles_max", static_cast<double>(rule.long_max), "ns");
  }
  env.figure("time_over_7_cycles_max", static_cast<double>(rule.short_max), "ns");
  env.figure("time_windows_at_limit", static_cast<double>(rule.short_top), "windows");
  env.figure("step_count", step_count, "steps");
  std::printf("summary: gate_short_%c, %s, %llu edges checked, largest edge delay %llu cycles, %llu cycles against "
              "the schedule, %llu changes made\n",
              'a' + part, TIME_NAMES[plan.time],
              (unsigned long long)(watch.shown + watch.passed_over + watch.never_shown),
              (unsigned long long)watch.delay_max, (unsigned long long)watch.mismatches, (unsigned long long)changes);
  if (plan.stretch)
    std::printf("summary: %llu extended, %llu cut short, %llu at the change time, %llu refused, %llu outcomes against "
                "the table, %llu entries run past the cycle end\n",
                (unsigned long long)of_outcome[EXTENDED], (unsigned long long)of_outcome[CUT_SHORT],
                (unsigned long long)of_outcome[AT_CHANGE], (unsigned long long)of_outcome[REFUSED],
                (unsigned long long)outcome_errors.size(), (unsigned long long)past_end_entries);

  // checks
  std::string first = watch.failures.empty() ? std::string() : watch.failures.front();
  if (!watch.first_without_change.empty())
    std::printf("first against the schedule without a pending change: %s\n", watch.first_without_change.c_str());
  verdict.expect(watch.mismatches == 0,
                 format("%llu port cycles against the schedule of Interface Specification section 5.1, first: %s",
                        (unsigned long long)watch.mismatches, first.c_str()));
  verdict.expect(watch.delay_max <= 2 && watch.never_shown == 0,
                 format("a gate or hold edge showed %llu cycles after its first sample (%llu never within %llu "
                        "cycles), section 5.1 allows 1 or 2",
                        (unsigned long long)watch.delay_max, (unsigned long long)watch.never_shown,
                        (unsigned long long)LAG_LIMIT));
  verdict.expect(watch.disagreements == 0,
                 format("testbench: the schedule model and the own schedule disagree in %llu samples, first: %s",
                        (unsigned long long)watch.disagreements, watch.first_disagreement.c_str()));
  verdict.expect(rule.broken == 0, format("testbench: the time broke its rule %llu times, first: %s",
                                          (unsigned long long)rule.broken, rule.first_broken.c_str()));
  verdict.expect(env.model.sched.steps() == 0 && step_count == 0,
                 format("STEP_COUNT reads %u and the model declared %llu steps, the time made none", step_count,
                        (unsigned long long)env.model.sched.steps()));
  verdict.expect(swaps == changes, format("testbench: the model made %llu of %llu list changes",
                                          (unsigned long long)swaps, (unsigned long long)changes));
  verdict.expect(watch.gate_edges > 0 && watch.hold_edges > 0, "testbench: no gate or no hold edge");
  if (plan.stretch)
    verdict.expect(outcome_errors.empty(),
                   format("%zu list changes against the table of Interface Specification section 5.2, first: %s",
                          outcome_errors.size(), outcome_errors.empty() ? "" : outcome_errors.front().c_str()));
  if (plan.stretch && rounds >= plan.rounds) {
    for (uint32_t cycle = STRETCH_CYCLE_MIN; cycle <= STRETCH_CYCLE_MAX; cycle++)
      verdict.expect(of_cycle[cycle] > 0, format("testbench: no list of cycle %u ns", cycle));
    for (uint32_t cut = 1; cut <= CUT_MAX; cut++)
      verdict.expect(of_cut[cut] > 0, format("testbench: no list cut to %u ns", cut));
    for (int where = 0; where < STRETCHES; where++)
      verdict.expect(of_stretch[where] > 0, format("testbench: no change %s", STRETCH_NAMES[where]));
    verdict.expect(case_changes > 0 && of_outcome[EXTENDED] > 0 && of_outcome[CUT_SHORT] > 0,
                   "testbench: no change of the 33 ns case, none extended or none cut short");
    verdict.expect(past_end_holds > 0 && past_end_releases > 0,
                   "testbench: no hold or no release past the cycle end of an extended cycle");
    verdict.expect(source.missed == 0, format("testbench: %llu moves missed the 20 to 40 ns before an extended cycle",
                                              (unsigned long long)source.missed));
  }
  if (plan.stretch)
    verdict.expect(late_outcomes == 0, format("testbench: %llu change outcomes known only after the cycle that holds "
                                              "the change time began",
                                              (unsigned long long)late_outcomes));
  if (!plan.fixed_lists && !plan.stretch && rounds >= plan.rounds) {
    for (uint32_t cycle = CYCLE_MIN; cycle <= CYCLE_MAX; cycle++)
      verdict.expect(of_cycle[cycle] > 0, format("testbench: no list of cycle %u ns", cycle));
    for (uint32_t cut = 1; cut <= CUT_MAX; cut++)
      verdict.expect(of_cut[cut] > 0, format("testbench: no list cut to %u ns", cut));
    for (int where = 0; where < LANDINGS; where++)
      verdict.expect(of_landing[where] > 0, format("testbench: no change %s", LANDING_NAMES[where]));
  }
  if ((plan.time == MOVES || plan.time == AIMED) && rounds >= plan.rounds)
    verdict.expect(source.moves > 0, "testbench: no move");
  verdict.done();
}

}  // namespace tb
