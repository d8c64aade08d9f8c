// ============================================================================
// admit_bench.h : admission register driver beside its model
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "admit_model.h"
#include "rbt_regs.h"
#include "tb_env.h"

namespace tb {

constexpr uint64_t ADMIT_ACCESS_LIMIT = 200000;
constexpr uint64_t ADMIT_RESULT_LIMIT = 20000;

inline std::string describe(const AdmitRequest& request) {
  const char* kinds[] = {"add", "remove", "list change"};
  if (request.kind == AdmitKind::list) return format("list change on port %d", request.port);
  const Reservation& params = request.params;
  return format("%s handle %d port %d class %d max_frame %u fpi %u acc_lat %u budget %u%s",
                kinds[int(request.kind)], request.handle, request.port, params.cls, params.max_frame, params.fpi,
                params.acc_lat, params.budget, request.flip ? " flip" : "");
}

inline std::string describe_status(uint32_t status) {
  return format("valid %u accepted %u reason %s kind %u id %u", RBT_AD_RES_VALID(status),
                RBT_AD_RES_ACCEPTED(status), reason_name(RBT_AD_RES_REASON(status)).c_str(),
                RBT_AD_RES_KIND(status), RBT_AD_RES_ID(status));
}

// ----------------------------------------------------------------------------
// Register driver and model side by side
// ----------------------------------------------------------------------------
// Writes go around the bridge model of the harness, which refuses admission
// requests. With mirror set, every write answered OKAY outside the admission
// window also reaches the bridge model, so that its schedule model follows
// the lists written here.
class AdmitBench {
 public:
  explicit AdmitBench(Env& environment) : env(environment), model(environment.preempt_en) {}

  Env&        env;
  AdmitModel  model;
  bool        soft   = false;
  bool        mirror = false;
  std::vector<std::string> errors;
  std::array<uint64_t, 9> reasons{};
  uint64_t                list_accepted = 0;
  uint64_t                list_refused  = 0;

  // after a reset of the design
  void restart() {
    model.reset();
    pending_results.clear();
    explanations.clear();
    sweep_ports.clear();
    sweep_handles.clear();
    request_regs.fill(0);
  }

  // The first few mismatches of each kind are printed, the rest counted.
  void fail(const std::string& reason, const std::string& kind) {
    if (!soft) throw Failure(reason);
    if (kind == "RES_STATUS") last_decision_error = reason;
    if (mismatch_counts[kind]++ < 6) std::printf("mismatch: %s\n", reason.c_str());
    errors.push_back(reason);
  }

  // registers
  int write(uint32_t address, uint32_t data) {
    env.start_write(address, data);
    env.run_until([&] { return env.axil.write_done; }, ADMIT_ACCESS_LIMIT, format("write to 0x%05x", address).c_str());
    if (mirror && env.axil.write_resp == RESP_OKAY && (address & 0xF0000u) != RBT_ADMIT_BASE)
      env.model.on_write(address, data);
    return env.axil.write_resp;
  }

  void write_ok(uint32_t address, uint32_t data) {
    int resp = write(address, data);
    if (resp != RESP_OKAY) throw Failure(format("write of 0x%08x to 0x%05x answered %d", data, address, resp));
  }

  bool write_refused(uint32_t address, uint32_t data, const char* what) {
    int resp = write(address, data);
    if (resp != RESP_SLVERR)
      fail(format("%s: write of 0x%08x to 0x%05x answered %d, expected SLVERR", what, data, address, resp), "lock");
    return resp == RESP_SLVERR;
  }

  uint32_t read(uint32_t address) { return env.read_ok(address); }

  // settings
  void set_qmax_sdu(int port, int cls, uint32_t bytes) {
    write_ok(RBT_SCH_QMAX_SDU(port, cls), bytes);
    model.set_qmax_sdu(port, cls, bytes);
  }
  void set_express_map(int port, uint8_t map) {
    write_ok(RBT_SCH_EXPRESS_MAP(port), map);
    model.set_express_map(port, map);
  }
  void set_residue(int port, uint32_t bytes) {
    write_ok(RBT_AD_RESIDUE(port), bytes);
    model.set_residue(port, bytes);
  }
  void set_ungated_cycle(int port, uint32_t ns) {
    write_ok(RBT_AD_UNGATED_CYCLE(port), ns);
    model.set_ungated_cycle(port, ns);
  }
  void set_classes(int port, uint8_t reserved, int best_effort) {
    write_ok(RBT_BUF_RESERVED_CLASSES(port), reserved);
    write_ok(RBT_BUF_PORT_BE_CLASS(port), static_cast<uint32_t>(best_effort));
    model.set_reserved_classes(port, reserved);
    model.set_be_class(port, best_effort);
    uint32_t classes = read(RBT_BUF_RESERVED_CLASSES(port)) & 0xFFu;
    uint32_t lowest  = read(RBT_BUF_PORT_BE_CLASS(port)) & 7u;
    if (classes != reserved || lowest != uint32_t(best_effort))
      fail(format("port %d RESERVED_CLASSES 0x%02x PORT_BE_CLASS %u read back as 0x%02x %u", port, reserved,
                  best_effort, classes, lowest),
           "classes");
  }
  void set_shaper(int port, int shaper, int cls, bool enable) {
    // 100 Mb/s idle slope, the rest of the line rate as send slope
    uint32_t idle = 853;
    uint32_t send = (fast_port(port) ? 85333u : 8533u) - idle;
    write_ok(RBT_SCH_CBS_IDLE(port, shaper), idle);
    write_ok(RBT_SCH_CBS_SEND(port, shaper), send);
    write_ok(RBT_SCH_CBS_HI(port, shaper), 0x00100000u);
    write_ok(RBT_SCH_CBS_LO(port, shaper), 0xFFF00000u);
    write_ok(RBT_SCH_CBS_CFG(port, shaper), uint32_t(cls & 7) | (enable ? 1u << 8 : 0u));
    model.set_shaper(port, shaper, cls, enable);
  }

  // gate lists
  void program_list(int port, const GateList& list) {
    write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(list.base));
    write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(list.base >> 32));
    write_ok(RBT_SCH_ADMIN_CYCLE(port), list.cycle);
    write_ok(RBT_SCH_ADMIN_CYCLE_EXT(port), list.cycle_ext);
    write_ok(RBT_SCH_ADMIN_LEN(port), static_cast<uint32_t>(list.entries.size()));
    for (size_t i = 0; i < list.entries.size(); i++) {
      const GateEntry& entry = list.entries[i];
      write_ok(RBT_SCH_ADMIN_ENTRY(port, i), RBT_SCH_ENTRY_CTRL(entry.gates, entry.op));
      write_ok(RBT_SCH_ADMIN_ENTRY(port, i) + 4, entry.interval);
    }
    model.set_admin_list(port, list);
  }

  void request_change(int port, bool gate_enable = true) {
    AdmitRequest request;
    request.kind = AdmitKind::list;
    request.port = port;
    uint32_t enable = gate_enable ? RBT_SCH_GATE_ENABLE : 0u;
    write_ok(RBT_SCH_PORT_CTRL(port), enable | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
    model.set_gate_enable(port, gate_enable);
    expect(request);
  }

  // PORT_CTRL without a change. A write that changes GATE_ENABLE on a port
  // that holds reservations must answer SLVERR and change nothing.
  int set_gate_enable(int port, bool enable, uint8_t admin_gates = 0xFF) {
    uint32_t value  = RBT_SCH_ADMIN_GATES(admin_gates) | (enable ? RBT_SCH_GATE_ENABLE : 0u);
    bool     locked = model.write_locked(port) && enable != model.gate_enable(port);
    int      resp   = write(RBT_SCH_PORT_CTRL(port), value);
    if (resp == RESP_OKAY) model.set_gate_enable(port, enable);
    if (resp != (locked ? RESP_SLVERR : RESP_OKAY))
      fail(format("port %d: PORT_CTRL write of 0x%04x answered %d, expected %s (section 6.7)", port, value, resp,
                  locked ? "SLVERR while the port holds reservations" : "OKAY"),
           "lock");
    return resp;
  }

  // requests
  // The request registers keep their values, so only changed ones are
  // written. They read 0 after reset.
  void write_request(int index, uint32_t value) {
    if (request_regs[index] == value) return;
    write_ok(RBT_AD_REQ_HANDLE + 4u * static_cast<uint32_t>(index), value);
    request_regs[index] = value;
  }

  int push_resp(const AdmitRequest& request) {
    write_request(0, static_cast<uint32_t>(request.handle));
    write_request(1, RBT_AD_REQ_CTRL_VAL(request.port, request.params.cls, request.kind == AdmitKind::remove,
                                         request.flip));
    if (request.kind == AdmitKind::add) {
      write_request(2, request.params.max_frame);
      write_request(3, request.params.fpi);
      write_request(4, request.params.acc_lat);
      write_request(5, request.params.budget);
    }
    return write(RBT_AD_REQ_PUSH, 1);
  }

  void push(const AdmitRequest& request) {
    int resp = push_resp(request);
    if (resp != RESP_OKAY) throw Failure(format("REQ_PUSH answered %d for %s", resp, describe(request).c_str()));
    expect(request);
  }

  void expect(const AdmitRequest& request) {
    if (request.kind == AdmitKind::add) model.add_pushed(request.port);
    uint64_t burst = uint64_t(request.params.fpi) * model.wire(request.port, request.params.max_frame);
    explanations.push_back(request.kind == AdmitKind::add ? model.explain(request.port, request.params.cls, burst)
                                                          : std::string());
    AdmitResult result = model.decide(request, env.time.ns());
    pending_results.push_back({request, result});
    sweep_ports.insert(request.port);
    if (request.kind != AdmitKind::list) sweep_handles.insert(request.handle);
  }

  uint32_t wait_result() {
    uint32_t status = 0;
    uint64_t start  = env.cycle;
    while (!RBT_AD_RES_VALID(status = read(RBT_AD_RES_STATUS))) {
      if (env.cycle - start > ADMIT_RESULT_LIMIT) throw Failure("no admission result within 20,000 cycles");
      polls++;
    }
    wait_cycles += env.cycle - start;
    last_wait = env.cycle - start;
    return status;
  }

  // Returns false when the decision itself differs, after which the model
  // and the design no longer hold the same reservations.
  bool collect_one() {
    if (pending_results.empty()) throw Failure("testbench: no result expected");
    auto [request, want] = pending_results.front();
    std::string explanation = explanations.front();
    pending_results.pop_front();
    explanations.pop_front();

    // bound registers are read only where the specification gives them
    uint32_t status = wait_result();
    if (request.kind == AdmitKind::add) model.add_written(request.port);
    wait_by_kind[int(request.kind)] += last_wait;
    longest_wait = std::max(longest_wait, last_wait);
    uint32_t oper   = want.has_bounds ? read(RBT_AD_RES_BOUND_OPER) : 0;
    uint32_t admin  = want.has_bounds && want.has_pending ? read(RBT_AD_RES_BOUND_ADMIN) : 0;
    oper_bounds += want.has_bounds;
    admin_bounds += want.has_bounds && want.has_pending;
    junction_bounds += want.has_bounds && want.junction;
    three_bursts += want.has_bounds && want.has_pending && want.bursts == 3;
    write_ok(RBT_AD_RES_POP, 1);
    reasons[std::min(want.reason, 8)]++;
    if (request.kind == AdmitKind::list) (want.accepted ? list_accepted : list_refused)++;

    bool same_decision = RBT_AD_RES_ACCEPTED(status) == uint32_t(want.accepted);
    if ((status & 0x7FFFFFu) != want.status_image() && explained++ < 3 && !explanation.empty())
      std::printf("model terms before the decision: %s\n", explanation.c_str());
    if (!same_decision && follow_design && request.kind != AdmitKind::list) {
      bool now_held = request.kind == AdmitKind::add && RBT_AD_RES_ACCEPTED(status);
      model.force(request.port, request.handle, now_held ? &request.params : nullptr);
      followed++;
    }
    if ((status & 0x7FFFFFu) != want.status_image())
      fail(format("%s: RES_STATUS %s, expected %s (Interface Specification, section 7.4)",
                  describe(request).c_str(), describe_status(status).c_str(),
                  describe_status(want.status_image()).c_str()),
           "RES_STATUS");
    if (want.has_bounds && oper != bound_image(want.bound_oper))
      fail(format("%s: RES_BOUND_OPER %u, expected %u (section 7.2)", describe(request).c_str(), oper,
                  bound_image(want.bound_oper)),
           "RES_BOUND_OPER");
    if (want.has_bounds && want.has_pending && admin != bound_image(want.bound_admin))
      fail(format("%s: RES_BOUND_ADMIN %u, expected %u (section 7.3)", describe(request).c_str(), admin,
                  bound_image(want.bound_admin)),
           "RES_BOUND_ADMIN");

    if (request.kind == AdmitKind::list) {
      uint32_t list_status = read(RBT_SCH_LIST_STATUS(request.port));
      bool     pending     = list_status & RBT_SCH_STATUS_PENDING;
      bool     refused     = list_status & RBT_SCH_STATUS_REFUSED;
      if (pending != model.pending(request.port) || refused != !want.accepted)
        fail(format("port %d LIST_STATUS 0x%08x after a list change %s, expected pending %d refused %d "
                    "(section 7.5)",
                    request.port, list_status, want.accepted ? "accepted" : "refused",
                    model.pending(request.port), !want.accepted),
             "LIST_STATUS");
      if (want.accepted) check_summary(request.port, true);
    }

    // The registers of the port are read back once no later request on the
    // port waits, because the model has already decided those.
    bool later = false;
    for (const auto& item : pending_results) later = later || item.first.port == request.port;
    if (want.accepted && request.kind != AdmitKind::list && !later) check_class(request.port, request.params.cls);
    return same_decision || (follow_design && request.kind != AdmitKind::list);
  }

  bool collect_all() {
    bool same = true;
    while (!pending_results.empty()) same = collect_one() && same;
    return same;
  }

  void check_class(int port, int cls) {
    uint32_t bound    = read(RBT_AD_BOUND(port, cls));
    uint32_t headroom = read(RBT_AD_HEADROOM(port, cls));
    if (bound != model.bound_register(port, cls)) {
      if (mismatch_counts["BOUND"] + mismatch_counts["BOUND without reservations"] < 6)
        std::printf("model terms now: %s\n", model.explain(port, cls, 0, false).c_str());
      fail(format("BOUND[%d][%d] reads %u, expected %u (section 7.3)", port, cls, bound,
                  model.bound_register(port, cls)),
           model.locked(port) ? "BOUND" : "BOUND without reservations");
    }
    if (headroom != model.headroom_register(port, cls))
      fail(format("HEADROOM[%d][%d] reads %u, expected %u (section 7.4)", port, cls, headroom,
                  model.headroom_register(port, cls)),
           "HEADROOM");
  }

  // Every class of the ports and every handle met since the last sweep.
  // Results must all be collected first.
  void check_state() {
    for (int port : sweep_ports)
      for (int c = 0; c < NUM_CLASSES; c++) check_class(port, c);
    for (int handle : sweep_handles) {
      uint32_t ports = read(RBT_AD_ADMITTED(handle)) & 0xFFu;
      if (ports != model.admitted(handle))
        fail(format("ADMITTED[%d] reads 0x%02x, expected 0x%02x (section 7.4)", handle, ports,
                    model.admitted(handle)),
             "ADMITTED");
    }
    sweep_ports.clear();
    sweep_handles.clear();
  }

  // The analyzer summaries belong to the scheduler. They are compared so that
  // a bound mismatch can be told from a summary mismatch.
  void check_summary(int port, bool admin) {
    if (summary_checks++ >= 16 && summary_checks % 8) return;
    const ListSummary& want = admin ? model.pending_summary(port) : model.oper_summary(port);
    for (int c = 0; c < NUM_CLASSES; c++) {
      uint32_t base = admin ? RBT_SCH_ADMIN_SUM(port, c) : RBT_SCH_OPER_SUM(port, c);
      uint32_t seen[4] = {read(base + RBT_SCH_SUM_CLOSED_MAX), read(base + RBT_SCH_SUM_OPEN_MIN),
                          read(base + RBT_SCH_SUM_LEAD_CLOSED), read(base + RBT_SCH_SUM_TRAIL_CLOSED)};
      uint32_t need[4] = {want.closed_max[c], want.open_min[c], want.lead_closed[c], want.trail_closed[c]};
      if (!std::equal(seen, seen + 4, need))
        fail(format("port %d %s summary class %d reads %u %u %u %u, expected %u %u %u %u (CLOSED_MAX OPEN_MIN "
                    "LEAD_CLOSED TRAIL_CLOSED, section 5.4)",
                    port, admin ? "ADMIN_SUM" : "OPER_SUM", c, seen[0], seen[1], seen[2], seen[3], need[0], need[1],
                    need[2], need[3]),
             "summary");
    }
  }

  // Waits for a pending change to take effect and moves it to oper.
  void wait_swap(int port) {
    uint64_t change = model.change_time(port);
    uint64_t start  = env.cycle;
    while (env.time.ns() < change + 100 || (read(RBT_SCH_LIST_STATUS(port)) & RBT_SCH_STATUS_PENDING)) {
      env.run(64);
      if (env.cycle - start > 4000000)
        throw Failure(format("port %d list change due at %llu ns never took effect", port,
                             (unsigned long long)change));
    }
    model.swap(port);
    uint32_t cycle = read(RBT_SCH_OPER_CYCLE(port));
    if (cycle != model.oper_list(port).cycle)
      fail(format("port %d OPER_CYCLE %u after the change, expected %u", port, cycle, model.oper_list(port).cycle),
           "OPER_CYCLE");
    check_summary(port, false);
  }

  std::deque<std::pair<AdmitRequest, AdmitResult>> pending_results;
  std::deque<std::string>                          explanations;
  std::set<int>                                    sweep_ports;
  std::set<int>                                    sweep_handles;
  std::array<uint32_t, 6>                          request_regs{};
  std::map<std::string, uint64_t>                  mismatch_counts;
  std::string                                      last_decision_error;
  uint64_t                                         summary_checks  = 0;
  uint64_t                                         followed        = 0;
  uint64_t                                         polls           = 0;
  uint64_t                                         oper_bounds     = 0;
  uint64_t                                         admin_bounds    = 0;
  uint64_t                                         junction_bounds = 0;
  uint64_t                                         three_bursts    = 0;
  uint64_t                                         wait_cycles     = 0;
  uint64_t                                         last_wait       = 0;
  uint64_t                                         longest_wait    = 0;
  std::array<uint64_t, 3>                          wait_by_kind{};
  int                                              explained       = 0;
  bool                                             follow_design   = false;
};

}  // namespace tb
