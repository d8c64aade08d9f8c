// ============================================================================
// test_fixes_gates.cpp : list bank reads, gate edges, hold entries, steps
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "Vrbt_top.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_gate_lists.h"

namespace tb {

void test_list_bank_read(Env& env);
void test_gate_edges_change_a(Env& env);
void test_gate_edges_change_b(Env& env);
void test_gate_edges_change_c(Env& env);
void test_hold_cut_entry_a(Env& env);
void test_hold_cut_entry_b(Env& env);
void test_gate_jump(Env& env);

using namespace gate_lists;

namespace {

constexpr uint64_t RESULT_LIMIT = 20000;

// Failed checks with the figures of the schedule checker
struct ScheduleVerdict : Verdict {
  // The schedule checker counts instead of failing, so that the figures of
  // the test are printed before its verdict.
  void schedule(Env& env) {
    const GateChecker& checker = env.gate_checker;
    env.figure("schedule_mismatch_cycles", static_cast<double>(checker.mismatches), "cycles");
    env.figure("gate_edge_lag_max", static_cast<double>(checker.gate_lag_max), "cycles");
    env.figure("hold_edge_lag_max", static_cast<double>(checker.hold_lag_max), "cycles");
    expect(checker.mismatches == 0,
           format("%llu cycles against the schedule, first: %s", (unsigned long long)checker.mismatches,
                  checker.first_mismatch.c_str()));
  }
};

void begin(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  env.gate_checker.count_mismatches = true;
}

// Distinct gate states for consecutive entries
uint8_t next_gates(std::mt19937_64& rng, uint8_t previous) {
  uint8_t gates = previous;
  while (gates == previous) gates = static_cast<uint8_t>(rng());
  return gates;
}

ScheduleList random_entries(std::mt19937_64& rng, size_t count, uint32_t low, uint32_t high, int hold_share) {
  ScheduleList list;
  uint8_t      gates = 0;
  for (size_t i = 0; i < count; i++) {
    gates = next_gates(rng, gates);
    int op = RBT_SCH_OP_SET_GATES;
    if (hold_share && rng() % hold_share == 0) op = rng() % 2 ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    list.entries.push_back(entry(gates, low + static_cast<uint32_t>(rng() % (high - low + 1)), op));
  }
  list.cycle = list_length(list);
  return list;
}

// First cycle start of the oper list at or after a time
uint64_t cycle_start_after(Env& env, int port, uint64_t time_ns) {
  const ScheduleList& oper = env.model.sched.oper(port);
  uint64_t            n    = (time_ns - oper.base + oper.cycle - 1) / oper.cycle;
  return oper.base + n * oper.cycle;
}

// Whether a sample of the time unit falls on a given ns, with no step between
bool sampled_at(Env& env, uint64_t time_ns) {
  uint64_t units = env.time.units();
  uint64_t want  = time_ns * 3000;
  if (want < units) return false;
  uint64_t cycles = (want - units + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE;
  return (units + cycles * UNITS_PER_CYCLE) / 3000 == time_ns;
}

uint8_t port_gates(Env& env, int port) { return static_cast<uint8_t>(env.top->o_gate_state >> (8 * port)); }
int     port_hold(Env& env, int port) { return (env.top->o_mm_hold >> port) & 1; }

}  // namespace

// ----------------------------------------------------------------------------
// list_bank_read
// ----------------------------------------------------------------------------
namespace {

struct BankReads {
  uint64_t    reads = 0;
  uint64_t    wrong = 0;
  std::string first;
};

void read_entry(Env& env, BankReads& tally, int port, bool oper, const ScheduleList& list, const char* when) {
  size_t   index    = env.rng() % list.entries.size();
  bool     interval = env.rng() % 2;
  uint32_t address  = (oper ? RBT_SCH_OPER_ENTRY(port, index) : RBT_SCH_ADMIN_ENTRY(port, index)) + (interval ? 4 : 0);
  const ScheduleEntry& item = list.entries[index];
  uint32_t want  = interval ? item.interval : RBT_SCH_ENTRY_CTRL(item.gates, item.op);
  uint32_t value = env.read_ok(address);
  tally.reads++;
  if (value == want) return;
  if (tally.wrong++ == 0)
    tally.first = format("port %d %s_ENTRY[%zu] %s word read 0x%08x %s, the entry holds 0x%08x", port,
                         oper ? "OPER" : "ADMIN", index, interval ? "interval" : "gate", value, when, want);
}

}  // namespace

void test_list_bank_read(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  const int       ports = 4;
  const int       rounds = 12;
  BankReads       oper_reads;
  BankReads       admin_reads;
  std::vector<ScheduleList> lists(ports);

  // short entries on four ports, so that every walker reads its bank often
  std::vector<uint64_t> changes;
  for (int p = 0; p < ports; p++) {
    lists[p]      = random_entries(env.rng, 4 + env.rng() % 13, 16, 120, 4);
    lists[p].base = future_base(env, 4000);
    program(env, p, lists[p]);
    changes.push_back(request_change(env, p));
  }
  for (int p = 0; p < ports; p++) finish_change(env, p, changes[p]);

  // oper reads at random times
  for (int i = 0; i < 300; i++) {
    int p = static_cast<int>(env.rng() % ports);
    read_entry(env, oper_reads, p, true, lists[p], "while the list runs");
    env.run(env.rng() % 40);
  }

  // Admin reads just after CONFIG_CHANGE, while the analyzer scans the new
  // list, then oper reads of the other ports until the change.
  for (int round = 0; round < rounds; round++) {
    int          port = round % ports;
    ScheduleList next = random_entries(env.rng, 4 + env.rng() % 13, 16, 120, 4);
    next.base         = cycle_start_after(env, port, env.time.ns() + 3000);
    program(env, port, next);
    env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
    for (int i = 0; i < 25; i++) {
      read_entry(env, admin_reads, port, false, next, "while the change is analysed");
      env.run(env.rng() % 8);
    }

    uint64_t waited = env.cycle;
    uint32_t result = 0;
    do {
      check(env.cycle - waited < RESULT_LIMIT, format("port %d: no admission result for the list change", port));
      result = env.read_ok(RBT_AD_RES_STATUS);
    } while (!RBT_AD_RES_VALID(result));
    check(RBT_AD_RES_KIND(result) == 2 && RBT_AD_RES_ACCEPTED(result),
          format("port %d: RES_STATUS 0x%08x after a list change", port, result));
    env.write_ok(RBT_AD_RES_POP, 1);

    uint64_t change = env.model.sched.pending_time(port);
    for (int i = 0; i < 25 && env.time.ns() + 1000 < change; i++) {
      int other = (port + 1 + static_cast<int>(env.rng() % (ports - 1))) % ports;
      read_entry(env, oper_reads, other, true, lists[other], "while another port changes");
      env.run(env.rng() % 40);
    }
    finish_change(env, port, change);
    lists[port] = next;
  }

  open_all(env, {0, 1, 2, 3}, 4000);
  env.finish();
  env.figure("oper_entry_reads", static_cast<double>(oper_reads.reads), "reads");
  env.figure("oper_entry_wrong", static_cast<double>(oper_reads.wrong), "reads");
  env.figure("admin_entry_reads", static_cast<double>(admin_reads.reads), "reads");
  env.figure("admin_entry_wrong", static_cast<double>(admin_reads.wrong), "reads");
  verdict.expect(oper_reads.wrong == 0, format("%llu of %llu OPER_ENTRY reads wrong, first: %s",
                                               (unsigned long long)oper_reads.wrong,
                                               (unsigned long long)oper_reads.reads, oper_reads.first.c_str()));
  verdict.expect(admin_reads.wrong == 0, format("%llu of %llu ADMIN_ENTRY reads wrong, first: %s",
                                                (unsigned long long)admin_reads.wrong,
                                                (unsigned long long)admin_reads.reads, admin_reads.first.c_str()));
  verdict.schedule(env);
  verdict.done();
}

// ----------------------------------------------------------------------------
// gate_edges_change_a, _b, _c
// ----------------------------------------------------------------------------
namespace {

// Lag of every gate edge of one port, by the kind of edge the test names
struct EdgeLags {
  std::array<uint64_t, 8> counts{};
  uint64_t                worst = 0;
  uint64_t                edges = 0;

  void add(uint64_t lag) {
    counts[std::min<uint64_t>(lag, counts.size() - 1)]++;
    worst = std::max(worst, lag);
    edges++;
  }

  void report(Env& env, const char* name) const {
    env.figure(format("%s_edges", name), static_cast<double>(edges), "edges");
    env.figure(format("%s_lag_max", name), static_cast<double>(worst), "cycles");
    for (size_t lag = 0; lag < counts.size(); lag++)
      if (counts[lag]) env.figure(format("%s_at_lag_%zu", name, lag), static_cast<double>(counts[lag]), "edges");
  }
};

// Follows o_gate_state of one port and gives each change its lag behind the
// first sample at which the schedule took the state shown.
struct EdgeWatch {
  Env&     env;
  int      port;
  uint8_t  expected = 0xFF;
  uint8_t  shown    = 0xFF;
  uint64_t since    = 0;
  std::function<void(uint64_t first_cycle, uint64_t lag, uint8_t gates)> on_edge;

  EdgeWatch(Env& environment, int watched) : env(environment), port(watched) {
    env.on_cycle_hook = [this] { observe(); };
  }
  ~EdgeWatch() { env.on_cycle_hook = nullptr; }

  // The outputs seen at the start of a cycle are those the checker samples
  // in it, and the time of the cycle before is already recorded.
  void observe() {
    if (!env.model.sched.enabled(port) || env.cycle < 2) return;
    uint8_t model = env.model.sched.segment(port, env.gate_checker.time_at(env.cycle - 1)).gates;
    if (model != expected) {
      expected = model;
      since    = env.cycle - 1;
    }
    uint8_t gates = port_gates(env, port);
    if (gates != shown && gates == expected && on_edge) on_edge(since, env.cycle - since, gates);
    shown = gates;
  }
};

}  // namespace

// A cycle start of 753 ns while the placement of a new change is decided.
// The change times of the new lists fall on the same grid, so the schedule
// keeps its edges while T moves over the last 24 ns before a cycle start.
void test_gate_edges_change_a(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  const int       port = 0;

  ScheduleList list = make_list(future_base(env, 4000), 753, 0, {entry(0x0F, 290), entry(0xF0, 255), entry(0x3C, 270)});
  program(env, port, list);
  finish_change(env, port, request_change(env, port));

  std::vector<std::pair<uint64_t, uint64_t>> edges;
  std::vector<uint64_t>                      placements;
  EdgeWatch watch(env, port);
  watch.on_edge = [&](uint64_t first_cycle, uint64_t lag, uint8_t) {
    edges.push_back({env.gate_checker.time_at(first_cycle), lag});
  };

  // T from CHANGE_MIN. The write to T takes a fixed time on an idle
  // admission queue, measured on the first change, so the later writes
  // place T 5 to 24 ns before a cycle start.
  const int trials   = 21;
  uint64_t  lead     = 0;
  uint64_t  lead_min = ~0ull;
  uint64_t  lead_max = 0;
  uint64_t  ahead_min = ~0ull;
  uint64_t  ahead_max = 0;
  for (int trial = 0; trial < trials; trial++) {
    uint64_t aim  = trial == 0 ? 0 : 4 + trial;
    uint64_t edge = cycle_start_after(env, port, env.time.ns() + 500);
    list.base     = cycle_start_after(env, port, edge + 1200);
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(list.base));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(list.base >> 32));
    env.run_until([&] { return env.time.ns() + aim + lead >= edge; }, 10000, "the write time");
    uint64_t issued = env.time.ns();
    uint64_t change = request_change(env, port);
    uint64_t t      = env.read64(RBT_SCH_CHANGE_MIN_LO(port)) - SchedModel::CHANGE_LEAD_NS;
    placements.push_back(t);
    if (trial == 0) lead = t - issued;
    lead_min = std::min(lead_min, t - issued);
    lead_max = std::max(lead_max, t - issued);
    if (trial > 0) {
      ahead_min = std::min(ahead_min, cycle_start_after(env, port, t) - t);
      ahead_max = std::max(ahead_max, cycle_start_after(env, port, t) - t);
    }
    finish_change(env, port, change);
  }

  // edges in the 200 ns after a T against all others
  EdgeLags near_t;
  EdgeLags other;
  for (const auto& item : edges) {
    bool near = std::any_of(placements.begin(), placements.end(),
                            [&](uint64_t t) { return item.first >= t && item.first < t + 200; });
    (near ? near_t : other).add(item.second);
  }

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  env.figure("changes", trials, "changes");
  env.figure("write_to_t_min", static_cast<double>(lead_min), "ns");
  env.figure("write_to_t_max", static_cast<double>(lead_max), "ns");
  env.figure("t_before_cycle_start_min", static_cast<double>(ahead_min), "ns");
  env.figure("t_before_cycle_start_max", static_cast<double>(ahead_max), "ns");
  near_t.report(env, "edges_near_t");
  other.report(env, "edges_elsewhere");
  verdict.expect(near_t.worst <= 2 && other.worst <= 2,
                 format("a gate edge showed %llu cycles after its first sample (%llu within 200 ns after T, %llu "
                        "elsewhere), Interface Specification section 5.1 allows 1 or 2",
                        (unsigned long long)std::max(near_t.worst, other.worst), (unsigned long long)near_t.worst,
                        (unsigned long long)other.worst));
  verdict.schedule(env);
  verdict.done();
}

// Eight entries of 16 to 18 ns with an extension of three cycles, and a
// change off the oper grid a few cycles ahead, so that each change extends
// the cycle before it, at times while an entry end is being set up.
void test_gate_edges_change_b(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  const int       port = 0;

  ScheduleList list = random_entries(env.rng, 8, 16, 18, 0);
  list.ext          = 3 * list.cycle;
  list.base         = future_base(env, 4000);
  program(env, port, list);
  finish_change(env, port, request_change(env, port));

  EdgeLags  lags;
  EdgeWatch watch(env, port);
  watch.on_edge = [&](uint64_t, uint64_t lag, uint8_t) { lags.add(lag); };

  // The first change, based far ahead, measures the time from the write to
  // T. Every later change takes the earliest cycle start E at or after
  // T + 256 ns, so the cycle before E may already run when the extension is
  // decided, and a base off the grid within the cycle after E. Every change
  // brings new intervals and a cycle time up to 12 ns shorter or 30 ns
  // longer than their sum, so the decision meets other points of an entry.
  const int trials   = 60;
  int       extended = 0;
  uint64_t  lead     = 0;
  for (int trial = 0; trial < trials; trial++) {
    ScheduleList next = random_entries(env.rng, 8, 16, 18, 0);
    next.cycle        = next.cycle - 12 + static_cast<uint32_t>(env.rng() % 43);
    next.ext          = 3 * next.cycle;
    program(env, port, next);
    const ScheduleList& oper  = env.model.sched.oper(port);
    uint64_t            now   = env.time.ns();
    uint64_t            first = now + lead + SchedModel::CHANGE_LEAD_NS + 40 + env.rng() % 40;
    uint64_t            base  = cycle_start_after(env, port, trial == 0 ? now + 2000 : first);
    base += 1 + env.rng() % (oper.cycle - 1);
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(base));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(base >> 32));
    uint64_t issued = env.time.ns();
    uint64_t change = request_change(env, port);
    if (trial == 0) lead = env.read64(RBT_SCH_CHANGE_MIN_LO(port)) - SchedModel::CHANGE_LEAD_NS - issued;
    extended++;
    finish_change(env, port, change);
    env.run(env.rng() % 64);
  }

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  env.figure("changes_extended", extended, "changes");
  env.figure("write_to_t", static_cast<double>(lead), "ns");
  lags.report(env, "edges");
  verdict.expect(lags.worst <= 2, format("a gate edge showed %llu cycles after its first sample, Interface "
                                         "Specification section 5.1 allows 1 or 2",
                                         (unsigned long long)lags.worst));
  verdict.schedule(env);
  verdict.done();
}

// Three entries whose third starts 1 to 4 ns before the cycle end, on
// cycles of 700 to 1,300 ns, six cycles each. Entry 0 raises hold and entry 1 releases it.
void test_gate_edges_change_c(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  const int       port = 0;

  EdgeLags  after_cut;
  EdgeLags  after_skip;
  EdgeLags  other;
  uint8_t   first_gates = 0;
  uint8_t   cut_gates   = 0;
  EdgeWatch watch(env, port);
  watch.on_edge = [&](uint64_t first_cycle, uint64_t lag, uint8_t gates) {
    if (gates != first_gates) {
      other.add(lag);
      return;
    }
    uint8_t before = env.model.sched.segment(port, env.gate_checker.time_at(first_cycle - 1)).gates;
    (before == cut_gates ? after_cut : after_skip).add(lag);
  };

  const int lists = 8;
  for (int round = 0; round < lists; round++) {
    uint32_t cycle = 700 + static_cast<uint32_t>(env.rng() % 601);
    uint32_t cut   = 1 + static_cast<uint32_t>(env.rng() % 4);
    uint32_t first = 16 + static_cast<uint32_t>(env.rng() % (cycle - cut - 32));
    first_gates    = static_cast<uint8_t>(0x11u << (round % 4));
    cut_gates      = static_cast<uint8_t>(~first_gates);
    ScheduleList list =
        make_list(0, cycle, 0,
                  {entry(first_gates, first, RBT_SCH_OP_SET_AND_HOLD),
                   entry(0x00, cycle - cut - first, RBT_SCH_OP_SET_AND_RELEASE), entry(cut_gates, 16 + cut)});
    list.base = env.model.sched.running(port) ? cycle_start_after(env, port, env.time.ns() + 3000)
                                              : future_base(env, 3000);
    program(env, port, list);
    uint64_t change = request_change(env, port);
    finish_change(env, port, change);
    env.run_until([&] { return env.time.ns() > change + 6 * uint64_t(cycle); }, 100000, "six list cycles");
  }

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  after_cut.report(env, "entry0_after_sampled_cut");
  after_skip.report(env, "entry0_after_skipped_cut");
  other.report(env, "other");
  uint64_t worst = std::max({after_cut.worst, after_skip.worst, other.worst});
  verdict.expect(worst <= 2, format("a gate edge showed %llu cycles after its first sample (entry 0 after a sampled "
                                    "cut entry %llu, after a skipped one %llu, other edges %llu), Interface "
                                    "Specification section 5.1 allows 1 or 2",
                                    (unsigned long long)worst, (unsigned long long)after_cut.worst,
                                    (unsigned long long)after_skip.worst, (unsigned long long)other.worst));
  verdict.schedule(env);
  verdict.done();
}

// ----------------------------------------------------------------------------
// hold_cut_entry_a, _b
// ----------------------------------------------------------------------------
// A change cuts a hold or release entry 1 ns after its start. Half of the
// trials place that nanosecond where no sample falls.
void test_hold_cut_entry_a(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  const int       port = 0;

  const int trials   = 8;
  int       skipped  = 0;
  int       sampled  = 0;
  int       wrong    = 0;
  int       wrong_skipped = 0;
  std::string first_wrong;
  for (int trial = 0; trial < trials; trial++) {
    bool release   = trial % 2 == 0;
    bool want_miss = trial % 4 < 2;
    int  first_op  = release ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE;
    int  last_op   = release ? RBT_SCH_OP_SET_AND_RELEASE : RBT_SCH_OP_SET_AND_HOLD;

    // the running list, based so that the cut nanosecond is or is not sampled
    ScheduleList running = make_list(0, 1000, 0, {entry(0xFF, 300, first_op), entry(0x0F, 300), entry(0xF0, 400, last_op)});
    uint64_t     base    = 0;
    uint64_t     cut     = 0;
    for (uint64_t shift = 0; shift < 8; shift++) {
      base = future_base(env, 3000 + (env.model.sched.running(port) ? env.model.sched.oper(port).cycle : 0)) + shift;
      cut  = base + 3000 + 600;
      if (sampled_at(env, cut) != want_miss) break;
    }
    running.base = base;
    program(env, port, running);
    finish_change(env, port, request_change(env, port));

    // one-entry list whose base lies 1 ns into the last entry, three cycles on
    bool no_sample = !sampled_at(env, cut);
    program(env, port, make_list(cut + 1, 1000, 0, {entry(0xFF, 1000)}));
    uint64_t change = request_change(env, port);
    check(change == cut + 1, "testbench: the change does not fall 1 ns into the last entry");
    finish_change(env, port, change);
    env.run(200);

    int want = release ? 0 : 1;
    int seen = port_hold(env, port);
    (no_sample ? skipped : sampled)++;
    if (seen != want) {
      wrong++;
      if (no_sample) wrong_skipped++;
      if (first_wrong.empty())
        first_wrong = format("o_mm_hold %d after a change 1 ns into a %s entry at %llu ns (%s), expected %d", seen,
                             release ? "SetAndReleaseMAC" : "SetAndHoldMAC", (unsigned long long)cut,
                             no_sample ? "no sample in it" : "sampled", want);
    }
  }

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  env.figure("trials", trials, "changes");
  env.figure("trials_cut_entry_not_sampled", skipped, "changes");
  env.figure("trials_cut_entry_sampled", sampled, "changes");
  env.figure("trials_hold_wrong", wrong, "changes");
  env.figure("trials_hold_wrong_not_sampled", wrong_skipped, "changes");
  verdict.expect(skipped > 0 && sampled > 0, "testbench: the trials did not cover both sampled and skipped entries");
  verdict.expect(wrong == 0, format("%d of %d trials left o_mm_hold wrong after the change, first: %s", wrong, trials,
                                    first_wrong.c_str()));
  verdict.schedule(env);
  verdict.done();
}

// After a hold, a release entry that the cycle end cuts to 1 ns, where no
// sample falls, must release the preemptable class 0 frame.
void test_hold_cut_entry_b(Env& env) {
  begin(env);
  ScheduleVerdict verdict;
  WireCheck       wire(env);
  const int       port = 0;
  env.write_ok(RBT_SCH_EXPRESS_MAP(port), 0xFE);

  program(env, port, make_list(future_base(env, 4000), 1000, 0,
                               {entry(0xFF, 500, RBT_SCH_OP_SET_AND_HOLD), entry(0xFF, 500)}));
  finish_change(env, port, request_change(env, port));
  env.run(1000);
  verdict.expect(port_hold(env, port) == 1, "o_mm_hold low under a list that holds");

  // 1,000 ns is 480 cycles, so the samples keep their place in every cycle.
  uint64_t base = 0;
  for (uint64_t shift = 0; shift < 4; shift++) {
    base = cycle_start_after(env, port, env.time.ns() + 3000) + 500 + shift;
    if (!sampled_at(env, base + 999)) break;
  }
  check(!sampled_at(env, base + 999), "testbench: no base leaves the cut entry without a sample");
  program(env, port, make_list(base, 1000, 0, {entry(0xFF, 999), entry(0xFF, 16, RBT_SCH_OP_SET_AND_RELEASE)}));
  uint64_t change = request_change(env, port);
  finish_change(env, port, change);

  uint32_t id       = wire.send(1, port, 0, 200, 0);
  uint64_t fall     = 0;
  uint64_t deadline = change + 25000;
  env.run_until([&] {
    if (!fall && !port_hold(env, port)) fall = env.time.ns();
    return env.time.ns() >= deadline || (fall && !wire.sent.empty());
  }, 20000, "the release");
  uint64_t left = wire.sent.empty() ? 0 : wire.sent.front().start;
  env.figure("release_due_after_change", 999, "ns");
  env.figure("hold_fell_after_change", fall ? static_cast<double>(fall - change) : -1, "ns");
  env.figure("frame_left_after_change", left ? static_cast<double>(left - change) : -1, "ns");

  open_all(env, {port}, 4000);
  env.finish();
  report_gates(env);
  wire.report("wire");
  // The first sample at or after the start comes at most 3 ns later, and
  // o_mm_hold may follow in the second cycle after that sample.
  verdict.expect(fall && fall <= change + 999 + TOLERANCE_NS + 5,
                 fall ? format("o_mm_hold fell %llu ns after the change, the release entry starts at 999 ns",
                               (unsigned long long)(fall - change))
                      : "o_mm_hold never fell within 25 us of a list whose cut release entry holds no sample");
  verdict.expect(left && left <= std::max<uint64_t>(change + 999, wire.queued_at[id]) + RELEASE_NS,
                 left ? format("the class 0 frame left %llu ns after the change", (unsigned long long)(left - change))
                      : "the preemptable class 0 frame did not leave within 25 us");
  verdict.schedule(env);
  verdict.done();
}

// ----------------------------------------------------------------------------
// gate_jump
// ----------------------------------------------------------------------------
namespace {

// What one port showed after a step
struct StepTrace {
  uint64_t step_cycle    = 0;
  uint64_t settled_cycle = 0;
  uint64_t unsafe_cycles = 0;
  uint64_t open_cycles   = 0;
  bool     active        = false;
};

}  // namespace

// Lists of 40 entries of 16 to 40 ns on a 10 Gb/s and a 1 Gb/s port, the
// second with hold and release entries, and forward steps of 100 to 950 ns,
// far above TIME_STEP_THRESH at its reset value. Every step restarts both
// lists and counts in STEP_COUNT.
void test_gate_jump(Env& env) {
  begin(env);
  ScheduleVerdict         verdict;
  const std::vector<int>  ports = {0, 2};
  const int               steps = 12;
  const uint64_t          watch_cycles = GateChecker::RESTART_LIMIT + 50;

  std::vector<uint64_t> changes;
  for (int p : ports) {
    ScheduleList list = random_entries(env.rng, 40, 16, 40, p == 2 ? 5 : 0);
    list.base         = future_base(env, 4000);
    program(env, p, list);
    changes.push_back(request_change(env, p));
  }
  for (size_t i = 0; i < ports.size(); i++) finish_change(env, ports[i], changes[i]);
  env.run(2000);

  // Follows each port from the step: cycles that show a class open which
  // the schedule closed at both allowed lags, cycles that show anything
  // but closed gates before the port follows the schedule again, and the
  // first cycle from which it does.
  std::array<StepTrace, NUM_PORTS> trace{};
  env.on_cycle_hook = [&] {
    uint64_t cycle = env.cycle;
    for (int p : ports) {
      StepTrace& item = trace[p];
      if (!item.active || cycle < item.step_cycle + 1) continue;
      uint8_t shown  = port_gates(env, p);
      uint8_t first  = env.model.sched.segment(p, env.gate_checker.time_at(cycle - 1)).gates;
      uint8_t second = env.model.sched.segment(p, env.gate_checker.time_at(cycle - 2)).gates;
      bool    match  = shown == first || (cycle >= item.step_cycle + 2 && shown == second);
      if (match) {
        if (!item.settled_cycle) item.settled_cycle = cycle;
      } else {
        item.settled_cycle = 0;
        if (shown & ~(first | second)) item.unsafe_cycles++;
        if (shown && cycle >= item.step_cycle + 2) item.open_cycles++;
      }
      if (cycle > item.step_cycle + watch_cycles) item.active = false;
    }
  };

  uint64_t    settle_max      = 0;
  uint64_t    unsafe_total    = 0;
  uint64_t    open_total      = 0;
  int         unsafe_steps    = 0;
  int         late_steps      = 0;
  int         restarting_read = 0;
  int         restarting_miss = 0;
  std::string first_bad;
  std::string first_miss;
  for (int j = 0; j < steps; j++) {
    int64_t advance = 100 + j * 850 / (steps - 1) + static_cast<int64_t>(env.rng() % 8);
    advance         = std::min<int64_t>(advance, 950);
    env.run(200 + env.rng() % 500);
    env.move_time(advance);
    for (int p : ports) trace[p] = StepTrace{env.cycle, 0, 0, 0, true};
    env.run(3);

    // LIST_STATUS must show the restart while the port still keeps its gates closed.
    for (int p : ports) {
      uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(p));
      if (status & RBT_SCH_STATUS_RESTARTING) {
        restarting_read++;
      } else if (!trace[p].settled_cycle && restarting_miss++ == 0) {
        first_miss = format("port %d: LIST_STATUS 0x%08x %llu cycles after a step of %lld ns, before the port "
                            "followed its schedule again",
                            p, status, (unsigned long long)(env.cycle - trace[p].step_cycle), (long long)advance);
      }
    }
    env.run_until([&] { return !trace[0].active && !trace[2].active; }, 4 * watch_cycles, "the end of the watch");

    for (int p : ports) {
      const StepTrace& item   = trace[p];
      uint64_t         settle = item.settled_cycle ? item.settled_cycle - item.step_cycle : ~0ull;
      settle_max              = std::max(settle_max, settle);
      unsafe_total += item.unsafe_cycles;
      open_total += item.open_cycles;
      if (item.unsafe_cycles) unsafe_steps++;
      if (settle > GateChecker::RESTART_LIMIT + 2) late_steps++;
      if ((item.unsafe_cycles || item.open_cycles || settle > GateChecker::RESTART_LIMIT + 2) && first_bad.empty())
        first_bad = format("port %d, step of %lld ns: schedule followed again %lld cycles after the step, %llu "
                           "cycles with a class open that the schedule closed, %llu cycles open during the restart",
                           p, (long long)advance, item.settled_cycle ? (long long)settle : -1ll,
                           (unsigned long long)item.unsafe_cycles, (unsigned long long)item.open_cycles);
    }
  }
  env.on_cycle_hook = nullptr;
  uint32_t step_count = env.read_ok(RBT_SCH_STEP_COUNT);

  open_all(env, ports, 4000);
  env.finish();
  report_gates(env);
  env.figure("steps", steps, "steps");
  env.figure("steps_seen_by_model", static_cast<double>(env.model.sched.steps()), "steps");
  env.figure("restarts_seen", static_cast<double>(env.gate_checker.restarts), "ports");
  env.figure("restart_cycles_max", static_cast<double>(env.gate_checker.restart_max), "cycles");
  env.figure("schedule_followed_after_step_max", static_cast<double>(settle_max), "cycles");
  env.figure("cycles_open_where_schedule_closed", static_cast<double>(unsafe_total), "cycles");
  env.figure("steps_with_open_where_closed", unsafe_steps, "port steps");
  env.figure("cycles_open_during_restart", static_cast<double>(open_total), "cycles");
  env.figure("list_status_restarting_reads", restarting_read, "reads");
  env.figure("list_status_restarting_missed", restarting_miss, "reads");
  env.figure("step_count", step_count, "steps");
  verdict.expect(env.model.sched.steps() == static_cast<uint64_t>(steps),
                 format("testbench: the model declared %llu steps, %d were made",
                        (unsigned long long)env.model.sched.steps(), steps));
  verdict.expect(first_bad.empty(), format("%d port steps showed a class open that the schedule closed, %d took "
                                           "more than %llu cycles, first: %s",
                                           unsafe_steps, late_steps, (unsigned long long)GateChecker::RESTART_LIMIT,
                                           first_bad.c_str()));
  verdict.expect(restarting_miss == 0, format("%d LIST_STATUS reads without bit 1 (restarting) during a restart, "
                                              "first: %s",
                                              restarting_miss, first_miss.c_str()));
  verdict.expect(step_count == static_cast<uint32_t>(steps),
                 format("STEP_COUNT reads %u after %d steps above TIME_STEP_THRESH, expected %d", step_count, steps,
                        steps));
  verdict.schedule(env);
  verdict.done();
}

}  // namespace tb
