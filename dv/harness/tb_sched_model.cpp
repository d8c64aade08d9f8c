// ============================================================================
// tb_sched_model.cpp : gate schedule, guard band and shaper model
// ============================================================================
#include "tb_sched_model.h"

#include <algorithm>
#include <cstdio>

#include "rbt_regs.h"

namespace tb {

constexpr uint64_t FOREVER = ~0ull;

// ----------------------------------------------------------------------------
// Reset and register mirror
// ----------------------------------------------------------------------------
void SchedModel::reset() {
  for (Port& port : ports_) {
    port = Port{};
    port.qmax_sdu.fill(1518);
  }
  expect_.fill(PortExpect{});
  step_threshold_ = STEP_THRESH_RESET;
  have_time_      = false;
  last_time_      = 0;
  steps_          = 0;
}

void SchedModel::on_write(uint32_t address, uint32_t data) {
  if ((address & 0xF0000u) != RBT_SCHED_BASE) return;
  uint32_t offset = address & 0xFFFFu;
  if (offset == (RBT_SCH_TIME_STEP_THRESH & 0xFFFFu)) {
    if (data > STEP_THRESH_MAX)
      throw Failure(format("TIME_STEP_THRESH answered OKAY to a write of %u, above its limit of %u ns (Interface "
                           "Specification, section 6.7)",
                           data, STEP_THRESH_MAX));
    step_threshold_ = data;
    return;
  }
  if (offset >= 0x8000) return;

  int      index = static_cast<int>(offset >> 12);
  uint32_t local = offset & 0xFFFu;
  Port&    port  = ports_[index];

  if (local >= 0x800 && local < 0xC00) {
    ScheduleEntry& entry = port.admin_entries[(local - 0x800) >> 3];
    if (local & 4) {
      entry.interval = data;
    } else {
      entry.gates = static_cast<uint8_t>(data);
      entry.op    = static_cast<int>((data >> 8) & 3u);
    }
    return;
  }
  if (local >= 0x060 && local < 0x080) {
    port.qmax_sdu[(local - 0x060) >> 2] = data & 0x7FFu;
    return;
  }
  if (local >= 0x080 && local < 0x0C0) {
    ShaperConfig& shaper = port.shaper[(local - 0x080) >> 5];
    switch (local & 0x1F) {
      case 0x00:
        shaper.cls    = static_cast<int>(data & 7u);
        shaper.enable = (data >> 8) & 1u;
        break;
      case 0x04: shaper.idle = data; break;
      case 0x08: shaper.send = data; break;
      case 0x0C: shaper.hi = static_cast<int32_t>(data); break;
      case 0x10: shaper.lo = static_cast<int32_t>(data); break;
    }
    return;
  }

  switch (local) {
    case 0x000:
      port.seen        = true;
      port.enable      = data & RBT_SCH_GATE_ENABLE;
      port.admin_gates = static_cast<uint8_t>(data >> 8);
      if (data & RBT_SCH_CONFIG_CHANGE) {
        std::string refusal = change_refusal(index);
        if (!refusal.empty())
          throw Failure(format("port %d answered OKAY to CONFIG_CHANGE with %s (Interface Specification, "
                               "section 6.7)",
                               index, refusal.c_str()));
        port.admin.entries.assign(port.admin_entries.begin(), port.admin_entries.begin() + port.admin_len);
        port.pending = true;
        port.change  = change_time(index, last_time_);
      }
      break;
    case 0x004: port.admin.base = (port.admin.base & ~0xFFFFFFFFull) | data; break;
    case 0x008: port.admin.base = (port.admin.base & 0xFFFFFFFFull) | (uint64_t(data) << 32); break;
    case 0x00C: port.admin.cycle = data; break;
    case 0x010: port.admin.ext = data; break;
    case 0x014: port.admin_len = data & 0xFFu; break;
    case 0x040: port.express_map = data & 0xFFu; break;
    default: break;
  }
}

// ----------------------------------------------------------------------------
// List change
// ----------------------------------------------------------------------------
// Reasons for which CONFIG_CHANGE answers SLVERR, empty when it may pass.
// Entries past ADMIN_LEN are not checked.
std::string SchedModel::change_refusal(int index) const {
  const Port& port = ports_[index];
  if (port.admin.cycle == 0) return "an admin cycle time of 0";
  if (port.admin_len == 0 || port.admin_len > 128) return format("an admin length of %u", port.admin_len);
  if (port.admin.cycle < MIN_INTERVAL_NS) return format("an admin cycle time of %u ns", port.admin.cycle);
  for (uint32_t i = 0; i < port.admin_len; i++)
    if (port.admin_entries[i].interval < MIN_INTERVAL_NS)
      return format("admin entry %u of %u ns", i, port.admin_entries[i].interval);
  return std::string();
}

// The change time is the first of base + n x cycle at or after the approval
// time plus CHANGE_LEAD_NS.
uint64_t SchedModel::change_time(int index, uint64_t now) const {
  const ScheduleList& admin = ports_[index].admin;
  uint64_t            due   = now + CHANGE_LEAD_NS;
  if (admin.base >= due || admin.cycle == 0) return admin.base;
  uint64_t cycles = (due - admin.base + admin.cycle - 1) / admin.cycle;
  return admin.base + cycles * admin.cycle;
}

bool SchedModel::any_seen() const {
  for (const Port& port : ports_)
    if (port.seen) return true;
  return false;
}

void SchedModel::confirm_change(int index, uint64_t change) { ports_[index].change = change; }

void SchedModel::swap(Port& port) {
  port.previous         = port.oper;
  port.previous_running = port.running;
  port.previous_gates   = port.admin_gates;
  port.swap_time        = port.change;
  port.has_previous     = true;
  port.oper             = port.admin;
  port.running          = true;
  port.pending          = false;
  port.swaps++;
}

// ----------------------------------------------------------------------------
// Schedule
// ----------------------------------------------------------------------------
GateSegment SchedModel::list_segment(const ScheduleList& list, uint64_t time_ns) const {
  if (list.cycle == 0 || list.entries.empty()) {
    GateSegment segment;
    segment.end = FOREVER;
    return segment;
  }

  // floored position, also before the base time
  int64_t offset = static_cast<int64_t>(time_ns - list.base);
  int64_t cycle  = list.cycle;
  int64_t pos    = ((offset % cycle) + cycle) % cycle;
  return cycle_segment(list, time_ns - static_cast<uint64_t>(pos), list.cycle, time_ns);
}

// Entry i starts at the sum of the intervals before it, and the entry that
// holds at the end of the cycle runs on until the cycle ends.
GateSegment SchedModel::cycle_segment(const ScheduleList& list, uint64_t start, uint64_t length,
                                      uint64_t time_ns) const {
  GateSegment segment;
  uint64_t    pos   = time_ns - start;
  uint64_t    begin = 0;
  size_t      count = list.entries.size();
  for (size_t i = 0; i < count; i++) {
    uint64_t end = i + 1 == count ? length : std::min<uint64_t>(length, begin + list.entries[i].interval);
    if (pos < end || i + 1 == count || end >= length) {
      segment.gates       = list.entries[i].gates;
      segment.op          = list.entries[i].op;
      segment.index       = static_cast<int>(i);
      segment.start       = start + begin;
      segment.end         = start + (end >= length ? length : end);
      segment.entry_start = true;
      return segment;
    }
    begin = end;
  }
  return segment;
}

GateSegment SchedModel::evaluate(const Epoch& epoch, uint64_t time_ns) const {
  GateSegment segment;
  if (epoch.pending && time_ns >= epoch.change) {
    segment = list_segment(*epoch.next, time_ns);
    segment.start = std::max(segment.start, epoch.change);
    return segment;
  }

  if (!epoch.running) {
    segment.gates = epoch.admin_gates;
    segment.start = 0;
    segment.end   = epoch.pending ? epoch.change : FOREVER;
    return segment;
  }

  segment = list_segment(*epoch.oper, time_ns);
  if (!epoch.pending) return segment;

  // The cycle that holds the change time is cut short, or the cycle before
  // it is extended to the change time when it would begin too close to it.
  const ScheduleList& oper   = *epoch.oper;
  int64_t             offset = static_cast<int64_t>(epoch.change - oper.base);
  int64_t             cycle  = oper.cycle;
  uint64_t            last   = epoch.change - static_cast<uint64_t>(((offset % cycle) + cycle) % cycle);
  bool                extend = epoch.change - last < oper.ext;
  if (extend && time_ns >= last - oper.cycle) {
    GateSegment longer = cycle_segment(oper, last - oper.cycle, epoch.change - (last - oper.cycle), time_ns);
    return longer;
  }
  segment.end = std::min(segment.end, epoch.change);
  return segment;
}

GateSegment SchedModel::segment(int index, uint64_t time_ns) const {
  const Port& port = ports_[index];
  GateSegment segment;
  if (!port.enable) {
    segment.end = FOREVER;
    return segment;
  }

  Epoch epoch;
  if (port.has_previous && time_ns < port.swap_time) {
    epoch.running     = port.previous_running;
    epoch.oper        = &port.previous;
    epoch.admin_gates = port.previous_gates;
    epoch.pending     = true;
    epoch.change      = port.swap_time;
    epoch.next        = &port.oper;
  } else {
    epoch.running     = port.running;
    epoch.oper        = &port.oper;
    epoch.admin_gates = port.admin_gates;
    epoch.pending     = port.pending;
    epoch.change      = port.change;
    epoch.next        = &port.admin;
  }
  return evaluate(epoch, time_ns);
}

// List that holds the time, none while the admin gate states hold
const ScheduleList* SchedModel::list_at(const Port& port, uint64_t time_ns) const {
  if (!port.enable) return nullptr;
  if (port.has_previous && time_ns < port.swap_time) return port.previous_running ? &port.previous : nullptr;
  if (port.pending && time_ns >= port.change) return &port.admin;
  return port.running ? &port.oper : nullptr;
}

bool SchedModel::gate_open(int index, int cls, uint64_t time_ns) const {
  return (segment(index, time_ns).gates >> cls) & 1u;
}

uint64_t SchedModel::next_close(int index, int cls, uint64_t from, uint64_t horizon) const {
  uint64_t time_ns = from;
  while (time_ns < horizon) {
    GateSegment part = segment(index, time_ns);
    if (!((part.gates >> cls) & 1u)) return time_ns;
    if (part.end <= time_ns) break;
    time_ns = part.end;
  }
  return FOREVER;
}

// ----------------------------------------------------------------------------
// Time samples
// ----------------------------------------------------------------------------
void SchedModel::apply_op(Port& port, int op) {
  if (!preempt_en_) return;
  if (op == RBT_SCH_OP_SET_AND_HOLD) {
    port.hold       = 1;
    port.hold_known = true;
  } else if (op == RBT_SCH_OP_SET_AND_RELEASE) {
    port.hold       = 0;
    port.hold_known = true;
  }
}

// Hold after a restart: the operation of the last hold or release entry at or
// before the entry found in its cycle, else that of the last such entry of
// the list, else unchanged. An entry that starts past the cycle end never
// runs, and where it would decide the value the model does not judge hold.
int SchedModel::position_hold(int index, uint64_t time_ns) const {
  const Port&         port = ports_[index];
  const ScheduleList* list = list_at(port, time_ns);
  GateSegment         part = segment(index, time_ns);
  int                 kept = port.hold_known ? port.hold : -1;
  if (!list || part.index < 0) return kept;

  auto holds = [](int op) { return op == RBT_SCH_OP_SET_AND_HOLD || op == RBT_SCH_OP_SET_AND_RELEASE; };
  for (int i = part.index; i >= 0; i--)
    if (holds(list->entries[i].op)) return list->entries[i].op == RBT_SCH_OP_SET_AND_HOLD;

  int      last_listed = -1;
  int      last_run    = -1;
  uint64_t begin       = 0;
  for (const ScheduleEntry& item : list->entries) {
    if (holds(item.op)) {
      last_listed = item.op;
      if (begin < list->cycle) last_run = item.op;
    }
    begin += item.interval;
  }
  if (last_listed < 0) return kept;
  if (last_run != last_listed) return -1;
  return last_listed == RBT_SCH_OP_SET_AND_HOLD;
}

void SchedModel::restart_done(int index) {
  Port& port = ports_[index];
  if (!port.restart_hold) return;
  port.restart_hold = false;
  port.hold         = expect_[index].hold > 0;
  port.hold_known   = expect_[index].hold >= 0;
}

// A step (backward, or forward past the threshold) restarts every running
// port list, and the ops of the entries it passes are not applied. A
// forward advance up to the threshold is ordinary time. A step that lands
// before a pending change time leaves the change pending, however close to
// it the step came, and the first sample at or after the change time swaps.
bool SchedModel::advance(uint64_t time_ns) {
  bool step = have_time_ && (time_ns < last_time_ || time_ns - last_time_ > step_threshold_);
  if (step) steps_++;

  for (int p = 0; p < NUM_PORTS; p++) {
    Port& port = ports_[p];

    // entry starts in (last, now], the change included
    if (have_time_ && !step && port.enable && !port.restart_hold) {
      uint64_t time = last_time_ + 1;
      while (time <= time_ns) {
        GateSegment part = segment(p, time);
        if (part.entry_start && part.start > last_time_ && part.start <= time_ns) apply_op(port, part.op);
        if (part.end <= time) break;
        time = part.end;
      }
    }
    if (port.enable && port.pending && time_ns >= port.change) swap(port);

    bool restarting = step && port.enable && port.running;
    if (restarting) {
      port.restart_hold = preempt_en_;
      port.has_previous = false;
    }

    PortExpect& expect = expect_[p];
    expect.gates       = segment(p, time_ns).gates;
    expect.hold        = port.restart_hold ? position_hold(p, time_ns) : port.hold_known ? port.hold : -1;
    if (!port.enable) expect.hold = 0;
    expect.restarting  = restarting;
  }

  have_time_ = true;
  last_time_ = time_ns;
  return step;
}

// ----------------------------------------------------------------------------
// Cycle checker
// ----------------------------------------------------------------------------
void GateChecker::reset() {
  history_.fill(History{});
  last_gates_.fill(0xFF);
  last_hold_.fill(0);
  restarting_.fill(false);
  restart_from_.fill(0);
  grace_until_.fill(0);
  expect_changed_.fill(0);
  hold_changed_.fill(0);
  mismatches = 0;
  first_mismatch.clear();
  times_.assign(TIME_RING, 0);
  last_step_ = 0;
  for (auto& ring : recent_) ring.fill(Recent{});
}

uint64_t GateChecker::time_at(uint64_t cycle) const { return times_[cycle & (TIME_RING - 1)]; }

void GateChecker::sample(uint64_t cycle, uint64_t time_ns, uint64_t gate_bits, uint8_t hold_bits, int write_port) {
  if (times_.size() != TIME_RING) times_.assign(TIME_RING, 0);
  times_[cycle & (TIME_RING - 1)] = time_ns;
  checked_cycles_at_               = cycle;
  bool step = model_.advance(time_ns);
  if (!model_.any_seen()) return;
  checked_cycles++;

  recent_at_++;
  for (int p = 0; p < NUM_PORTS; p++) {
    History& history = history_[p];
    history.expect[2] = history.expect[1];
    history.expect[1] = history.expect[0];
    history.expect[0] = model_.expect(p);
    if (history.filled < 3) history.filled++;
    if (history.expect[0].gates != history.expect[1].gates) expect_changed_[p] = cycle;
    if (history.expect[0].hold != history.expect[1].hold) hold_changed_[p] = cycle;
    if (history.expect[0].restarting) {
      restarting_[p]   = true;
      restart_from_[p] = cycle;
      restarts++;
    }
    if (step) last_step_ = cycle;

    uint8_t gates = static_cast<uint8_t>(gate_bits >> (8 * p));
    uint8_t hold  = (hold_bits >> p) & 1u;
    recent_[p][recent_at_ % RECENT] = Recent{time_ns, gates, history.expect[0].gates};
    bool    moved = gates != last_gates_[p];
    bool    held  = hold != last_hold_[p];
    last_gates_[p] = gates;
    last_hold_[p]  = hold;

    // The access that writes PORT_CTRL may take effect in any of its cycles.
    if (write_port == p) grace_until_[p] = cycle + 3;
    if (history.filled < 3 || cycle <= grace_until_[p]) {
      skipped_cycles++;
      continue;
    }
    if (moved) {
      gate_edges++;
      edge_lag[std::min<uint64_t>(cycle - expect_changed_[p], edge_lag.size() - 1)]++;
      if (!restarting_[p]) gate_lag_max = std::max(gate_lag_max, cycle - expect_changed_[p]);
    }
    if (held) {
      hold_edges++;
      if (!restarting_[p]) hold_lag_max = std::max(hold_lag_max, cycle - hold_changed_[p]);
    }

    const PortExpect& first  = history.expect[1];
    const PortExpect& second = history.expect[2];
    bool              match  = gates == first.gates || gates == second.gates;

    if (restarting_[p]) {
      uint64_t elapsed = cycle - restart_from_[p];
      if (gates == 0 || (elapsed < 3 && match)) {
        if (elapsed > RESTART_LIMIT && (first.gates | second.gates)) {
          mismatch(format("port %d: gates still closed %llu cycles after a time step (expected 0x%02x, "
                          "restart limit %llu cycles, Time Steps)",
                          p, (unsigned long long)elapsed, first.gates, (unsigned long long)RESTART_LIMIT));
          restarting_[p] = false;
        }
        continue;
      }
      restarting_[p] = false;
      restart_max    = std::max(restart_max, elapsed);
      model_.restart_done(p);
    }

    if (!match)
      mismatch(format("port %d: o_gate_state 0x%02x at time %llu ns, expected 0x%02x (one cycle earlier) or "
                      "0x%02x (two cycles earlier)%s",
                      p, gates, (unsigned long long)time_ns, first.gates, second.gates, describe(p).c_str()));
    if (first.hold >= 0 && second.hold >= 0 && hold != first.hold && hold != second.hold)
      mismatch(format("port %d: o_mm_hold %u at time %llu ns, expected %d%s", p, hold, (unsigned long long)time_ns,
                      first.hold, describe(p).c_str()));
  }
}

void GateChecker::mismatch(const std::string& reason) {
  if (!count_mismatches) throw Failure(reason);
  if (mismatches++ == 0) first_mismatch = reason;
}

std::string GateChecker::describe(int p) const {
  const ScheduleList& oper = model_.oper(p);
  std::string text = format(" (list running %d, base %llu, cycle %u, ext %u, %zu entries, pending %d at %llu, "
                            "swaps %llu, last step %lld cycles ago)",
                            model_.running(p), (unsigned long long)oper.base, oper.cycle, oper.ext,
                            oper.entries.size(), model_.pending(p), (unsigned long long)model_.pending_time(p),
                            (unsigned long long)model_.swap_count(p),
                            last_step_ ? (long long)(checked_cycles_at_ - last_step_) : -1ll);
  if (oper.entries.size() <= 16) {
    text += ", oper entries gates/op/ns";
    for (const auto& item : oper.entries) text += format(" %02x/%d/%u", item.gates, item.op, item.interval);
  }
  text += ", recent samples time:seen/model";
  for (uint64_t i = recent_at_ + 1; i <= recent_at_ + RECENT; i++) {
    const Recent& item = recent_[p][i % RECENT];
    if (item.time) text += format(" %llu:%02x/%02x", (unsigned long long)item.time, item.seen, item.model);
  }
  return text;
}

}  // namespace tb
