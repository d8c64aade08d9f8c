// ============================================================================
// test_gates.cpp : gate lists, guard band, shapers and preemption
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <numeric>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_gate_lists.h"

namespace tb {

void test_gate_schedule_random(Env& env);
void test_gate_swap_directed(Env& env);
void test_gate_guard_band(Env& env);
void test_gate_time_step(Env& env);
void test_cbs_shaping(Env& env);
void test_cbs_gate_frozen(Env& env);
void test_preempt_hold(Env& env);

namespace gate_lists {

constexpr uint64_t STATUS_LIMIT   = 20000;
constexpr uint64_t CHANGE_SETTLE  = 2000;
constexpr double   CORE_HZ        = 480e6;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

uint64_t station(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | uint64_t(index); }

double byte_ns(int port) { return fast_port(port) ? 0.8 : 8.0; }

// Wire time with preamble, FCS and gap, from the bytes as sent
uint64_t wire_ns(int port, size_t bytes) {
  return static_cast<uint64_t>(std::ceil((std::max<size_t>(bytes, MIN_FRAME) + WIRE_OVERHEAD) * byte_ns(port)));
}

// ----------------------------------------------------------------------------
// Lists
// ----------------------------------------------------------------------------
ScheduleEntry entry(uint8_t gates, uint32_t interval, int op) {
  ScheduleEntry value;
  value.gates    = gates;
  value.op       = op;
  value.interval = interval;
  return value;
}

ScheduleList make_list(uint64_t base, uint32_t cycle, uint32_t ext, std::vector<ScheduleEntry> entries) {
  ScheduleList list;
  list.base    = base;
  list.cycle   = cycle;
  list.ext     = ext;
  list.entries = std::move(entries);
  return list;
}

uint32_t list_length(const ScheduleList& list) {
  uint64_t total = 0;
  for (const auto& item : list.entries) total += item.interval;
  return static_cast<uint32_t>(total);
}

void program(Env& env, int port, const ScheduleList& list) {
  env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(list.base));
  env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(list.base >> 32));
  env.write_ok(RBT_SCH_ADMIN_CYCLE(port), list.cycle);
  env.write_ok(RBT_SCH_ADMIN_CYCLE_EXT(port), list.ext);
  env.write_ok(RBT_SCH_ADMIN_LEN(port), static_cast<uint32_t>(list.entries.size()));
  for (size_t i = 0; i < list.entries.size(); i++) {
    const ScheduleEntry& item = list.entries[i];
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i), RBT_SCH_ENTRY_CTRL(item.gates, item.op));
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i) + 4, item.interval);
  }
}

// CHANGE must be valid at the first read once LIST_STATUS shows the change
// time valid. A miss is logged here, and only gate_swap_directed fails on it,
// so that the other tests still check the schedule with the value CHANGE
// settles to.
struct ChangeLog {
  uint64_t    requests     = 0;
  uint64_t    late_reads   = 0;
  uint64_t    settle_max   = 0;
  uint64_t    never_valid  = 0;
  std::string first_error;
};
ChangeLog change_log;

uint64_t read_change(Env& env, int port) {
  uint64_t low  = env.read_ok(RBT_SCH_CHANGE_LO(port));
  uint64_t high = env.read_ok(RBT_SCH_CHANGE_HI(port));
  return (high << 32) | low;
}

// Requests the change and checks its change time against List Change, for an
// approval anywhere between the write and the read of CHANGE
uint64_t request_change(Env& env, int port, uint8_t admin_gates) {
  uint64_t early = env.model.sched.change_time(port, env.time.ns());
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(admin_gates));

  uint64_t start  = env.cycle;
  uint32_t status = 0;
  while (true) {
    status = env.read_ok(RBT_SCH_LIST_STATUS(port));
    check(!(status & RBT_SCH_STATUS_REFUSED), format("port %d: list change refused without reservations", port));
    if (status & RBT_SCH_STATUS_CHANGE_VALID) {
      check(status & RBT_SCH_STATUS_PENDING,
            format("port %d: LIST_STATUS 0x%08x, change time valid without pending", port, status));
      break;
    }
    check(env.cycle - start < STATUS_LIMIT, format("port %d: change time of a list change never valid", port));
  }
  change_log.requests++;
  uint64_t pending_at = env.cycle;
  uint64_t change     = read_change(env, port);
  uint64_t late       = env.model.sched.change_time(port, env.time.ns());
  auto     valid      = [&](uint64_t value) { return value == early || value == late; };
  if (!valid(change)) {
    if (change_log.late_reads++ == 0)
      change_log.first_error =
          format("port %d: CHANGE reads %llu ns with the change time valid, expected %llu ns (List Change)", port,
                 (unsigned long long)change, (unsigned long long)early);
    while (!valid(change) && env.cycle - pending_at < CHANGE_SETTLE) change = read_change(env, port);
    if (!valid(change)) {
      std::printf("port %d: CHANGE still reads %llu ns %llu cycles after the change time became valid, the model "
                  "takes %llu ns\n",
                  port, (unsigned long long)change, (unsigned long long)(env.cycle - pending_at),
                  (unsigned long long)late);
      change_log.never_valid++;
      check(early == late, format("port %d: CHANGE never valid and the change time is ambiguous (%llu or %llu ns)",
                                  port, (unsigned long long)early, (unsigned long long)late));
      change = late;
    }
    change_log.settle_max = std::max(change_log.settle_max, env.cycle - pending_at);
  }
  check(change > env.time.ns(), format("port %d: change time %llu ns already passed when read", port,
                                       (unsigned long long)change));
  env.model.sched.confirm_change(port, change);

  // Every list change leaves a result in the admission result FIFO, which
  // holds eight and stops the queue when full, so the result is taken off.
  uint64_t waited = env.cycle;
  uint32_t result = 0;
  do {
    check(env.cycle - waited < STATUS_LIMIT, format("port %d: no admission result for the list change", port));
    result = env.read_ok(RBT_AD_RES_STATUS);
  } while (!RBT_AD_RES_VALID(result));
  check(RBT_AD_RES_KIND(result) == 2 && RBT_AD_RES_ACCEPTED(result) && RBT_AD_RES_ID(result) == uint32_t(port),
        format("port %d: RES_STATUS 0x%08x after a list change, expected an accepted list change of the port", port,
               result));
  env.write_ok(RBT_AD_RES_POP, 1);
  return change;
}

// Waits for the change and checks the oper registers against the admin list
void finish_change(Env& env, int port, uint64_t change) {
  env.run_until([&] { return env.time.ns() > change + 50; }, 4000000, "the change time");
  uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(port));
  check(!(status & RBT_SCH_STATUS_PENDING) && (status & RBT_SCH_STATUS_RUNNING),
        format("port %d: LIST_STATUS 0x%08x after the change time", port, status));
  const ScheduleList& oper   = env.model.sched.oper(port);
  uint32_t            cycle  = env.read_ok(RBT_SCH_OPER_CYCLE(port));
  uint32_t            length = env.read_ok(RBT_SCH_OPER_LEN(port)) & 0xFFu;
  check(cycle == oper.cycle && length == oper.entries.size(),
        format("port %d: OPER_CYCLE %u OPER_LEN %u after the change, expected %u %zu", port, cycle, length,
               oper.cycle, oper.entries.size()));
}

double wire_bits(size_t bytes) { return 8.0 * (std::max<size_t>(bytes, MIN_FRAME) + WIRE_OVERHEAD); }

// A change must not fall in an oper cycle that has already begun and would
// be extended, because the extension could not apply any more.
bool clear_of_extension(Env& env, int port, uint64_t change) {
  if (!env.model.sched.running(port)) return true;
  const ScheduleList& oper  = env.model.sched.oper(port);
  uint64_t            begun = change - (change - oper.base) % oper.cycle;
  return begun > env.time.ns() + 2000 || change - begun >= oper.ext;
}

uint64_t future_base(Env& env, uint64_t lead) { return env.time.ns() + lead; }

// A base whole cycles in the past whose next cycle start is lead from now
uint64_t past_base(Env& env, uint32_t cycle, uint64_t lead, uint64_t cycles_back) {
  return env.time.ns() + lead - cycles_back * cycle;
}

void report_gates(Env& env) {
  const GateChecker& checker = env.gate_checker;
  env.figure("gate_cycles_checked", static_cast<double>(checker.checked_cycles), "cycles");
  env.figure("gate_edges", static_cast<double>(checker.gate_edges), "edges");
  env.figure("hold_edges", static_cast<double>(checker.hold_edges), "edges");
  for (size_t lag = 0; lag < checker.edge_lag.size(); lag++)
    env.figure(format("gate_edges_at_lag_%zu", lag), static_cast<double>(checker.edge_lag[lag]), "edges");
  uint64_t swaps = 0;
  for (int p = 0; p < NUM_PORTS; p++) swaps += env.model.sched.swap_count(p);
  env.figure("list_changes", static_cast<double>(swaps), "changes");
  env.figure("change_reads_before_valid", static_cast<double>(change_log.late_reads), "changes");
  if (change_log.late_reads) {
    env.figure("change_valid_after_pending_max", static_cast<double>(change_log.settle_max), "cycles");
    env.figure("change_never_valid", static_cast<double>(change_log.never_valid), "changes");
  }
}

void start(Env& env) {
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
  for (int p = 0; p < NUM_PORTS; p++) {
    uint8_t mask = static_cast<uint8_t>(1u << (p ^ 1));
    env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, mask));
  }
}

// Every gate open again, so that the queues drain before the end checks
void open_all(Env& env, const std::vector<int>& ports, uint64_t lead) {
  std::vector<uint64_t> changes;
  for (int p : ports) {
    uint64_t oper = env.model.sched.running(p) ? env.model.sched.oper(p).cycle : 0;
    program(env, p, make_list(future_base(env, lead + oper), 1000, 0, {entry(0xFF, 1000, RBT_SCH_OP_SET_AND_RELEASE)}));
    changes.push_back(request_change(env, p));
  }
  for (size_t i = 0; i < ports.size(); i++) finish_change(env, ports[i], changes[i]);
}

// ----------------------------------------------------------------------------
// Random lists
// ----------------------------------------------------------------------------
ScheduleList random_list(std::mt19937_64& rng, bool preempt, size_t entries, uint32_t interval_min,
                         uint32_t interval_max) {
  ScheduleList list;
  for (size_t i = 0; i < entries; i++) {
    ScheduleEntry item;
    item.gates    = static_cast<uint8_t>(rng());
    item.interval = interval_min + static_cast<uint32_t>(rng() % (interval_max - interval_min + 1));
    item.op       = RBT_SCH_OP_SET_GATES;
    if (preempt && rng() % 4 == 0) item.op = rng() % 2 ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    list.entries.push_back(item);
  }
  // the cycle cuts the last entry short, matches the list or outlasts it
  uint32_t total = list_length(list);
  switch (rng() % 3) {
    case 0:  list.cycle = total - list.entries.back().interval / 2; break;
    case 1:  list.cycle = total; break;
    default: list.cycle = total + interval_min + static_cast<uint32_t>(rng() % interval_max); break;
  }
  list.ext = rng() % 2 ? 0 : static_cast<uint32_t>(rng() % list.cycle);
  return list;
}

void Verdict::done() const {
  if (errors.empty()) return;
  for (const std::string& error : errors) std::printf("failed check: %s\n", error.c_str());
  std::string text = errors.front();
  if (errors.size() > 1) text += format(" (and %zu more failed checks)", errors.size() - 1);
  throw Failure(text);
}

int part_of(const Env& env, int parts) {
  const std::string& name = env.options.test;
  char               last = name.empty() ? 0 : name.back();
  int                part = last - 'a';
  if (name.size() < 2 || name[name.size() - 2] != '_' || part < 0 || part >= parts)
    throw Failure(format("testbench: test name %s has no part letter a to %c", name.c_str(), 'a' + parts - 1));
  return part;
}

void TimeRule::fail(const std::string& text) {
  if (broken++ == 0) first_broken = text;
}

void TimeRule::sample(uint64_t cycle, uint64_t time_ns) {
  if (!active) return;
  if (!have) {
    have    = true;
    last_ns = time_ns;
    return;
  }
  int64_t advance = static_cast<int64_t>(time_ns - last_ns);
  last_ns         = time_ns;
  if (advance < 0 || advance > static_cast<int64_t>(SchedModel::STEP_THRESH_RESET))
    fail(format("an advance of %lld ns at cycle %llu", (long long)advance, (unsigned long long)cycle));
  if (kind == TimeRuleKind::clock && advance != 2 && advance != 3)
    fail(format("an advance of %lld ns at cycle %llu on the clock", (long long)advance, (unsigned long long)cycle));
  if (kind == TimeRuleKind::moves && advance > 3) {
    if (last_move != ~0ull) gap_min = std::min(gap_min, cycle - last_move);
    if (last_move != ~0ull && cycle - last_move < RULE_MOVE_GAP)
      fail(format("moves %llu cycles apart at cycle %llu", (unsigned long long)(cycle - last_move),
                  (unsigned long long)cycle));
    last_move = cycle;
  }

  counted.push_back(kind == TimeRuleKind::moves ? std::min<int64_t>(3, advance) : advance);
  if (counted.size() > RULE_LONG_CYCLES) counted.pop_front();
  int64_t limit = kind == TimeRuleKind::seven ? SEVEN_NS : RULE_SHORT_NS;
  if (counted.size() >= RULE_SHORT_CYCLES) {
    int64_t sum = std::accumulate(counted.end() - RULE_SHORT_CYCLES, counted.end(), int64_t{0});
    short_max   = std::max(short_max, sum);
    if (sum == limit) short_top++;
    if (sum > limit)
      fail(format("%lld ns over seven cycles up to cycle %llu", (long long)sum, (unsigned long long)cycle));
  }
  if (kind == TimeRuleKind::moves && counted.size() == RULE_LONG_CYCLES) {
    int64_t sum = std::accumulate(counted.begin(), counted.end(), int64_t{0});
    long_max    = std::max(long_max, sum);
    if (sum > RULE_LONG_NS)
      fail(format("%lld ns over 112 cycles up to cycle %llu", (long long)sum, (unsigned long long)cycle));
  }
}

}  // namespace gate_lists

using namespace gate_lists;

// ----------------------------------------------------------------------------
// gate_schedule_random
// ----------------------------------------------------------------------------
void test_gate_schedule_random(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);

  const int rounds = 6;
  int       future = 0;
  int       past   = 0;
  int       index  = 0;
  for (int round = 0; round < rounds; round++) {
    std::vector<std::pair<int, uint64_t>> changes;
    for (int p = 0; p < NUM_PORTS; p++) {
      if (round > 0 && env.rng() % 3 == 0) continue;

      // one port takes a full 128-entry list
      size_t       count = p == 7 && round % 2 ? 128 : 1 + env.rng() % 12;
      ScheduleList list  = random_list(env.rng, env.preempt_en, count, count > 16 ? 60 : 120,
                                      count > 16 ? 200 : 2400);
      uint64_t     lead  = 4000 + env.rng() % 12000;
      uint64_t     oper  = env.model.sched.running(p) ? env.model.sched.oper(p).cycle : 0;
      bool         back  = round > 0 && env.rng() % 2 && list.cycle > 5000;
      if (back) {
        lead = 3000 + env.rng() % (list.cycle - 3000);
        back = clear_of_extension(env, p, env.time.ns() + lead);
      }
      if (back) {
        list.base = past_base(env, list.cycle, lead, 1 + env.rng() % 20000);
        past++;
      } else {
        list.base = future_base(env, lead + oper);
        future++;
      }
      program(env, p, list);
      changes.push_back({p, request_change(env, p, static_cast<uint8_t>(env.rng()))});
    }

    // light traffic of random classes on one fast and one slow pair
    for (int i = 0; i < 8; i++) {
      int cls = static_cast<int>(env.rng() % 8);
      wire.send(1, 0, cls, 64 + env.rng() % 200, index++);
      if (i % 4 == 0) wire.send(3, 2, cls, 64 + env.rng() % 60, index++);
    }

    for (const auto& change : changes) finish_change(env, change.first, change.second);
    env.run(4000 + env.rng() % 4000);
  }

  open_all(env, {0, 1, 2, 3, 4, 5, 6, 7}, 4000);
  env.finish();
  report_gates(env);
  env.figure("changes_base_in_future", future, "changes");
  env.figure("changes_base_in_past", past, "changes");
  wire.report("wire");
}

namespace {

// Installs a list with the given extension, then a change offset ns into one
// of its cycles, two cycles ahead
void extend_case(Env& env, int port, uint32_t ext, uint64_t offset, const std::vector<ScheduleEntry>& entries) {
  program(env, port, make_list(future_base(env, 5000), 4000, ext, entries));
  finish_change(env, port, request_change(env, port));
  const ScheduleList& oper = env.model.sched.oper(port);
  uint64_t            next = oper.base + ((env.time.ns() - oper.base) / oper.cycle + 2) * oper.cycle;
  program(env, port, make_list(next + offset, 2000, 0, {entry(0x0F, 1000), entry(0xF0, 1000)}));
  uint64_t change = request_change(env, port);
  check(change == next + offset, "testbench: the change time is not the base");
  finish_change(env, port, change);
  env.run(1000);
}

}  // namespace

// ----------------------------------------------------------------------------
// gate_swap_directed
// ----------------------------------------------------------------------------
void test_gate_swap_directed(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);
  const int port = 0;

  // admin gate states hold until the first change
  program(env, port, make_list(future_base(env, 6000), 3000, 0,
                               {entry(0x0F, 1000), entry(0xF0, 1000), entry(0xFF, 1000)}));
  uint64_t change = request_change(env, port, 0x3C);
  finish_change(env, port, change);
  env.run(3000);

  // base in the past, many cycles back
  program(env, port, make_list(past_base(env, 4000, 2500, 250000), 4000, 0,
                               {entry(0x81, 1500), entry(0x7E, 1500), entry(0x55, 700)}));
  change = request_change(env, port);
  finish_change(env, port, change);
  env.run(2000);

  // Extension. With an oper extension of 500 ns, a change 200 ns into an oper
  // cycle extends the cycle before it, and a change 600 ns into one cuts that
  // cycle short. An extension of 3,600 ns extends by 1,800 ns.
  const std::vector<ScheduleEntry> short_list = {entry(0x81, 1500), entry(0x7E, 1500), entry(0x55, 700)};
  extend_case(env, port, 500, 200, short_list);
  extend_case(env, port, 500, 600, short_list);
  extend_case(env, port, 3600, 1800, short_list);

  // base 100 us ahead, further than any list cycle so far
  program(env, port, make_list(future_base(env, 100000), 5000, 0, {entry(0x3C, 2500), entry(0xC3, 2500)}));
  change = request_change(env, port);
  finish_change(env, port, change);
  env.run(3000);

  // Swap during a guard band. Class 1 is open for 1.5 us in every 3 us and
  // the change falls at the close. A 1,518-byte frame queued 400 ns before
  // the close does not fit the old window, but the new first entry keeps
  // class 1 open for 8 us, so the frame must leave at once.
  const size_t big = 1518;
  program(env, port, make_list(future_base(env, 5000), 3000, 0, {entry(0x02, 1500), entry(0xFD, 1500)}));
  change = request_change(env, port);
  finish_change(env, port, change);
  int held_back = 0;
  for (int trial = 0; trial < 2; trial++) {
    const auto& oper     = env.model.sched.oper(port);
    uint64_t    now      = env.time.ns();
    uint64_t    cycle_at = oper.base + ((now - oper.base) / oper.cycle + 3) * oper.cycle;
    uint64_t    close    = cycle_at + 1500;
    bool        opens    = trial == 0;
    program(env, port, make_list(close, 12000, 0,
                                 {entry(opens ? 0xFF : 0xFD, 8000), entry(0x02, 4000)}));
    change = request_change(env, port);
    check(change == close, "testbench: the change does not fall on the close");

    // the frame ends at ingress about 400 ns before the close
    uint64_t receive = wire_ns(1, big + 4) + 60;
    env.run_until([&] { return env.time.ns() + receive + 400 >= close; }, 400000, "the guard band");
    uint32_t id = wire.send(1, port, 1, big + 4, 9000 + trial);
    env.run_until([&] { return env.time.ns() > close + 11000; }, 400000, "the new list");

    auto found = std::find_if(wire.sent.begin(), wire.sent.end(), [&](const WireCheck::Sent& item) { return item.id == id; });
    check(found != wire.sent.end(), format("guard band trial %d: the frame never left", trial));
    uint64_t queued = wire.queued_at[id];
    env.figure(format("guard_swap_trial%d_queued_before_close", trial), static_cast<double>(close) - queued, "ns");
    env.figure(format("guard_swap_trial%d_start_after_queue", trial), static_cast<double>(found->start) - queued,
               "ns");
    if (opens) {
      // fits the new first entry: held back if it waited past the allowance
      if (found->start > queued + RELEASE_NS) held_back++;
    } else {
      check(found->start + TOLERANCE_NS >= close + 8000,
            format("guard band trial %d: frame started at %llu ns inside the closed first entry", trial,
                   (unsigned long long)found->start));
    }
  }
  // The third entry starts at 4,000 ns, so only an extended cycle reaches it.
  extend_case(env, port, 3000, 1500, {entry(0x81, 2000), entry(0x7E, 2000), entry(0x55, 1000)});

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  wire.report("wire");
  check(held_back == 0, "a frame that fits the first entry of the new list was held back to the change time "
                        "(Transmission Selection, pending list bounds the open time)");
  check(change_log.late_reads == 0,
        change_log.first_error + format(", %llu of %llu changes", (unsigned long long)change_log.late_reads,
                                        (unsigned long long)change_log.requests));
}

// ----------------------------------------------------------------------------
// gate_guard_band
// ----------------------------------------------------------------------------
namespace {

struct Window {
  int      port;
  int      cls;
  uint64_t open;
  uint64_t close;
};

// Open windows of each class between two times, from the model
std::vector<Window> windows(Env& env, int port, uint64_t from, uint64_t to) {
  std::vector<Window> result;
  for (int cls = 0; cls < NUM_CLASSES; cls++) {
    uint64_t time_ns = from;
    while (time_ns < to) {
      GateSegment part = env.model.sched.segment(port, time_ns);
      if ((part.gates >> cls) & 1u) {
        uint64_t close = env.model.sched.next_close(port, cls, time_ns, to + 1000000);
        if (time_ns > from && close < to) result.push_back(Window{port, cls, time_ns, close});
        time_ns = close;
      } else {
        time_ns = part.end;
      }
    }
  }
  return result;
}

}  // namespace

void test_gate_guard_band(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);

  // 10 Gb/s port 0: classes 1, 2 and 3 in turn. 1 Gb/s port 2: classes 1 and 2.
  program(env, 0, make_list(future_base(env, 6000), 6000, 0, {entry(0x02, 2600), entry(0x04, 2000), entry(0x08, 1400)}));
  uint64_t fast_change = request_change(env, 0);
  program(env, 2, make_list(future_base(env, 6000), 50000, 0, {entry(0x02, 30000), entry(0x04, 20000)}));
  uint64_t slow_change = request_change(env, 2);
  finish_change(env, 0, fast_change);
  finish_change(env, 2, slow_change);

  // backlog of random lengths in every class used
  std::map<uint32_t, size_t> length_of;
  int                        index = 0;
  for (int i = 0; i < 14; i++) {
    for (int cls = 1; cls <= 3; cls++) wire.send(1, 0, cls, 64 + env.rng() % 1455, index++);
    if (i % 3 == 0)
      for (int cls = 1; cls <= 2; cls++) wire.send(3, 2, cls, 64 + env.rng() % 1455, index++);
  }
  uint64_t from = env.time.ns();
  env.run(80000);
  uint64_t to = env.time.ns();

  // every frame that fitted the rest of its window after the frame before it
  // had to leave in that window
  int fitting = 0;
  int held    = 0;
  std::string first_held;
  for (int port : {0, 2}) {
    for (const Window& window : windows(env, port, from, to)) {
      std::vector<const WireCheck::Sent*> own;
      const WireCheck::Sent*              next = nullptr;
      for (const auto& item : wire.sent) {
        if (item.port != port || item.cls != window.cls) continue;
        if (item.start + TOLERANCE_NS >= window.open && item.start < window.close) own.push_back(&item);
        else if (item.start >= window.close && !next) next = &item;
      }
      if (!next) continue;
      uint64_t free_at = own.empty() ? window.open : own.back()->end;
      uint64_t needed  = wire_ns(port, next->bytes);
      // The frame must have waited in its queue since the window opened.
      auto queued = wire.queued_at.find(next->id);
      if (queued == wire.queued_at.end() || queued->second + RELEASE_NS > free_at) continue;
      if (free_at + RELEASE_NS + needed + TOLERANCE_NS <= window.close) {
        fitting++;
        if (held++ == 0)
          first_held = format("port %d class %d window %llu to %llu ns: frame id %u of %zu bytes (%llu ns) could "
                              "start at %llu ns but left at %llu ns",
                              port, window.cls, (unsigned long long)window.open, (unsigned long long)window.close,
                              next->id, next->bytes, (unsigned long long)needed, (unsigned long long)free_at,
                              (unsigned long long)next->start);
      } else {
        fitting++;
      }
    }
  }
  env.figure("windows_with_waiting_frame", fitting, "windows");
  env.figure("frames_held_back", held, "frames");

  open_all(env, {0, 2}, 4000);
  env.finish();
  report_gates(env);
  wire.report("wire");
  check(held == 0, "frame held back although it fitted its window: " + first_held);
}

// ----------------------------------------------------------------------------
// gate_time_step
// ----------------------------------------------------------------------------
void test_gate_time_step(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);

  program(env, 0, make_list(future_base(env, 6000), 5000, 300,
                            {entry(0x81, 1200, RBT_SCH_OP_SET_AND_HOLD), entry(0x7E, 1800, RBT_SCH_OP_SET_AND_RELEASE),
                             entry(0x3C, 700), entry(0xC3, 900)}));
  uint64_t fast_change = request_change(env, 0);
  program(env, 2, make_list(future_base(env, 6000), 7000, 0, {entry(0x0F, 2500), entry(0xF0, 2500), entry(0xFF, 1000)}));
  uint64_t slow_change = request_change(env, 2);
  finish_change(env, 0, fast_change);
  finish_change(env, 2, slow_change);

  // Every advance is that of one sample. Above TIME_STEP_THRESH (16 ns at
  // reset) the lists restart and STEP_COUNT counts, and the move of 12 ns
  // within it is ordinary time that the gates follow without a restart.
  struct Step {
    int64_t advance;
    bool    declared;
  };
  const Step steps[] = {{2300, true}, {-3700, true}, {600, true}, {12, false}, {-5, true}, {47000, true}, {-900, true}};
  int        index   = 0;
  uint64_t   declared = 0;
  for (const Step& step : steps) {
    for (int i = 0; i < 3; i++) wire.send(1, 0, static_cast<int>(env.rng() % 8), 64 + env.rng() % 300, index++);
    env.run(1500 + env.rng() % 1500);

    // frames on the wire at the step keep the schedule they started under
    uint64_t before = env.time.ns();
    env.move_time(step.advance);
    uint64_t after = env.time.ns();
    wire.exempt_spans.push_back({std::min(before, after) - 20000, std::max(before, after) + 2000});
    if (step.declared) declared++;
    env.run(3000);
    uint32_t count = env.read_ok(RBT_SCH_STEP_COUNT);
    check(count == declared, format("STEP_COUNT reads %u after an advance of %lld ns, expected %llu", count,
                                    (long long)step.advance, (unsigned long long)declared));
  }

  // A step back while a change is pending keeps its change time.
  program(env, 2, make_list(future_base(env, 9000), 4000, 0, {entry(0x33, 2000), entry(0xCC, 2000)}));
  uint64_t change = request_change(env, 2);
  env.run(500);
  env.time.step(-4000);
  env.run(200);
  uint64_t kept = (uint64_t(env.read_ok(RBT_SCH_CHANGE_HI(2))) << 32) | env.read_ok(RBT_SCH_CHANGE_LO(2));
  check(kept == change, format("CHANGE reads %llu ns after a step back, expected %llu", (unsigned long long)kept,
                               (unsigned long long)change));
  wire.exempt_spans.push_back({env.time.ns() - 20000, env.time.ns() + 6000});
  finish_change(env, 2, change);
  env.run(4000);

  open_all(env, {0, 2}, 4000);
  env.finish();
  report_gates(env);
  env.figure("steps_declared", static_cast<double>(env.model.sched.steps()), "steps");
  env.figure("restarts_seen", static_cast<double>(env.gate_checker.restarts), "ports");
  env.figure("restart_cycles_max", static_cast<double>(env.gate_checker.restart_max), "cycles");
  wire.report("wire");
}

// ----------------------------------------------------------------------------
// Shapers
// ----------------------------------------------------------------------------
namespace {

uint32_t slope(double bits_per_second) { return static_cast<uint32_t>(std::lround(bits_per_second * 4096 / CORE_HZ)); }

double port_rate(int port) { return fast_port(port) ? 10e9 : 1e9; }

void set_shaper(Env& env, int port, int shaper, int cls, double rate, int32_t hi, int32_t lo) {
  uint32_t idle = slope(rate);
  env.write_ok(RBT_SCH_CBS_IDLE(port, shaper), idle);
  env.write_ok(RBT_SCH_CBS_SEND(port, shaper), slope(port_rate(port)) - idle);
  env.write_ok(RBT_SCH_CBS_HI(port, shaper), static_cast<uint32_t>(hi));
  env.write_ok(RBT_SCH_CBS_LO(port, shaper), static_cast<uint32_t>(lo));
  env.write_ok(RBT_SCH_CBS_CFG(port, shaper), static_cast<uint32_t>(cls) | (1u << 8));
}

void set_admin_gates(Env& env, int port, uint8_t gates) {
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_ADMIN_GATES(gates));
}

std::vector<WireCheck::Sent> of_class(const WireCheck& wire, int port, int cls, size_t from) {
  std::vector<WireCheck::Sent> result;
  for (size_t i = from; i < wire.sent.size(); i++)
    if (wire.sent[i].port == port && wire.sent[i].cls == cls) result.push_back(wire.sent[i]);
  return result;
}

// Rate in bit/s of wire bits from the start of frame skip to the start of the last
double measured_rate(const std::vector<WireCheck::Sent>& frames, size_t skip) {
  if (frames.size() < skip + 2) return 0;
  double bits = 0;
  for (size_t i = skip; i + 1 < frames.size(); i++) bits += wire_bits(frames[i].bytes);
  double span = static_cast<double>(frames.back().start - frames[skip].start) * 1e-9;
  return bits / span;
}

void wait_queued(Env& env, uint64_t limit) {
  env.run_until([&] { return env.traffic_idle(); }, limit, "the frames to enter");
  env.run(400);
}

}  // namespace

void test_cbs_shaping(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);
  const int    port  = 0;
  const double rate  = 4e9;
  const size_t bytes = 500;
  int          index = 0;
  std::string  errors;

  // Credit in 2^-12 bit: one 500-byte frame on the wire at the send slope
  double  frame_cycles = wire_ns(port, bytes) * CORE_HZ * 1e-9;
  double  frame_credit = (slope(port_rate(port)) - slope(rate)) * frame_cycles;
  int32_t wide         = 1 << 30;

  // Rate: shaped class 5 beside unshaped class 0, both waiting
  set_shaper(env, port, 0, 5, rate, wide, -wide);
  set_admin_gates(env, port, 0x00);
  for (int i = 0; i < 24; i++) {
    wire.send(1, port, 5, bytes, index++);
    wire.send(1, port, 0, bytes, index++);
  }
  wait_queued(env, 200000);
  size_t mark = wire.sent.size();
  set_admin_gates(env, port, 0xFF);
  env.run_until([&] { return of_class(wire, port, 5, mark).size() >= 24; }, 200000, "the shaped frames");
  double shaped = measured_rate(of_class(wire, port, 5, mark), 2);
  env.figure("cbs_rate_class5", shaped / 1e9, "Gb/s");
  env.figure("cbs_rate_class5_target", rate / 1e9, "Gb/s");
  if (std::fabs(shaped - rate) > 0.05 * rate)
    errors += format(" class 5 rate %.3f Gb/s against an idle slope of %.3f Gb/s (5%%);", shaped / 1e9, rate / 1e9);
  env.run_until([&] { return env.scoreboard.pending_required() == 0; }, 200000, "the best-effort frames");

  // loCredit: the credit after each frame stops at half a frame
  int32_t low = -static_cast<int32_t>(frame_credit / 2);
  set_shaper(env, port, 0, 5, rate, wide, low);
  set_admin_gates(env, port, 0x00);
  for (int i = 0; i < 12; i++) wire.send(1, port, 5, bytes, index++);
  wait_queued(env, 100000);
  mark = wire.sent.size();
  set_admin_gates(env, port, 0xFF);
  env.run_until([&] { return of_class(wire, port, 5, mark).size() >= 12; }, 200000, "the clamped frames");
  std::vector<WireCheck::Sent> clamped = of_class(wire, port, 5, mark);
  double period    = static_cast<double>(clamped.back().start - clamped[2].start) / (clamped.size() - 3);
  double frame     = static_cast<double>(wire_ns(port, clamped[2].bytes));
  double expected  = frame + (-low) / static_cast<double>(slope(rate)) / CORE_HZ * 1e9;
  double unclamped = frame * port_rate(port) / rate;
  env.figure("cbs_locredit_period", period, "ns");
  env.figure("cbs_locredit_period_expected", expected, "ns");
  env.figure("cbs_unclamped_period", unclamped, "ns");
  if (period < 0.97 * expected || period > (expected + unclamped) / 2)
    errors += format(" period %.1f ns with loCredit at half a frame, expected %.1f ns (unclamped %.1f ns);",
                     period, expected, unclamped);

  // hiCredit: class 7 takes the wire while class 5 waits, then class 5 may
  // send hiCredit / (frame at send slope) + 1 frames back to back
  int32_t high = static_cast<int32_t>(frame_credit * 1.5);
  set_shaper(env, port, 0, 5, rate, high, -wide);
  set_admin_gates(env, port, 0x00);
  for (int i = 0; i < 10; i++) wire.send(1, port, 7, 1518, index++);
  for (int i = 0; i < 8; i++) wire.send(1, port, 5, bytes, index++);
  wait_queued(env, 200000);
  mark = wire.sent.size();
  set_admin_gates(env, port, 0xFF);
  env.run_until([&] { return of_class(wire, port, 5, mark).size() >= 8; }, 200000, "the burst");
  std::vector<WireCheck::Sent> burst = of_class(wire, port, 5, mark);
  double recover = frame_credit * 0.5 / slope(rate) / CORE_HZ * 1e9;
  size_t run     = 1;
  while (run < burst.size() && burst[run].start < burst[run - 1].end + recover * 0.6) run++;
  env.figure("cbs_hicredit_burst", static_cast<double>(run), "frames");
  env.figure("cbs_hicredit_burst_expected", 2, "frames");
  if (run != 2) errors += format(" burst of %zu frames after a long wait with hiCredit at 1.5 frames, expected 2;", run);

  set_admin_gates(env, port, 0xFF);
  env.finish();
  wire.report("wire");
  check(errors.empty(), "shaper:" + errors);
}

void test_cbs_gate_frozen(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck    wire(env);
  const int    port  = 0;
  const double rate  = 4e9;
  const size_t bytes = 500;

  // Class 5 open 10 us in 20 us. Frozen credit gives the idle slope over the
  // open time only; credit that grew while closed would send at line rate.
  set_shaper(env, port, 0, 5, rate, 1 << 30, -(1 << 30));
  program(env, port, make_list(future_base(env, 6000), 20000, 0, {entry(0xFF, 10000), entry(0xDF, 10000)}));
  uint64_t change = request_change(env, port, 0xDF);
  for (int i = 0; i < 48; i++) wire.send(1, port, 5, bytes, i);
  finish_change(env, port, change);
  uint64_t from = change + 2 * 20000;
  uint64_t to   = from + 3 * 20000;
  env.run_until([&] { return env.time.ns() > to + 2000; }, 400000, "three list cycles");

  double bits = 0;
  for (const auto& item : wire.sent)
    if (item.cls == 5 && item.start >= from && item.start < to) bits += wire_bits(item.bytes);
  double over_open = bits / (3 * 10000e-9);
  env.figure("cbs_frozen_rate_over_open_time", over_open / 1e9, "Gb/s");
  env.figure("cbs_frozen_rate_target", rate / 1e9, "Gb/s");

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  wire.report("wire");
  check(over_open <= 1.05 * rate && over_open >= 0.85 * rate,
        format("class 5 sent %.3f Gb/s over its open time, expected the idle slope %.3f Gb/s (credit frozen while "
               "the gate is closed)",
               over_open / 1e9, rate / 1e9));
}

// ----------------------------------------------------------------------------
// preempt_hold
// ----------------------------------------------------------------------------
void test_preempt_hold(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  WireCheck wire(env);
  const int port = 0;

  // class 7 express, the rest preemptable; a hold window of 8 us in 20 us
  env.write_ok(RBT_SCH_EXPRESS_MAP(port), 0x80);
  env.write_ok(RBT_IN_PORT_CFG(3), RBT_PORT_CFG(1, 0, 0x01));
  program(env, port, make_list(future_base(env, 6000), 20000, 0,
                               {entry(0xFF, 12000, RBT_SCH_OP_SET_AND_RELEASE),
                                entry(0xFF, 8000, RBT_SCH_OP_SET_AND_HOLD)}));
  uint64_t change = request_change(env, port);

  // preemptable 1,518-byte frames back to back, express frames in the windows
  int index = 0;
  for (int i = 0; i < 64; i++) wire.send(1, port, 1, 1518, index++);
  finish_change(env, port, change);
  for (int window = 0; window < 4; window++) {
    uint64_t now  = env.time.ns();
    uint64_t hold = change + ((now - change) / 20000 + 1) * 20000 - 8000;
    env.run_until([&] { return env.time.ns() >= hold - 2000; }, 400000, "the hold window");
    for (int i = 0; i < 4; i++) wire.send(3, port, 7, 64 + env.rng() % 100, index++);
    env.run_until([&] { return env.time.ns() >= hold + 8000; }, 400000, "the end of the window");
  }

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  wire.report("wire");
  const TxMac& mac = env.tx[port];
  env.figure("merge_preemptions", static_cast<double>(mac.preemptions), "fragments");
  env.figure("merge_hold_preemptions", static_cast<double>(mac.hold_preemptions), "fragments");
  env.figure("merge_frames_resumed", static_cast<double>(mac.frames_resumed), "frames");
  env.figure("merge_fragments_per_frame_max", static_cast<double>(mac.fragments_max), "fragments");
  if (mac.fragment_min != ~0ull) env.figure("merge_fragment_min", static_cast<double>(mac.fragment_min), "bytes");
  env.figure("merge_pause_max", static_cast<double>(mac.pause_max) / 3000, "ns");
  env.figure("merge_express_wait_max", static_cast<double>(mac.express_wait_max) / 3000, "ns");

  if (!env.preempt_en) {
    // Without preemption every class is express and hold stays low.
    check(env.gate_checker.hold_edges == 0, "o_mm_hold moved in the build without preemption");
    check(mac.preemptions == 0, "a frame was preempted in the build without preemption");
    return;
  }
  check(mac.hold_preemptions > 0, "no preemptable frame was in flight when hold rose");
  check(mac.pause_max / 3000 >= 6000, format("longest pause of a preemptable frame %llu ns, a frame must be held "
                                             "across the 8 us window",
                                             (unsigned long long)(mac.pause_max / 3000)));
  check(mac.fragment_min >= TxMac::MIN_FRAGMENT,
        format("fragment of %llu bytes, minimum 64", (unsigned long long)mac.fragment_min));
}

}  // namespace tb
