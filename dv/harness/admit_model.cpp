// ============================================================================
// admit_model.cpp : reference model of the admission controller
// ============================================================================
#include "admit_model.h"

#include <algorithm>

#include "rbt_regs.h"
#include "tb_sched_model.h"

namespace tb {

// ----------------------------------------------------------------------------
// List summaries
// ----------------------------------------------------------------------------
ListSummary summarize(const GateList& list) {
  struct Segment {
    uint32_t length;
    uint8_t  gates;
  };

  // Effective cycle: entries past the cycle end are cut, and the last entry
  // that starts inside the cycle holds until its end.
  std::vector<Segment> segments;
  uint64_t start = 0;
  for (size_t i = 0; i < list.entries.size() && start < list.cycle; i++) {
    uint64_t end = std::min<uint64_t>(start + list.entries[i].interval, list.cycle);
    if (end > start) segments.push_back({static_cast<uint32_t>(end - start), list.entries[i].gates});
    start = end;
  }
  if (start < list.cycle) {
    uint8_t last = list.entries.empty() ? 0xFF : list.entries.back().gates;
    segments.push_back({static_cast<uint32_t>(list.cycle - start), last});
  }

  ListSummary summary;
  summary.cycle = list.cycle;
  for (int c = 0; c < NUM_CLASSES; c++) {
    std::vector<std::pair<uint32_t, bool>> runs;
    for (const Segment& segment : segments) {
      bool open = (segment.gates >> c) & 1;
      if (!runs.empty() && runs.back().second == open) runs.back().first += segment.length;
      else runs.push_back({segment.length, open});
    }

    // A gate that never closes has one open run without end, read as all ones.
    if (runs.size() == 1) {
      bool open = runs[0].second;
      summary.closed_max[c]   = open ? 0 : list.cycle;
      summary.open_min[c]     = open ? UINT32_MAX : 0;
      summary.lead_closed[c]  = open ? 0 : list.cycle;
      summary.trail_closed[c] = open ? 0 : list.cycle;
      continue;
    }

    summary.lead_closed[c]  = runs.front().second ? 0 : runs.front().first;
    summary.trail_closed[c] = runs.back().second ? 0 : runs.back().first;

    // wrap the last run onto the first
    if (runs.front().second == runs.back().second) {
      runs.front().first += runs.back().first;
      runs.pop_back();
    }
    uint32_t closed_max = 0;
    uint32_t open_min   = UINT32_MAX;
    for (const auto& run : runs) {
      if (run.second) open_min = std::min(open_min, run.first);
      else closed_max = std::max(closed_max, run.first);
    }
    summary.closed_max[c] = closed_max;
    summary.open_min[c]   = open_min;
  }
  return summary;
}

// ----------------------------------------------------------------------------
// Result images
// ----------------------------------------------------------------------------
uint32_t AdmitResult::status_image() const {
  return 1u | (uint32_t(accepted) << 1) | (uint32_t(reason & 0xF) << 4) | (uint32_t(kind) << 8) |
         ((id & 0x7FFu) << 12);
}

uint64_t BoundParts::larger() const {
  if (!has_pending) return oper;
  if (oper == INFINITE_BOUND || pending == INFINITE_BOUND) return INFINITE_BOUND;
  return std::max(oper, pending);
}

// A finite bound beyond 32 bits reads as 0xFFFFFFFE, one below infinite.
uint32_t bound_image(uint64_t bound) {
  if (bound == INFINITE_BOUND) return RBT_AD_INFINITE;
  return bound >= 0xFFFFFFFFull ? 0xFFFFFFFEu : static_cast<uint32_t>(bound);
}

std::string reason_name(int reason) {
  static const char* names[] = {"OK",        "BUDGET",  "BREAKS", "SHAPED",     "DUPLICATE",
                                "UNKNOWN",   "CYCLE",   "INFINITE", "BAD_REQUEST"};
  if (reason >= 0 && reason <= 8) return names[reason];
  return "reason " + std::to_string(reason);
}

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
AdmitModel::AdmitModel(bool preempt_en) : preempt_en_(preempt_en) { reset(); }

void AdmitModel::reset() {
  for (int p = 0; p < NUM_PORTS; p++) {
    qmax_sdu_[p].fill(1518);
    express_map_[p]      = 0xFF;
    residue_[p]          = 143;
    ungated_cycle_[p]    = 0;
    reserved_classes_[p] = 0;
    be_class_[p]         = 0;
    shaper_class_[p]     = {-1, -1};
    gate_enable_[p]      = false;
    adds_waiting_[p]     = 0;
    admin_[p]            = GateList{};
    oper_[p]             = GateList{};
    pending_list_[p]     = GateList{};
    oper_summary_[p]     = ListSummary{};
    pending_summary_[p]  = ListSummary{};
    pending_[p]          = false;
    change_time_[p]      = 0;
    reservations_[p].clear();
    bound_reg_[p].fill(RBT_AD_INFINITE);
  }
}

void AdmitModel::set_shaper(int port, int shaper, int cls, bool enable) {
  shaper_class_[port][shaper] = enable ? (cls & 7) : -1;
}

bool AdmitModel::shaped(int port, int cls) const {
  for (int shaper : shaper_class_[port])
    if (shaper >= 0 && shaper >= cls) return true;
  return false;
}

// ----------------------------------------------------------------------------
// Bound terms
// ----------------------------------------------------------------------------
uint64_t AdmitModel::wire(int port, uint32_t bytes) const {
  uint64_t rate = fast_port(port) ? 8 : 80;
  return (std::max<uint64_t>(bytes, 60) + 24) * rate;
}

uint64_t AdmitModel::burst(int port, int cls) const {
  uint64_t sum = 0;
  for (const auto& item : reservations_[port])
    if (item.second.cls >= cls) sum += uint64_t(item.second.fpi) * wire(port, item.second.max_frame);
  return sum;
}

// The residue applies to an express class 0 as well, because a preemptable
// frame of any class can hold it for the residue.
uint64_t AdmitModel::block(int port, int cls) const {
  uint8_t  map          = express_map_[port];
  bool     residue_rule = ((map >> cls) & 1) && preempt_en_ && map != 0xFF;
  uint64_t longest      = 0;
  for (int k = 0; k < cls; k++) {
    if (residue_rule && !((map >> k) & 1)) continue;
    longest = std::max(longest, wire(port, qmax_sdu_[port][k] + 10));
  }
  return residue_rule ? wire(port, residue_[port]) + longest : longest;
}

// Bursts rule: the smallest n from 2 to 8 with n x B + rest <= (n - 1) x T.
// Returns the wait before the bridge delay.
static uint64_t bursts_wait(uint64_t rest, uint64_t burst_sum, uint32_t cycle, int* count) {
  for (uint64_t n = 2; n <= 8; n++) {
    uint64_t wait = n * burst_sum + rest;
    if (wait <= (n - 1) * 10 * uint64_t(cycle)) {
      if (count) *count = static_cast<int>(n);
      return wait;
    }
  }
  return INFINITE_BOUND;
}

uint64_t AdmitModel::one_bound(const ListSummary& summary, int port, int cls, uint64_t burst_sum) const {
  uint64_t block_term = block(port, cls);
  if (!gate_enable_[port]) {
    uint64_t wait = bursts_wait(block_term, burst_sum, ungated_cycle_[port], nullptr);
    return wait == INFINITE_BOUND ? wait : wait + BRIDGE_DELAY;
  }

  uint64_t guard  = wire(port, qmax_sdu_[port][cls] + 10);
  uint64_t closed = uint64_t(summary.closed_max[cls]) * 10;
  if (uint64_t(summary.open_min[cls]) * 10 < burst_sum + block_term) return INFINITE_BOUND;
  uint64_t gate = closed ? closed + guard + block_term : 0;
  uint64_t wait = bursts_wait(block_term + gate, burst_sum, summary.cycle, nullptr);
  return wait == INFINITE_BOUND ? wait : wait + BRIDGE_DELAY;
}

static BoundParts combine(uint64_t oper, uint64_t admin, uint64_t junction) {
  BoundParts parts;
  parts.oper        = oper;
  parts.admin       = admin;
  parts.junction    = junction;
  parts.has_pending = true;
  parts.pending     = admin == INFINITE_BOUND || junction == INFINITE_BOUND ? INFINITE_BOUND : std::max(admin, junction);
  return parts;
}

BoundParts AdmitModel::bounds(int port, int cls, uint64_t extra_burst) const {
  uint64_t   burst_sum = burst(port, cls) + extra_burst;
  BoundParts parts;
  parts.oper = one_bound(oper_summary_[port], port, cls, burst_sum);
  if (!pending_[port]) return parts;

  // The junction term stands in for Gate, which is 0 while GATE_ENABLE is
  // clear, because the gates of the port stay open across the swap.
  const ListSummary& admin = pending_summary_[port];
  uint64_t block_term = block(port, cls);
  uint64_t guard      = wire(port, qmax_sdu_[port][cls] + 10);
  uint64_t junction_run =
      gate_enable_[port]
          ? 10 * (uint64_t(oper_summary_[port].trail_closed[cls]) + oper_[port].cycle_ext + admin.lead_closed[cls])
          : 0;
  int      bursts   = 0;
  uint64_t junction = bursts_wait(block_term + (junction_run ? junction_run + guard + block_term : 0), burst_sum,
                                  gate_enable_[port] ? oper_[port].cycle : ungated_cycle_[port], &bursts);
  if (junction != INFINITE_BOUND) junction += BRIDGE_DELAY;
  BoundParts pending = combine(parts.oper, one_bound(admin, port, cls, burst_sum), junction);
  pending.bursts     = static_cast<int>(bursts);
  return pending;
}

// Terms behind a decision, printed when the design disagrees
std::string AdmitModel::explain(int port, int cls, uint64_t extra_burst, bool lower_classes) const {
  std::string text = format("port %d gate %d express 0x%02x residue %u pending %d oper cycle %u ext %u", port,
                            int(gate_enable_[port]), express_map_[port], residue_[port], int(pending_[port]),
                            oper_[port].cycle, oper_[port].cycle_ext);
  for (int k = lower_classes ? 0 : cls; k <= cls; k++) {
    BoundParts parts = bounds(port, k, extra_burst);
    const ListSummary& oper = oper_summary_[port];
    text += format("\n  class %d qmax %u burst %llu block %llu closed %u open %u oper %llu", k, qmax_sdu_[port][k],
                   (unsigned long long)(burst(port, k) + extra_burst), (unsigned long long)block(port, k),
                   oper.closed_max[k], oper.open_min[k], (unsigned long long)parts.oper);
    if (parts.has_pending) {
      const ListSummary& admin = pending_summary_[port];
      text += format(" trail %u | admin closed %u open %u lead %u bound %llu junction %llu", oper.trail_closed[k],
                     admin.closed_max[k], admin.open_min[k], admin.lead_closed[k], (unsigned long long)parts.admin,
                     (unsigned long long)parts.junction);
    }
    text += format(" headroom %u", headroom_register(port, k));
  }
  return text;
}

uint64_t AdmitModel::headroom(int port, int cls) const {
  uint64_t least = INFINITE_BOUND;
  for (const auto& item : reservations_[port])
    if (item.second.cls == cls) least = std::min<uint64_t>(least, item.second.budget - item.second.acc_lat);
  return least;
}

uint32_t AdmitModel::headroom_register(int port, int cls) const {
  uint64_t least = headroom(port, cls);
  return least == INFINITE_BOUND ? 0xFFFFFFFFu : static_cast<uint32_t>(least);
}

// ----------------------------------------------------------------------------
// Reservation lookup
// ----------------------------------------------------------------------------
uint8_t AdmitModel::admitted(int handle) const {
  uint8_t ports = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    if (reservations_[p].count(handle)) ports |= static_cast<uint8_t>(1u << p);
  return ports;
}

bool AdmitModel::has_any(int handle) const { return admitted(handle) != 0; }

const Reservation* AdmitModel::params_of(int handle) const {
  for (int p = 0; p < NUM_PORTS; p++) {
    auto found = reservations_[p].find(handle);
    if (found != reservations_[p].end()) return &found->second;
  }
  return nullptr;
}

// ----------------------------------------------------------------------------
// Decisions
// ----------------------------------------------------------------------------
void AdmitModel::snapshot(int port) {
  for (int c = 0; c < NUM_CLASSES; c++) bound_reg_[port][c] = bound_image(bounds(port, c, 0).larger());
}

AdmitResult AdmitModel::decide(const AdmitRequest& request, uint64_t now_ns) {
  AdmitResult result;
  switch (request.kind) {
    case AdmitKind::add:    result = decide_add(request); break;
    case AdmitKind::remove: result = decide_remove(request); break;
    case AdmitKind::list:   result = decide_list(request, now_ns); break;
  }
  if (result.accepted) snapshot(request.port);
  return result;
}

AdmitResult AdmitModel::decide_add(const AdmitRequest& request) {
  AdmitResult result;
  result.kind = AdmitKind::add;
  result.id   = static_cast<uint32_t>(request.handle);

  int                port   = request.port;
  const Reservation& params = request.params;
  int                cls    = params.cls;
  auto refuse = [&](int reason) {
    result.reason = reason;
    return result;
  };

  // check 1
  if (!((reserved_classes_[port] >> cls) & 1) || cls <= be_class_[port] || params.fpi == 0)
    return refuse(RBT_AD_BAD_REQUEST);
  if (shaped(port, cls)) return refuse(RBT_AD_SHAPED);

  // check 2
  if (reservations_[port].count(request.handle)) return refuse(RBT_AD_DUPLICATE);
  const Reservation* elsewhere = params_of(request.handle);
  if (elsewhere && !(*elsewhere == params)) return refuse(RBT_AD_DUPLICATE);

  // check 3
  uint64_t   extra = uint64_t(params.fpi) * wire(port, params.max_frame);
  BoundParts own   = bounds(port, cls, extra);
  result.has_bounds  = true;
  result.has_pending = own.has_pending;
  result.bound_oper  = own.oper;
  result.bound_admin = own.pending;
  result.bursts      = own.bursts;
  result.junction    = own.has_pending && own.admin != INFINITE_BOUND && own.junction > own.admin;
  if (own.oper == INFINITE_BOUND || (own.has_pending && own.pending == INFINITE_BOUND))
    return refuse(RBT_AD_INFINITE_BW);
  if (params.acc_lat + own.oper > params.budget ||
      (own.has_pending && params.acc_lat + own.pending > params.budget))
    return refuse(RBT_AD_BUDGET);

  // check 4
  for (int k = 0; k <= cls; k++) {
    uint64_t room = headroom(port, k);
    if (room == INFINITE_BOUND) continue;
    BoundParts other = bounds(port, k, extra);
    if (other.oper > room || (other.has_pending && other.pending > room)) return refuse(RBT_AD_BREAKS);
  }

  reservations_[port][request.handle] = params;
  result.accepted = true;
  result.reason   = RBT_AD_OK;
  return result;
}

AdmitResult AdmitModel::decide_remove(const AdmitRequest& request) {
  AdmitResult result;
  result.kind = AdmitKind::remove;
  result.id   = static_cast<uint32_t>(request.handle);
  if (!reservations_[request.port].erase(request.handle)) {
    result.reason = RBT_AD_UNKNOWN;
    return result;
  }
  result.accepted = true;
  return result;
}

AdmitResult AdmitModel::decide_list(const AdmitRequest& request, uint64_t now_ns) {
  AdmitResult result;
  result.kind = AdmitKind::list;
  int port    = request.port;
  result.id   = static_cast<uint32_t>(port);

  const GateList& admin   = admin_[port];
  ListSummary     summary = summarize(admin);

  if (!reservations_[port].empty()) {
    if (admin.cycle != oper_[port].cycle) {
      result.reason = RBT_AD_CYCLE;
      return result;
    }

    // try the list as pending and undo it on refusal
    bool        was_pending = pending_[port];
    ListSummary was_summary = pending_summary_[port];
    pending_[port]          = true;
    pending_summary_[port]  = summary;
    bool breaks             = false;
    for (int k = 0; k < NUM_CLASSES && !breaks; k++) {
      uint64_t room = headroom(port, k);
      if (room == INFINITE_BOUND) continue;
      BoundParts parts = bounds(port, k, 0);
      breaks           = parts.pending > room;
    }
    pending_[port]         = was_pending;
    pending_summary_[port] = was_summary;
    if (breaks) {
      result.reason = RBT_AD_BREAKS;
      return result;
    }
  }

  pending_[port]         = true;
  pending_list_[port]    = admin;
  pending_summary_[port] = summary;
  uint64_t change        = admin.base;
  uint64_t due           = now_ns + SchedModel::CHANGE_LEAD_NS;
  if (change < due && admin.cycle) change += (due - change + admin.cycle - 1) / admin.cycle * admin.cycle;
  change_time_[port] = change;
  result.accepted    = true;
  return result;
}

void AdmitModel::force(int port, int handle, const Reservation* params) {
  if (params) reservations_[port][handle] = *params;
  else reservations_[port].erase(handle);
  snapshot(port);
}

void AdmitModel::swap(int port) {
  oper_[port]         = pending_list_[port];
  oper_summary_[port] = pending_summary_[port];
  pending_[port]      = false;
}

}  // namespace tb
