// ============================================================================
// test_gate_step.cpp : time steps and guard band near a list change
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "Vrbt_top.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_gate_lists.h"

namespace tb {

void test_gate_step_change(Env& env);
void test_guard_change_lead(Env& env);

using namespace gate_lists;

namespace {

constexpr uint64_t NEVER = ~0ull;


uint8_t port_gates(Env& env, int port) { return static_cast<uint8_t>(env.top->o_gate_state >> (8 * port)); }
int     port_hold(Env& env, int port) { return (env.top->o_mm_hold >> port) & 1; }

long long relative(uint64_t time_ns, uint64_t origin) {
  return static_cast<long long>(time_ns) - static_cast<long long>(origin);
}

// ----------------------------------------------------------------------------
// Step cases
// ----------------------------------------------------------------------------
enum StepKind { BACKWARD, SHORT_OF_CHANGE, PAST_CHANGE };
enum Placement { ON_START, CUT, EXTEND };

const char* const KIND_NAMES[]      = {"backward", "short_of_change", "past_change"};
const char* const PLACEMENT_NAMES[] = {"on_start", "cut", "extend"};

// The lead is the change time less the last sample before the step, and the
// step is the advance of the first sample after it.
struct StepCase {
  StepKind  kind;
  int64_t   step;
  uint64_t  lead;
  Placement placement;
};

// Part a steps back, part b forward.
const std::vector<StepCase> STEP_CASES[] = {
    {
        {BACKWARD, -100, 60, CUT},
        {BACKWARD, -100, 1, EXTEND},
        {BACKWARD, -137, 48, ON_START},
        {BACKWARD, -250, 47, CUT},
        {BACKWARD, -400, 30, EXTEND},
        {BACKWARD, -700, 2, CUT},
        {BACKWARD, -1000, 49, EXTEND},
        {BACKWARD, -1500, 12, ON_START},
        {BACKWARD, -2200, 5, CUT},
        {BACKWARD, -3000, 55, CUT},
        {BACKWARD, -4100, 20, EXTEND},
        {BACKWARD, -5000, 40, CUT},
    },
    {
        {SHORT_OF_CHANGE, 17, 60, CUT},
        {SHORT_OF_CHANGE, 17, 18, EXTEND},
        {SHORT_OF_CHANGE, 30, 48, ON_START},
        {SHORT_OF_CHANGE, 46, 47, CUT},
        {SHORT_OF_CHANGE, 59, 60, EXTEND},
        {SHORT_OF_CHANGE, 25, 36, CUT},
        {PAST_CHANGE, 17, 0, CUT},
        {PAST_CHANGE, 17, 17, CUT},
        {PAST_CHANGE, 17, 1, EXTEND},
        {PAST_CHANGE, 48, 47, ON_START},
        {PAST_CHANGE, 61, 60, CUT},
        {PAST_CHANGE, 500, 30, EXTEND},
        {PAST_CHANGE, 2000, 50, CUT},
    },
};
constexpr int STEP_PARTS = 2;

constexpr int      LISTED_PORT     = 0;
const int          FRESH_PORTS[]   = {1, 2, 3, 4, 5, 6, 7};
constexpr uint64_t SETUP_NS        = 2500;
constexpr uint64_t BASE_CLEARANCE  = 200;
constexpr uint64_t PLAN_CYCLES     = 8000;
constexpr uint64_t AFTER_CHANGE_NS = 300;
constexpr uint64_t SETTLE_CYCLES   = 300;
constexpr uint64_t CASE_LIMIT      = 20000;
constexpr uint64_t NEAR_NS         = 100;
constexpr uint64_t WRONG_LOGGED    = 40;
constexpr uint64_t FIND_CYCLES     = 250;

// Four to seven entries of 60 to 200 ns, never closed all at once, each
// unlike the entry of the same index in the list before it
ScheduleList step_list(std::mt19937_64& rng, const ScheduleList& before) {
  ScheduleList list;
  size_t       count = 4 + rng() % 4;
  if (count == before.entries.size()) count = count == 7 ? 4 : count + 1;
  uint8_t previous = 0;
  for (size_t i = 0; i < count; i++) {
    bool     paired   = i < before.entries.size();
    uint8_t  gates    = 0;
    uint32_t interval = 0;
    while (!gates || gates == previous || (paired && gates == before.entries[i].gates))
      gates = static_cast<uint8_t>(rng());
    while (!interval || (paired && interval == before.entries[i].interval))
      interval = 60 + static_cast<uint32_t>(rng() % 141);
    list.entries.push_back(entry(gates, interval, static_cast<int>(rng() % 3)));
    previous = gates;
  }

  uint32_t total = list_length(list);
  switch (rng() % 3) {
    case 0:  list.cycle = total; break;
    case 1:  list.cycle = total - list.entries.back().interval / 2; break;
    default: list.cycle = total + 50 + static_cast<uint32_t>(rng() % 100); break;
  }
  if (list.cycle == before.cycle) list.cycle++;
  list.ext = list.cycle / 2;
  return list;
}

// ----------------------------------------------------------------------------
// Register polls
// ----------------------------------------------------------------------------
enum Reg { LIST_STATUS, OPER_CYCLE, OPER_LEN, OPER_BASE_LO, ENTRY_GATES, ENTRY_INTERVAL, IRQ_STATUS, STEP_COUNT, REGS };

const char* const REG_NAMES[] = {"LIST_STATUS", "OPER_CYCLE",  "OPER_LEN",   "OPER_BASE_LO",
                                 "OPER_ENTRY",  "OPER_ENTRY+4", "IRQ_STATUS", "STEP_COUNT"};

struct Read {
  Reg      reg     = LIST_STATUS;
  int      port    = 0;
  size_t   index   = 0;
  uint64_t issued  = 0;
  uint64_t seen    = 0;
  uint64_t time_ns = 0;
  uint32_t value   = 0;
};

// A read shows the state before an event when its data was taken before the
// sample of the event could reach it, and the state after it when its
// address came two cycles after that sample, as an output would.
enum Phase { BEFORE, AFTER, EITHER };

Phase phase_of(const Read& read, uint64_t event) {
  if (event == NEVER || read.seen <= event) return BEFORE;
  if (read.issued >= event + 2) return AFTER;
  return EITHER;
}

uint32_t list_word(Reg reg, const ScheduleList& list, size_t index) {
  switch (reg) {
    case OPER_CYCLE:   return list.cycle;
    case OPER_LEN:     return static_cast<uint32_t>(list.entries.size());
    case OPER_BASE_LO: return static_cast<uint32_t>(list.base);
    default: break;
  }
  if (index >= list.entries.size()) return 0;
  const ScheduleEntry& item = list.entries[index];
  return reg == ENTRY_GATES ? RBT_SCH_ENTRY_CTRL(item.gates, item.op) : item.interval;
}

uint32_t address_of(Reg reg, int port, size_t index) {
  switch (reg) {
    case LIST_STATUS:    return RBT_SCH_LIST_STATUS(port);
    case OPER_CYCLE:     return RBT_SCH_OPER_CYCLE(port);
    case OPER_LEN:       return RBT_SCH_OPER_LEN(port);
    case OPER_BASE_LO:   return RBT_SCH_OPER_BASE_LO(port);
    case ENTRY_GATES:    return RBT_SCH_OPER_ENTRY(port, index);
    case ENTRY_INTERVAL: return RBT_SCH_OPER_ENTRY(port, index) + 4;
    case IRQ_STATUS:     return RBT_IRQ_STATUS;
    default:             return RBT_SCH_STEP_COUNT;
  }
}

// ----------------------------------------------------------------------------
// One step near a change
// ----------------------------------------------------------------------------
struct PortTrace {
  int          port            = 0;
  bool         fresh           = false;
  uint8_t      admin_gates     = 0xFF;
  ScheduleList before;
  ScheduleList after;
  uint64_t     swaps_seen      = 0;
  uint64_t     swap_cycle      = NEVER;
  uint64_t     shown_cycle     = NEVER;
  bool         restarted       = false;
  uint64_t     open_cycle      = NEVER;
  int          hold_before     = -1;
  uint8_t      gates_before    = 0xFF;
  uint8_t      expected_now    = 0xFF;
  uint8_t      expected_before = 0xFF;
  uint64_t     admin_cycles    = 0;
  uint64_t     change_bound    = NEVER;
  uint64_t     old_issued      = NEVER;
  uint64_t     new_seen        = NEVER;
};

struct Tally {
  std::array<uint64_t, REGS> reads{};
  std::array<uint64_t, REGS> judged{};
  std::array<uint64_t, REGS> wrong{};
  uint64_t                   near_reads   = 0;
  uint64_t                   straddled    = 0;
  uint64_t                   watch_errors = 0;
  uint64_t                   admin_cycles = 0;
  uint64_t                   restarts     = 0;
  uint64_t                   restart_max  = 0;
  uint64_t                   cases        = 0;
  uint64_t                   logged       = 0;
  uint64_t                   late_max     = 0;
  uint64_t                   met_changes  = 0;
  uint64_t                   window_reads = 0;
  uint64_t                   delay_max    = 0;
  uint64_t                   old_max      = 0;
  std::string                first_wrong;
  std::string                first_watch;
};

struct StepRun {
  Env&                     env;
  const StepCase&          item;
  int                      number;
  Tally&                   tally;
  uint64_t                 origin_cycle = 0;
  uint64_t                 origin_ns    = 0;
  uint64_t                 change       = 0;
  uint64_t                 step_cycle   = NEVER;
  uint64_t                 steps_before = 0;
  std::array<PortTrace, 2> ports;
  std::vector<Read>        reads;

  StepRun(Env& environment, const StepCase& chosen, int index, Tally& counts)
      : env(environment), item(chosen), number(index), tally(counts) {}

  std::string name() const {
    return format("case %d (%s step of %lld ns, %llu ns before the change time, %s)", number, KIND_NAMES[item.kind],
                  (long long)item.step, (unsigned long long)item.lead, PLACEMENT_NAMES[item.placement]);
  }

  void watch_error(const std::string& text) {
    if (tally.watch_errors++ == 0) tally.first_watch = name() + ": " + text;
  }

  bool stepped() const { return step_cycle != NEVER; }

  // Outputs seen at the start of a cycle are those of the cycle, and the
  // model has taken the sample of the cycle before.
  void on_cycle() {
    uint64_t          cycle = env.cycle;
    const SchedModel& model = env.model.sched;
    if (!stepped() && cycle == origin_cycle + 1) {
      if (env.time.last_sample() != origin_ns)
        watch_error(format("testbench: the sample before the step is %llu ns, planned %llu ns",
                           (unsigned long long)env.time.last_sample(), (unsigned long long)origin_ns));
      env.time.move(item.step);
      step_cycle = cycle;
    }

    for (PortTrace& trace : ports) {
      int p = trace.port;
      if (model.swap_count(p) != trace.swaps_seen) {
        trace.swaps_seen = model.swap_count(p);
        if (trace.swap_cycle == NEVER) trace.swap_cycle = cycle - 1;
      }
      trace.expected_before = trace.expected_now;
      trace.expected_now    = model.expect(p).gates;
      if (!stepped()) continue;

      uint8_t gates = port_gates(env, p);
      int     hold  = port_hold(env, p);
      if (cycle == step_cycle) {
        trace.hold_before  = model.expect(p).hold;
        trace.gates_before = model.expect(p).gates;
        continue;
      }
      if (cycle == step_cycle + 1) trace.restarted = model.expect(p).restarting;

      // closed from the second cycle after the step until the restart ends
      if (trace.restarted && trace.open_cycle == NEVER) {
        if (cycle >= step_cycle + 2 && gates) {
          trace.open_cycle = cycle;
          if (gates != trace.expected_now && gates != trace.expected_before)
            watch_error(format("port %d ended its restart %llu cycles after the step showing 0x%02x%s, the schedule "
                               "gives 0x%02x",
                               p, (unsigned long long)(cycle - step_cycle), gates,
                               trace.fresh && gates == trace.admin_gates ? " (its admin gate states)" : "",
                               trace.expected_now));
          continue;
        }
        if (gates && gates != trace.gates_before)
          watch_error(format("port %d showed 0x%02x in the cycle after the step, expected closed or 0x%02x", p,
                             gates, trace.gates_before));
        if (cycle >= step_cycle + 2 && trace.hold_before >= 0 && hold != trace.hold_before)
          watch_error(format("port %d: o_mm_hold %d %llu cycles into the restart, it held %d at the step", p, hold,
                             (unsigned long long)(cycle - step_cycle), trace.hold_before));
        continue;
      }

      if (trace.fresh && !trace.restarted && trace.swap_cycle != NEVER && trace.shown_cycle == NEVER &&
          gates != trace.admin_gates && (gates == trace.expected_now || gates == trace.expected_before))
        trace.shown_cycle = cycle;

      // a port without a list keeps its admin gate states until the change
      if (trace.fresh && !trace.restarted && trace.swap_cycle == NEVER) {
        trace.admin_cycles++;
        if (gates != trace.admin_gates)
          watch_error(format("port %d, no list yet, showed 0x%02x at %llu ns after the step, its admin gate states "
                             "are 0x%02x until the change time %llu ns",
                             p, gates, (unsigned long long)env.gate_checker.time_at(cycle - 1), trace.admin_gates,
                             (unsigned long long)change));
      }
    }
  }

  // Sample before the step and change time from the time to come, with the
  // change time placed as the case asks against the running list
  void plan() {
    const ScheduleList& running  = env.model.sched.oper(LISTED_PORT);
    uint64_t            earliest = env.time.ns() + SETUP_NS;
    if (item.step < 0) earliest = std::max(earliest, running.base + static_cast<uint64_t>(-item.step) + BASE_CLEARANCE);

    std::vector<std::pair<uint64_t, uint64_t>> found;
    uint64_t                                   window = NEVER;
    for (uint64_t ahead = 1; ahead < PLAN_CYCLES; ahead++) {
      uint64_t sample = (env.time.units() + ahead * UNITS_PER_CYCLE) / 3000;
      if (sample < earliest) continue;
      uint64_t target = sample + item.lead;
      if (window != NEVER && target > window) break;
      uint64_t offset = (target - running.base) % running.cycle;
      bool     fits   = item.placement == ON_START ? offset == 0
                        : item.placement == CUT  ? offset >= running.ext
                                                 : offset > 0 && offset < running.ext;
      if (!fits) continue;
      if (window == NEVER) window = target + 2 * running.cycle;
      found.push_back({env.cycle + ahead, sample});
    }
    check(!found.empty(), format("testbench: no sample for %s", name().c_str()));
    auto pick    = found[env.rng() % found.size()];
    origin_cycle = pick.first;
    origin_ns    = pick.second;
    change       = origin_ns + item.lead;
  }

  Reg pick_read(int& port, size_t& index) {
    int choice = static_cast<int>(env.rng() % 14);
    if (choice == 12) return IRQ_STATUS;
    if (choice == 13) return STEP_COUNT;
    const PortTrace& trace = ports[choice / 6];
    port                   = trace.port;
    size_t entries         = trace.after.entries.size();
    if (!trace.fresh) entries = std::min(entries, trace.before.entries.size());
    index = env.rng() % entries;
    return static_cast<Reg>(choice % 6);
  }

  void poll() {
    Read read;
    read.reg     = pick_read(read.port, read.index);
    read.issued  = env.cycle;
    read.time_ns = env.time.ns();
    read.value   = env.read_ok(address_of(read.reg, read.port, read.index));
    read.seen    = env.cycle - 1;
    reads.push_back(read);
  }

  bool settled() const {
    if (!stepped()) return false;
    uint64_t last = step_cycle + FIND_CYCLES;
    for (const PortTrace& trace : ports) {
      if (trace.swap_cycle == NEVER) return false;
      if (trace.restarted && trace.open_cycle == NEVER) return false;
      last = std::max(last, trace.swap_cycle);
      if (trace.restarted) last = std::max(last, trace.open_cycle);
    }
    return env.time.ns() >= change + AFTER_CHANGE_NS && env.cycle >= last + SETTLE_CYCLES;
  }

  // The first wrong reads are logged as they are judged.
  void record(const Read& read, const std::string& detail) {
    std::string text = format("%s: port %d %s", name().c_str(), read.port, REG_NAMES[read.reg]);
    if (read.reg == ENTRY_GATES || read.reg == ENTRY_INTERVAL) text += format("[%zu]", read.index);
    text += " " + detail;
    if (tally.first_wrong.empty()) tally.first_wrong = text;
    if (tally.logged++ < WRONG_LOGGED) std::printf("wrong read: %s\n", text.c_str());
    tally.wrong[read.reg]++;
  }

  void wrong(const Read& read, uint32_t expected, uint32_t mask, uint64_t event, const char* what) {
    if (event != NEVER && read.seen > event) tally.late_max = std::max(tally.late_max, read.seen - event);
    std::string when = event == NEVER ? format("before the %s", what)
                                      : format("address %lld and data %lld cycles after the sample of the %s",
                                               relative(read.issued, event), relative(read.seen, event), what);
    record(read, format("read 0x%08x (bits 0x%08x), expected 0x%08x, %s", read.value, mask, expected & mask,
                        when.c_str()));
  }

  // A change that the restart of a running list meets is made with a sample
  // between the first one at or after X and 250 cycles after the step, once
  // the restart has found its entry in the old list.
  void place_change(PortTrace& trace) const {
    if (trace.fresh || !trace.restarted || trace.swap_cycle == NEVER || trace.swap_cycle <= step_cycle) return;
    if (trace.open_cycle != NEVER && trace.open_cycle <= trace.swap_cycle) return;
    trace.change_bound = std::max(trace.swap_cycle, step_cycle + FIND_CYCLES);
  }

  // Reads of such a port in the window may show either list, but once one
  // has shown the new list no later read may show the old one.
  void follow(const Read& read, PortTrace& trace, uint32_t value, uint32_t old_value, uint32_t new_value,
              uint32_t mask) {
    std::string when = format("address %lld and data %lld cycles after the first sample at or after X, change due "
                              "by %lld",
                              relative(read.issued, trace.swap_cycle), relative(read.seen, trace.swap_cycle),
                              relative(trace.change_bound, trace.swap_cycle));
    if (value != old_value && value != new_value) {
      record(read, format("read 0x%08x (bits 0x%08x), neither the old list 0x%08x nor the new 0x%08x, %s", read.value,
                          mask, old_value, new_value, when.c_str()));
      return;
    }
    if (value == new_value) {
      if (trace.new_seen == NEVER) trace.new_seen = read.seen;
      return;
    }
    trace.old_issued = read.issued;
    if (trace.new_seen != NEVER)
      record(read, format("read 0x%08x (bits 0x%08x), the old list, after a read with data %lld cycles after the "
                          "first sample at or after X showed the new list 0x%08x, %s",
                          read.value, mask, relative(trace.new_seen, trace.swap_cycle), new_value, when.c_str()));
  }

  void judge(const Read& read) {
    tally.reads[read.reg]++;
    PortTrace&       trace = read.reg >= IRQ_STATUS ? ports[0] : ports[read.port == ports[0].port ? 0 : 1];
    uint64_t         swap  = std::min(ports[0].swap_cycle, ports[1].swap_cycle);
    if (read.reg < IRQ_STATUS) swap = trace.swap_cycle;

    if (read.reg == STEP_COUNT) {
      Phase phase = phase_of(read, step_cycle);
      if (phase == EITHER) return;
      tally.judged[read.reg]++;
      uint32_t expected = static_cast<uint32_t>(steps_before + (phase == AFTER));
      if (read.value != expected) wrong(read, expected, ~0u, step_cycle, "step");
      return;
    }

    Phase phase = phase_of(read, swap);
    if (read.reg == IRQ_STATUS) {
      if (phase == EITHER) return;
      tally.judged[read.reg]++;
      uint32_t expected = phase == AFTER ? RBT_IRQ_SWAP : 0;
      if ((read.value & RBT_IRQ_SWAP) != expected) wrong(read, expected, RBT_IRQ_SWAP, swap, "change");
      return;
    }

    // change window of a port whose restart met its change
    bool met = trace.change_bound != NEVER;
    if (met && phase != BEFORE) phase = read.issued >= trace.change_bound + 2 ? AFTER : EITHER;
    if (met) {
      if (phase == EITHER) tally.window_reads++;
      if (phase == AFTER) swap = trace.change_bound;
    }
    const char* event = met && phase == AFTER ? "latest change (X, or 250 cycles after the step)" : "change";

    if (read.reg == LIST_STATUS) {
      const uint32_t change_bits = RBT_SCH_STATUS_PENDING | RBT_SCH_STATUS_CHANGE_VALID;
      uint32_t       bits        = read.value & change_bits;
      bool           judged      = phase != EITHER || met;
      if (phase != EITHER && bits != (phase == BEFORE ? change_bits : 0))
        wrong(read, phase == BEFORE ? change_bits : 0, change_bits, swap, event);
      else if (met)
        follow(read, trace, bits, change_bits, 0, change_bits);

      // The restart flag may trail the gates by two cycles on either side.
      bool set   = trace.restarted && read.issued >= step_cycle + 2 &&
                 (trace.open_cycle == NEVER || read.seen + 2 <= trace.open_cycle);
      bool clear = !trace.restarted || read.seen <= step_cycle ||
                   (trace.open_cycle != NEVER && read.issued >= trace.open_cycle + 2);
      if (set || clear) {
        judged = true;
        if (((read.value & RBT_SCH_STATUS_RESTARTING) != 0) != set)
          wrong(read, set ? RBT_SCH_STATUS_RESTARTING : 0, RBT_SCH_STATUS_RESTARTING, stepped() ? step_cycle : NEVER,
                "step");
      }
      if (judged) tally.judged[read.reg]++;
      return;
    }

    if (phase == EITHER && !met) {
      tally.straddled++;
      return;
    }
    tally.judged[read.reg]++;
    if (phase == BEFORE && read.time_ns + NEAR_NS >= change && read.time_ns < change) tally.near_reads++;
    uint32_t old_value = list_word(read.reg, trace.before, read.index);
    uint32_t new_value = list_word(read.reg, trace.after, read.index);
    uint32_t expected  = phase == BEFORE ? old_value : new_value;
    if (phase != EITHER && read.value != expected)
      wrong(read, expected, ~0u, swap, event);
    else if (met)
      follow(read, trace, read.value, old_value, new_value, ~0u);
  }

  void run(int fresh_port) {
    const SchedModel& model = env.model.sched;
    PortTrace&        listed = ports[0];
    PortTrace&        fresh  = ports[1];
    listed.port   = LISTED_PORT;
    listed.before = model.oper(LISTED_PORT);
    listed.after  = step_list(env.rng, listed.before);
    fresh.port    = fresh_port;
    fresh.fresh   = true;
    fresh.after   = step_list(env.rng, fresh.before);
    while (!fresh.admin_gates || fresh.admin_gates == 0xFF) fresh.admin_gates = static_cast<uint8_t>(env.rng());

    // entries first, then the base that the plan gives
    for (PortTrace& trace : ports) program(env, trace.port, trace.after);
    plan();
    for (PortTrace& trace : ports) {
      trace.after.base = change;
      env.write_ok(RBT_SCH_ADMIN_BASE_LO(trace.port), static_cast<uint32_t>(change));
      env.write_ok(RBT_SCH_ADMIN_BASE_HI(trace.port), static_cast<uint32_t>(change >> 32));
      uint64_t granted = request_change(env, trace.port, trace.fresh ? trace.admin_gates : 0xFF);
      check(granted == change, format("port %d: change time %llu ns, the base %llu ns lies far enough ahead (List "
                                      "Change)",
                                      trace.port, (unsigned long long)granted, (unsigned long long)change));
    }
    env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_SWAP);
    check(env.time.ns() + 100 < origin_ns, format("testbench: %s set up %lld ns before its step", name().c_str(),
                                                  relative(origin_ns, env.time.ns())));
    for (PortTrace& trace : ports) trace.swaps_seen = model.swap_count(trace.port);
    steps_before = model.steps();

    env.on_cycle_hook = [this] { on_cycle(); };
    while (!settled()) {
      if (stepped() && env.cycle - step_cycle > CASE_LIMIT) {
        watch_error(format("no change or no end of the restart within %llu cycles of the step",
                           (unsigned long long)CASE_LIMIT));
        break;
      }
      poll();
    }
    env.on_cycle_hook = nullptr;

    for (PortTrace& trace : ports) place_change(trace);
    for (const Read& read : reads) judge(read);
    uint32_t count = env.read_ok(RBT_SCH_STEP_COUNT);
    if (count != steps_before + 1) {
      tally.wrong[STEP_COUNT]++;
      if (tally.first_wrong.empty())
        tally.first_wrong = format("%s: STEP_COUNT reads %u after the case, expected %llu", name().c_str(), count,
                                   (unsigned long long)(steps_before + 1));
    }

    // summary line of the case
    tally.cases++;
    std::string line = format("%-58s change %llu ns", name().c_str(), (unsigned long long)change);
    for (const PortTrace& trace : ports) {
      tally.admin_cycles += trace.admin_cycles;
      line += format(", port %d %s", trace.port, trace.fresh ? "fresh" : "listed");
      if (trace.swap_cycle != NEVER) line += format(" swap %+lld", relative(trace.swap_cycle, step_cycle));
      if (trace.change_bound != NEVER) {
        uint64_t low = std::max(trace.swap_cycle, trace.old_issued == NEVER ? 0 : trace.old_issued);
        tally.met_changes++;
        tally.old_max = std::max(tally.old_max, low - trace.swap_cycle);
        line += format(" changed %+lld", relative(low, step_cycle));
        if (trace.new_seen != NEVER) {
          tally.delay_max = std::max(tally.delay_max, trace.new_seen - trace.swap_cycle);
          line += format("..%+lld", relative(trace.new_seen, step_cycle));
        }
      }
      if (trace.shown_cycle != NEVER) line += format(" shown %+lld", relative(trace.shown_cycle, step_cycle));
      if (trace.restarted && trace.open_cycle != NEVER) {
        tally.restarts++;
        tally.restart_max = std::max(tally.restart_max, trace.open_cycle - step_cycle);
        line += format(" open %+lld", relative(trace.open_cycle, step_cycle));
      }
    }
    std::printf("%s, %zu reads\n", line.c_str(), reads.size());

    // The new list of the fresh port is left running with its gates off, so
    // that a later step back cannot restart it before its base.
    env.write_ok(RBT_SCH_PORT_CTRL(fresh.port), RBT_SCH_ADMIN_GATES(fresh.admin_gates));
  }
};


}  // namespace

// ----------------------------------------------------------------------------
// gate_step_change_a, _b
// ----------------------------------------------------------------------------
// Port 0 runs a list and each case gives it a new one, while a port that runs
// no list yet waits for its first list at the same change time. The time
// steps once, from a sample up to 60 ns before that change time.
void test_gate_step_change(Env& env) {
  int part = part_of(env, STEP_PARTS);
  env.rng.seed(env.options.seed * 1000003ull + 7919ull * static_cast<uint64_t>(part + 1));
  Verdict verdict;
  Tally   tally;

  const std::vector<StepCase>& cases      = STEP_CASES[part];
  size_t                       fresh      = std::size(FRESH_PORTS);
  uint64_t                     mismatches = 0;
  std::string                  first_mismatch;
  env.gate_checker.count_mismatches = true;
  for (size_t i = 0; i < cases.size(); i++) {
    // A reset gives fresh ports again. It also clears the schedule checker,
    // so its count is kept here.
    if (fresh == std::size(FRESH_PORTS)) {
      if (first_mismatch.empty()) first_mismatch = env.gate_checker.first_mismatch;
      mismatches += env.gate_checker.mismatches;
      start(env);
      ScheduleList first = step_list(env.rng, ScheduleList{});
      first.base         = future_base(env, 3000);
      program(env, LISTED_PORT, first);
      finish_change(env, LISTED_PORT, request_change(env, LISTED_PORT));
      fresh = 0;
    }
    StepRun run(env, cases[i], static_cast<int>(i), tally);
    run.run(FRESH_PORTS[fresh++]);
  }
  env.finish();
  if (first_mismatch.empty()) first_mismatch = env.gate_checker.first_mismatch;
  mismatches += env.gate_checker.mismatches;
  report_gates(env);
  env.figure("cases", static_cast<double>(tally.cases), "cases");
  env.figure("restarts_ended", static_cast<double>(tally.restarts), "ports");
  env.figure("restart_to_open_max", static_cast<double>(tally.restart_max), "cycles");
  env.figure("admin_state_cycles_after_step", static_cast<double>(tally.admin_cycles), "cycles");
  env.figure("oper_reads_in_last_100_ns", static_cast<double>(tally.near_reads), "reads");
  env.figure("oper_reads_across_change", static_cast<double>(tally.straddled), "reads");
  env.figure("wrong_read_after_event_max", static_cast<double>(tally.late_max), "cycles");
  env.figure("changes_met_by_restart", static_cast<double>(tally.met_changes), "changes");
  env.figure("reads_in_change_window", static_cast<double>(tally.window_reads), "reads");
  env.figure("old_list_read_after_x_max", static_cast<double>(tally.old_max), "cycles");
  env.figure("change_after_x_max", static_cast<double>(tally.delay_max), "cycles");
  uint64_t wrong_total = 0;
  for (int reg = 0; reg < REGS; reg++) {
    std::string name = REG_NAMES[reg];
    std::replace(name.begin(), name.end(), '+', '_');
    env.figure(format("reads_%s", name.c_str()), static_cast<double>(tally.reads[reg]), "reads");
    env.figure(format("judged_%s", name.c_str()), static_cast<double>(tally.judged[reg]), "reads");
    env.figure(format("wrong_%s", name.c_str()), static_cast<double>(tally.wrong[reg]), "reads");
    wrong_total += tally.wrong[reg];
    verdict.expect(tally.judged[reg] > 0, format("testbench: no %s read was judged", REG_NAMES[reg]));
  }
  env.figure("output_watch_errors", static_cast<double>(tally.watch_errors), "cycles");
  env.figure("schedule_mismatch_cycles", static_cast<double>(mismatches), "cycles");

  verdict.expect(tally.cases == cases.size(), "testbench: not every case ran");
  verdict.expect(tally.met_changes > 0, "testbench: no change came while a restart was still finding its entry");
  verdict.expect(tally.near_reads >= cases.size(),
                 format("testbench: %llu OPER reads within %llu ns before a change time over %zu cases",
                        (unsigned long long)tally.near_reads, (unsigned long long)NEAR_NS, cases.size()));
  verdict.expect(wrong_total == 0, format("%llu register reads against List Change and Time Steps, first: %s",
                                          (unsigned long long)wrong_total, tally.first_wrong.c_str()));
  verdict.expect(tally.watch_errors == 0, format("%llu cycles of gates or hold against Time Steps, first: %s",
                                                 (unsigned long long)tally.watch_errors, tally.first_watch.c_str()));
  verdict.expect(mismatches == 0, format("%llu cycles against the schedule, first: %s",
                                         (unsigned long long)mismatches, first_mismatch.c_str()));
  verdict.done();
}

// ----------------------------------------------------------------------------
// guard_change_lead
// ----------------------------------------------------------------------------
namespace {

constexpr int      GUARD_INGRESS   = 0;
constexpr int      GUARD_EGRESS    = 2;
constexpr int      GUARD_CLASS     = 7;
constexpr size_t   GUARD_BYTES     = 1500;
constexpr size_t   GUARD_BACKLOG   = 2;
constexpr uint64_t GUARD_RECENT_NS = 2000;
constexpr uint32_t GUARD_CLOSED_NS = 20000;
constexpr uint64_t GUARD_IDLE_NS   = 200;
constexpr uint64_t GUARD_ENQUEUE   = 1000;
constexpr uint64_t GUARD_LIMIT     = 200000;

// Planned room between the end of the last frame that fits and the change
// time. A negative value leaves the frame that follows short of fitting.
const int64_t GUARD_ROOM_NS[] = {-10, -48, 400};

struct GuardFrame {
  uint64_t queued = NEVER;
  uint64_t start  = NEVER;
  uint64_t end    = NEVER;
  uint64_t close  = NEVER;
  size_t   bytes  = 0;
};

// Class 7 frames from port 0 to port 2, two always waiting or entering
struct GuardLine {
  Env&                           env;
  std::map<uint32_t, GuardFrame> frames;
  std::vector<uint64_t>          starts;
  size_t                         sent    = 0;
  bool                           busy    = false;
  bool                           feeding = true;

  explicit GuardLine(Env& environment) : env(environment) {
    env.on_rx_hook = [this](int port, const Frame& frame) {
      auto found = frames.find(frame.id);
      if (port == GUARD_INGRESS && found != frames.end())
        found->second.queued = env.gate_checker.time_at(frame.last_cycle);
    };
    env.on_tx_hook = [this](const TxCollected& item) {
      uint32_t id    = 0;
      auto     found = frames.end();
      if (item.port == GUARD_EGRESS && find_id(item.frame.bytes, id)) found = frames.find(id);
      if (found == frames.end()) return;
      GuardFrame& frame = found->second;
      frame.bytes       = item.frame.bytes.size();
      frame.start       = env.gate_checker.time_at(item.frame.first_cycle);
      frame.end         = frame.start + wire_ns(GUARD_EGRESS, frame.bytes);
      frame.close = env.model.sched.next_close(GUARD_EGRESS, GUARD_CLASS, frame.start + TOLERANCE_NS, frame.end + 100000);
    };
    env.on_cycle_hook = [this] {
      bool now_busy = !env.tx[GUARD_EGRESS].idle();
      if (now_busy && !busy) starts.push_back(env.gate_checker.time_at(env.cycle - 1));
      busy = now_busy;
    };
  }
  ~GuardLine() {
    env.on_rx_hook    = nullptr;
    env.on_tx_hook    = nullptr;
    env.on_cycle_hook = nullptr;
  }

  void top_up() {
    while (feeding && sent < starts.size() + GUARD_BACKLOG) {
      FrameSpec spec;
      spec.da     = station(GUARD_EGRESS, 0x100 + static_cast<int>(sent % 64));
      spec.sa     = station(GUARD_INGRESS, 0x17);
      spec.vid    = 10;
      spec.pcp    = GUARD_CLASS;
      spec.length = GUARD_BYTES;
      frames[env.send(GUARD_INGRESS, spec)] = GuardFrame{};
      sent++;
    }
  }

  // Runs with the backlog topped up until the condition holds
  void run_until(const std::function<bool()>& done, const char* what) {
    env.run_until([&] {
      top_up();
      return done();
    }, GUARD_LIMIT, what);
  }
};

struct GuardRound {
  int64_t  room   = 0;
  uint64_t change = 0;
  uint64_t t      = 0;
};

}  // namespace

// A 1 Gb/s port runs list A, which keeps class 7 open, and changes to list B,
// whose first entry closes class 7 for 20 us, then back to A. Class 7 frames
// of 1,500 bytes wait at its head through the last 200 ns before each change
// time, and none may run past the close.
void test_guard_change_lead(Env& env) {
  start(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  env.write_ok(RBT_IN_PORT_CFG(GUARD_INGRESS), RBT_PORT_CFG(1, 0, 1u << GUARD_EGRESS));
  env.gate_checker.count_mismatches = true;
  Verdict verdict;

  ScheduleList open = make_list(0, 1000, 0, {entry(0xFF, 600), entry(0x8F, 400)});
  ScheduleList shut = make_list(0, GUARD_CLOSED_NS + 10000, 0, {entry(0x7F, GUARD_CLOSED_NS), entry(0xFF, 10000)});
  open.base         = future_base(env, 4000);
  program(env, GUARD_EGRESS, open);
  finish_change(env, GUARD_EGRESS, request_change(env, GUARD_EGRESS));

  GuardLine line(env);
  line.run_until([&] { return line.starts.size() >= 2; }, "two class 7 frames on the wire");
  uint64_t cadence = line.starts[1] - line.starts[0];

  std::vector<GuardRound> rounds;
  for (int64_t room : GUARD_ROOM_NS) {
    bool last_round = rounds.size() + 1 == std::size(GUARD_ROOM_NS);
    program(env, GUARD_EGRESS, shut);

    // The change time lies one frame spacing, one wire time and the room
    // after a frame start, so that the next frame ends the room before it.
    // The transmit MAC takes a first beat up to one beat before the wire is
    // free, which makes the spacing shorter than the wire time. T falls early
    // in the frame, before the next one is released.
    if (env.time.ns() > line.starts.back() + GUARD_RECENT_NS) {
      size_t seen = line.starts.size();
      line.run_until([&] { return line.starts.size() > seen; }, "the next class 7 frame");
    }
    uint64_t start = line.starts.back();
    GuardRound round;
    round.room    = room;
    round.change  = start + cadence + wire_ns(GUARD_EGRESS, GUARD_BYTES) + static_cast<uint64_t>(room);
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(GUARD_EGRESS), static_cast<uint32_t>(round.change));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(GUARD_EGRESS), static_cast<uint32_t>(round.change >> 32));
    uint64_t granted = request_change(env, GUARD_EGRESS);
    check(granted == round.change, format("change time %llu ns, expected the base %llu ns", (unsigned long long)granted,
                                          (unsigned long long)round.change));
    round.t = env.read64(RBT_SCH_CHANGE_MIN_LO(GUARD_EGRESS)) - SchedModel::CHANGE_LEAD_NS;
    rounds.push_back(round);

    // back to A where the closed entry ends
    line.run_until([&] { return env.time.ns() > round.change + 100; }, "the change time");
    if (last_round) line.feeding = false;
    open.base = round.change + GUARD_CLOSED_NS;
    program(env, GUARD_EGRESS, open);
    check(request_change(env, GUARD_EGRESS) == open.base, "the change back to list A is not at its base");
    line.run_until([&] { return env.time.ns() > open.base + 500; }, "the end of the closed entry");
  }
  line.run_until([&] { return line.frames.rbegin()->second.start != NEVER; }, "the last class 7 frame");

  // per round: the last frame before the change time and the head behind it
  std::vector<const GuardFrame*> ordered;
  for (const auto& item : line.frames) ordered.push_back(&item.second);
  std::sort(ordered.begin(), ordered.end(), [](const GuardFrame* a, const GuardFrame* b) { return a->start < b->start; });
  std::printf("times in ns from the change time: T, last frame before it (start, end), head behind it (queued, "
              "start)\n");
  int short_waits = 0;
  for (const GuardRound& round : rounds) {
    const GuardFrame* last = nullptr;
    const GuardFrame* head = nullptr;
    for (const GuardFrame* frame : ordered) {
      if (frame->start < round.change) last = frame;
      else if (!head) head = frame;
    }
    bool waited = last && head && head->queued != NEVER && last->end + GUARD_IDLE_NS <= round.change &&
                  head->queued + GUARD_ENQUEUE + GUARD_IDLE_NS <= round.change;
    if (!waited) short_waits++;
    std::printf("  room %5lld: T %7lld, last %7lld %7lld, head %7lld %7lld%s\n", (long long)round.room,
                relative(round.t, round.change), last ? relative(last->start, round.change) : 0,
                last ? relative(last->end, round.change) : 0, head ? relative(head->queued, round.change) : 0,
                head ? relative(head->start, round.change) : 0, waited ? "" : "  (no head waiting)");
  }

  int64_t     worst   = 0;
  bool        bounded = false;
  uint64_t    checked = 0;
  uint64_t    overrun = 0;
  std::string first_overrun;
  for (const GuardFrame* frame : ordered) {
    if (frame->start == NEVER) continue;
    checked++;
    if (frame->close == NEVER) continue;
    int64_t margin = static_cast<int64_t>(frame->close) - static_cast<int64_t>(frame->end);
    if (!bounded || margin < worst) worst = margin;
    bounded = true;
    if (margin + static_cast<int64_t>(TOLERANCE_NS) < 0 && overrun++ == 0)
      first_overrun = format("a class 7 frame of %zu bytes on the wire from %llu to %llu ns, past the close of its "
                             "gate at %llu ns",
                             frame->bytes, (unsigned long long)frame->start, (unsigned long long)frame->end,
                             (unsigned long long)frame->close);
  }

  env.finish();
  report_gates(env);
  uint64_t mismatches = env.gate_checker.mismatches;
  env.figure("rounds", static_cast<double>(rounds.size()), "changes");
  env.figure("frame_cadence", static_cast<double>(cadence), "ns");
  env.figure("class7_frames_checked", static_cast<double>(checked), "frames");
  env.figure("class7_frames_past_close", static_cast<double>(overrun), "frames");
  if (bounded) env.figure("worst_close_margin", static_cast<double>(worst), "ns");
  env.figure("rounds_without_waiting_head", short_waits, "changes");
  verdict.expect(bounded, "testbench: no class 7 frame ran up to a close");
  verdict.expect(short_waits == 0, format("testbench: in %d rounds no class 7 head waited through the last %llu ns "
                                          "before the change time",
                                          short_waits, (unsigned long long)GUARD_IDLE_NS));
  verdict.expect(overrun == 0, format("%llu class 7 frames ran past the close of their gate (Transmission Selection), "
                                      "first: %s",
                                      (unsigned long long)overrun, first_overrun.c_str()));
  verdict.expect(mismatches == 0, format("%llu cycles against the schedule, first: %s",
                                         (unsigned long long)mismatches, env.gate_checker.first_mismatch.c_str()));
  verdict.done();
}

}  // namespace tb
