// ============================================================================
// test_admission.cpp : admission tests at the top level
// ============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "admit_bench.h"
#include "admit_model.h"
#include "admit_traffic.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "verilated.h"

namespace tb {

void test_admission_random(Env& env);
void test_admission_directed(Env& env);
void test_admission_latency(Env& env);

namespace {

constexpr uint64_t FIRST_LEAD_NS   = 10000;
constexpr uint64_t SWAP_LEAD_NS    = 20000;
constexpr uint64_t SWAP_GUARD_NS   = 15000;
constexpr uint64_t MIN_INTERVAL_NS = 500;

// The random requests are split over parts that run side by side. The
// harness make include lists one test per part.
constexpr int ADMIT_RANDOM_REQUESTS = 10000;
constexpr int ADMIT_RANDOM_PARTS    = 20;

GateList random_list(std::mt19937_64& rng, uint32_t cycle, uint64_t base) {
  GateList list;
  list.cycle     = cycle;
  list.base      = base;
  list.cycle_ext = static_cast<uint32_t>(rng() % (cycle / 4 + 1));
  for (;;) {
    list.entries.clear();
    int      count = 2 + static_cast<int>(rng() % 7);
    uint64_t total = cycle + (rng() % 3 == 0 ? cycle / 5 : 0) - (rng() % 3 == 0 ? cycle / 5 : 0);
    uint64_t used  = 0;
    for (int i = 0; i < count; i++) {
      GateEntry entry;
      entry.gates = static_cast<uint8_t>(rng());
      entry.gates |= static_cast<uint8_t>(rng());
      if (rng() % 4 == 0) entry.gates = 0xFF;
      entry.op = static_cast<uint8_t>(rng() % 5 == 0 ? 1 + rng() % 2 : 0);
      uint64_t left  = total > used + MIN_INTERVAL_NS ? total - used : MIN_INTERVAL_NS;
      entry.interval = static_cast<uint32_t>(i == count - 1 ? left : MIN_INTERVAL_NS + rng() % (left / 2 + 1));
      used += entry.interval;
      list.entries.push_back(entry);
    }

    // A class that never opens has no defined summary, so such lists are drawn again.
    ListSummary summary = summarize(list);
    bool        usable  = true;
    for (int c = 0; c < NUM_CLASSES; c++) usable = usable && summary.open_min[c] != 0;
    if (usable) return list;
  }
}

uint32_t pick_cycle(std::mt19937_64& rng, int port) {
  static const uint32_t fast[] = {20000, 40000, 50000};
  static const uint32_t slow[] = {100000, 200000, 250000};
  return fast_port(port) ? fast[rng() % 3] : slow[rng() % 3];
}

}  // namespace

// ----------------------------------------------------------------------------
// admission_random_N
// ----------------------------------------------------------------------------
namespace {

void run_random(Env& env, int part) {
  int         requests_wanted = ADMIT_RANDOM_REQUESTS / ADMIT_RANDOM_PARTS;
  const char* count_arg       = env.context->commandArgsPlusMatch("admit_requests=");
  if (count_arg[0]) requests_wanted = std::atoi(count_arg + std::strlen("+admit_requests="));
  if (!count_arg[0] && part < ADMIT_RANDOM_REQUESTS % ADMIT_RANDOM_PARTS) requests_wanted++;
  const int REQUESTS = requests_wanted;

  // Each part draws its own port settings and requests from its own seed.
  uint64_t seed = env.options.seed * 1000003ull + 7919ull * static_cast<uint64_t>(part + 1);
  env.rng.seed(seed);
  env.figure(format("admission_part_of_%d", ADMIT_RANDOM_PARTS), part, "");
  env.figure("admission_seed", static_cast<double>(seed), "");

  AdmitBench bench(env);
  bench.soft = true;
  auto& rng  = env.rng;

  // With +admit_follow the model takes over each differing add or remove
  // decision of the design and the run goes on, to count the mismatches
  // behind the first one. The test still fails.
  bench.follow_design = env.context->commandArgsPlusMatch("admit_follow")[0] != '\0';

  int          requests = 0;
  int          next_new = 0;
  int          port     = 0;
  uint64_t     probes   = 0;
  uint64_t     swaps    = 0;
  bool         same     = true;
  AdmitRequest previous;
  auto settle = [&](size_t keep) {
    while (same && bench.pending_results.size() > keep) same = bench.collect_one();
    return same;
  };

  env.reset();
  bench.restart();

  // port settings
  std::array<bool, NUM_PORTS>    gated{};
  std::array<uint32_t, NUM_PORTS> cycle{};
  for (int p = 0; p < NUM_PORTS; p++) {
    gated[p] = p == 0 || p == 3 || (p != 1 && p != 2 && rng() % 2);
    if (rng() % 2) {
      for (int c = 0; c < NUM_CLASSES; c++) bench.set_qmax_sdu(p, c, 64 + static_cast<uint32_t>(rng() % 1455));
    }
    uint8_t map = 0xFF;
    if (rng() % 3) map = static_cast<uint8_t>(0xFFu << (1 + rng() % 6));
    if (rng() % 5 == 0) map = static_cast<uint8_t>(rng());
    bench.set_express_map(p, map);
    if (rng() % 2) bench.set_residue(p, 60 + static_cast<uint32_t>(rng() % 300));
    if (!gated[p] && rng() % 5) bench.set_ungated_cycle(p, 20000 + static_cast<uint32_t>(rng() % 2000000));

    int     lowest   = 2 + static_cast<int>(rng() % 5);
    uint8_t reserved = static_cast<uint8_t>(0xFFu << lowest);
    if (rng() % 3 == 0) reserved &= static_cast<uint8_t>(~(1u << (lowest + 1 + rng() % (7 - lowest))));
    reserved |= static_cast<uint8_t>(1u << lowest);
    bench.set_classes(p, reserved, static_cast<int>(rng() % lowest));
    if (rng() % 10 < 3) bench.set_shaper(p, 0, static_cast<int>(rng() % 7), true);
  }

  // first lists
  uint64_t now = env.time.ns();
  for (int p = 0; p < NUM_PORTS; p++) {
    if (!gated[p]) continue;
    cycle[p] = pick_cycle(rng, p);
    bench.program_list(p, random_list(rng, cycle[p], now + FIRST_LEAD_NS));
    bench.request_change(p);
  }
  bench.collect_all();
  for (int p = 0; p < NUM_PORTS; p++)
    if (gated[p]) bench.wait_swap(p);
  bench.check_state();

  // Requests run through the queue without a break. Up to four wait in the
  // design while the testbench writes the next one, and the oldest result
  // is collected when the pipe is full. Settings, list changes and swaps
  // wait until the pipe is empty.
  while (requests < REQUESTS && same) {
    // let a change that is nearly due take effect first
    now = env.time.ns();
    for (int p = 0; p < NUM_PORTS && same; p++) {
      if (!bench.model.pending(p) || bench.model.change_time(p) > now + SWAP_GUARD_NS) continue;
      if (!settle(0)) break;
      bench.wait_swap(p);
      swaps++;
      now = env.time.ns();
    }

    // ports with a pending list are drawn more often
    if (rng() % 10 < 5) port = static_cast<int>(rng() % NUM_PORTS);
    if (rng() % 4 == 0)
      for (int p = 0; p < NUM_PORTS; p++)
        if (bench.model.pending(p)) port = p;
    int roll = static_cast<int>(rng() % 100);

    // list change
    if (roll < 1 && gated[port] && !bench.model.pending(port)) {
      if (!settle(0)) break;
      uint32_t new_cycle = rng() % 5 == 0 ? pick_cycle(rng, port) : bench.model.oper_list(port).cycle;
      uint64_t base      = env.time.ns() + SWAP_LEAD_NS + rng() % 200000;
      bench.program_list(port, random_list(rng, new_cycle, base));
      bench.request_change(port);
      requests++;
      settle(0);
      continue;
    }

    // locked settings
    if (roll < 2) {
      if (!settle(0)) break;
      probes++;
      int which = static_cast<int>(rng() % 5);
      // A locked setting that the design takes anyway is copied into the
      // model, so that one missing lock does not spoil every later bound.
      if (bench.model.locked(port)) {
        int cls = static_cast<int>(rng() % 8);
        switch (which) {
          case 0:
            if (!bench.write_refused(RBT_SCH_QMAX_SDU(port, cls), 700, "QMAX_SDU while reserved"))
              bench.model.set_qmax_sdu(port, cls, 700);
            break;
          case 1:
            if (!bench.write_refused(RBT_SCH_EXPRESS_MAP(port), 0x0F, "EXPRESS_MAP while reserved"))
              bench.model.set_express_map(port, 0x0F);
            break;
          case 2:
            if (!bench.write_refused(RBT_AD_RESIDUE(port), 200, "RESIDUE while reserved"))
              bench.model.set_residue(port, 200);
            if (!bench.write_refused(RBT_AD_UNGATED_CYCLE(port), 30000, "UNGATED_CYCLE while reserved"))
              bench.model.set_ungated_cycle(port, 30000);
            break;
          case 3:
            if (!bench.write_refused(RBT_BUF_PORT_BE_CLASS(port), 0, "PORT_BE_CLASS while reserved"))
              bench.model.set_be_class(port, 0);
            break;
          default:
            if (!bench.write_refused(RBT_BUF_RESERVED_CLASSES(port), 0xFF, "RESERVED_CLASSES while reserved"))
              bench.model.set_reserved_classes(port, 0xFF);
            break;
        }
      } else {
        switch (which) {
          case 0: bench.set_qmax_sdu(port, static_cast<int>(rng() % 8), 64 + static_cast<uint32_t>(rng() % 1455)); break;
          case 1: bench.set_express_map(port, static_cast<uint8_t>(0xFFu << (rng() % 7))); break;
          case 2:
            bench.set_residue(port, 60 + static_cast<uint32_t>(rng() % 300));
            bench.set_ungated_cycle(port, 20000 + static_cast<uint32_t>(rng() % 2000000));
            break;
          default: {
            int lowest = 2 + static_cast<int>(rng() % 5);
            bench.set_classes(port, static_cast<uint8_t>(0xFFu << lowest), static_cast<int>(rng() % lowest));
            break;
          }
        }
      }
      continue;
    }

    // one request, often on the port of the one before and often the
    // handle of the one before taken to a second port
    AdmitRequest request;
    request.port = port;
    const auto& held = bench.model.reservations(port);

    if (requests && previous.kind == AdmitKind::add && rng() % 10 < 3) {
      request        = previous;
      request.port   = (previous.port + 1 + static_cast<int>(rng() % (NUM_PORTS - 1))) % NUM_PORTS;
      request.flip   = false;
    } else if (rng() % 100 < 18) {
      request.kind = AdmitKind::remove;
      if (!held.empty() && rng() % 10) {
        auto item          = std::next(held.begin(), static_cast<long>(rng() % held.size()));
        request.handle     = item->first;
        request.params     = item->second;
      } else {
        request.handle     = static_cast<int>(rng() % 1024);
        request.params.cls = static_cast<int>(rng() % 8);
      }
    } else {
      request.kind  = AdmitKind::add;
      request.flip  = rng() % 8 == 0;
      int choice    = static_cast<int>(rng() % 100);
      int other     = -1;
      for (int tries = 0; tries < 8 && other < 0; tries++) {
        int q = static_cast<int>(rng() % NUM_PORTS);
        if (q != port && !bench.model.reservations(q).empty()) {
          auto item = std::next(bench.model.reservations(q).begin(),
                                static_cast<long>(rng() % bench.model.reservations(q).size()));
          if (!held.count(item->first)) other = item->first;
        }
      }

      if (choice < 25 && other >= 0) {
        // second port of a handle
        request.handle = other;
        request.params = *bench.model.params_of(other);
        if (rng() % 10 == 0) request.params.budget += 1 + static_cast<uint32_t>(rng() % 1000);
      } else if (choice < 30 && !held.empty()) {
        auto item      = std::next(held.begin(), static_cast<long>(rng() % held.size()));
        request.handle = item->first;
        request.params = item->second;
      } else {
        do request.handle = next_new++ % 1024;
        while (bench.model.has_any(request.handle));

        Reservation& params = request.params;
        params.cls          = static_cast<int>(rng() % 8);
        for (int tries = 0; tries < 16 && rng() % 5 && !((bench.model.reserved_classes(port) >> params.cls) & 1); tries++)
          params.cls = static_cast<int>(rng() % 8);
        params.max_frame = rng() % 20 == 0 ? 20 + static_cast<uint32_t>(rng() % 40)
                                           : 64 + static_cast<uint32_t>(rng() % 1459);
        params.fpi       = rng() % 50 == 0 ? 0 : 1 + static_cast<uint32_t>(rng() % 4);
        if (rng() % 50 == 0) params.fpi = 5 + static_cast<uint32_t>(rng() % 60);
        params.acc_lat = static_cast<uint32_t>(rng() % 2000000);

        // Budgets are spread around the bound the request would get, so
        // that roughly one in four misses its own budget.
        uint64_t extra = uint64_t(params.fpi) * bench.model.wire(port, params.max_frame);
        uint64_t bound = bench.model.bounds(port, params.cls, extra).larger();
        if (bound == INFINITE_BOUND || bound > 200000000) bound = 200000000;
        params.budget = static_cast<uint32_t>(params.acc_lat + bound * (70 + rng() % 180) / 100);
      }
    }
    if (!settle(3)) break;
    bench.push(request);
    previous = request;
    requests++;
    if (requests % 200 == 0 && settle(0)) bench.check_state();
  }
  settle(0);
  bench.check_state();

  env.figure("admission_requests", requests, "requests");
  env.figure("admission_swaps", static_cast<double>(swaps), "changes");
  env.figure("admission_lock_probes", static_cast<double>(probes), "writes");
  for (int reason = 0; reason <= 8; reason++)
    env.figure("admission_reason_" + reason_name(reason), static_cast<double>(bench.reasons[reason]), "results");
  for (const auto& [kind, count] : bench.mismatch_counts)
    env.figure("mismatches " + kind, static_cast<double>(count), "registers");
  env.figure("admission_oper_bounds", static_cast<double>(bench.oper_bounds), "compared");
  env.figure("admission_admin_bounds", static_cast<double>(bench.admin_bounds), "compared");
  env.figure("admission_junction_larger", static_cast<double>(bench.junction_bounds), "compared");
  env.figure("admission_junction_three_bursts", static_cast<double>(bench.three_bursts), "compared");
  env.figure("admission_followed", static_cast<double>(bench.followed), "decisions");
  env.figure("register_accesses", static_cast<double>(env.axil.accesses), "accesses");
  env.figure("result_polls", static_cast<double>(bench.polls), "reads");
  env.figure("result_wait", static_cast<double>(bench.wait_cycles), "cycles");
  env.figure("result_wait_add", static_cast<double>(bench.wait_by_kind[0]), "cycles");
  env.figure("result_wait_remove", static_cast<double>(bench.wait_by_kind[1]), "cycles");
  env.figure("result_wait_longest", static_cast<double>(bench.longest_wait), "cycles");
  env.figure("cycles_per_request", static_cast<double>(env.cycle) / std::max(requests, 1), "cycles");

  if (requests < REQUESTS) std::printf("stopped at: %s\n", bench.last_decision_error.c_str());
  if (bench.followed)
    throw Failure(format("%llu decisions differ from the model (%zu mismatches, first: %s)",
                         (unsigned long long)bench.followed, bench.errors.size(), bench.errors.front().c_str()));
  if (requests < REQUESTS)
    throw Failure(format("decision differs from the model after %d requests: %s", requests,
                         bench.last_decision_error.c_str()));
  if (!bench.errors.empty())
    throw Failure(format("%zu mismatches against the model, first: %s", bench.errors.size(),
                         bench.errors.front().c_str()));
}

}  // namespace

// The part is the number at the end of the test name.
void test_admission_random(Env& env) {
  const std::string& name   = env.options.test;
  size_t             digits = name.find_last_not_of("0123456789") + 1;
  if (digits == name.size()) throw Failure(format("testbench: test name %s has no part number", name.c_str()));
  int part = std::atoi(name.c_str() + digits);
  if (part >= ADMIT_RANDOM_PARTS)
    throw Failure(format("testbench: part %d of %d admission parts", part, ADMIT_RANDOM_PARTS));

  auto started = std::chrono::steady_clock::now();
  auto report  = [&] {
    std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
    env.figure("cycles", static_cast<double>(env.cycle), "cycles");
    env.figure("wall_time", wall.count(), "s");
  };
  try {
    run_random(env, part);
  } catch (const Failure&) {
    report();
    throw;
  }
  report();
}

// ----------------------------------------------------------------------------
// admission_directed
// ----------------------------------------------------------------------------
namespace {

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

// Hand-worked values guard the model itself.
void check_model(uint64_t model_value, uint64_t hand_value, const char* what) {
  check(model_value == hand_value, format("model: %s is %llu, worked by hand %llu", what,
                                          (unsigned long long)model_value, (unsigned long long)hand_value));
}

uint32_t queued(AdmitBench& bench) { return RBT_AD_RES_QUEUED(bench.read(RBT_AD_RES_STATUS)); }

// Leaves eight results in the result FIFO, so that later requests wait in
// the request queue.
void fill_results(AdmitBench& bench, int port, int first_handle) {
  for (int i = 0; i < 8; i++) {
    bench.push(remove_request(first_handle + i, port, 7));
    bench.env.run(200);
  }
  check(queued(bench) == 0, "eight removals still queued after 1,600 cycles");
}

// stream table
struct TableKey {
  uint64_t mac;
  uint16_t vid;
};

int table_command(AdmitBench& bench, const TableKey& key, uint32_t command, uint32_t entry = 0) {
  bench.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(key.mac));
  bench.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(key.mac >> 32, key.vid, RBT_ST_KIND_DA));
  if (command == RBT_ST_CMD_INSERT) bench.write_ok(RBT_ST_ENTRY, entry);
  return bench.write(RBT_ST_CMD, command);
}

uint32_t table_result(AdmitBench& bench) { return RBT_ST_RESULT(bench.read(RBT_ST_CMD_STATUS)); }

void wait_copy(AdmitBench& bench) {
  uint64_t start = bench.env.cycle;
  while (bench.read(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
    check(bench.env.cycle - start < 100000, "stream table copy never finished");
}

void expect_lookup(AdmitBench& bench, const TableKey& key, uint32_t command, bool found, int handle,
                   const char* what) {
  int resp = table_command(bench, key, command);
  check(resp == RESP_OKAY, format("%s: lookup answered %d", what, resp));
  uint32_t result = table_result(bench);
  check(result == (found ? RBT_ST_OK : RBT_ST_NOT_FOUND),
        format("%s: result %u, expected %s", what, result, found ? "OK" : "NOT_FOUND"));
  if (found) {
    uint32_t entry = bench.read(RBT_ST_ENTRY) & 0x3FFu;
    check(entry == uint32_t(handle), format("%s: handle %u, expected %d", what, entry, handle));
  }
}

GateList two_entry_list(uint64_t base, uint32_t cycle, uint8_t first_gates, uint32_t first, uint8_t second_gates,
                        uint32_t second) {
  GateList list;
  list.base  = base;
  list.cycle = cycle;
  list.entries.push_back({first_gates, 0, first});
  list.entries.push_back({second_gates, 0, second});
  return list;
}

void start_list(AdmitBench& bench, int port, const GateList& list) {
  bench.program_list(port, list);
  bench.request_change(port);
  bench.collect_all();
  bench.wait_swap(port);
}

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
// R3: shadow writes refused while a flipping request waits, flip on accept,
// restore on refusal, then an unrelated flip
void case_flip_flag(AdmitBench& bench) {
  const TableKey first  = {0x02000000AA01ull, 10};
  const TableKey second = {0x02000000AA02ull, 10};
  bench.set_classes(2, 0x80, 0);

  fill_results(bench, 2, 900);
  check(table_command(bench, first, RBT_ST_CMD_INSERT, RBT_ST_ENTRY_VAL(10, 0x04)) == RESP_OKAY,
        "INSERT with no request queued answered SLVERR");
  expect_lookup(bench, first, RBT_ST_CMD_READ_ACTIVE, false, 0, "staged key before the flip");

  bench.push(add_request(10, 2, 7, 200, 1, 0, 10000000, true));
  bench.env.run(200);
  check(queued(bench) == 1, format("RES_STATUS shows %u requests queued behind a full result FIFO, expected 1",
                                   queued(bench)));

  int resp = table_command(bench, second, RBT_ST_CMD_INSERT, RBT_ST_ENTRY_VAL(11, 0x04));
  check(resp == RESP_SLVERR, "INSERT while a flipping request is queued answered OKAY (section 6.3)");
  check(table_result(bench) == RBT_ST_REFUSED,
        format("CMD_STATUS result %u after a refused INSERT, expected REFUSED", table_result(bench)));
  check(table_command(bench, first, RBT_ST_CMD_DELETE) == RESP_SLVERR,
        "DELETE while a flipping request is queued answered OKAY (section 6.3)");
  check(bench.write(RBT_ST_CMD, RBT_ST_CMD_FLIP) == RESP_SLVERR,
        "FLIP while a flipping request is queued answered OKAY (section 6.3)");
  expect_lookup(bench, first, RBT_ST_CMD_READ_SHADOW, true, 10, "READ_SHADOW while a flip is queued");

  bench.collect_all();
  wait_copy(bench);
  expect_lookup(bench, first, RBT_ST_CMD_READ_ACTIVE, true, 10, "staged key after the accepted flip");
  expect_lookup(bench, second, RBT_ST_CMD_READ_SHADOW, false, 0, "refused INSERT left no key");

  // refused flip restores the shadow bank
  check(table_command(bench, second, RBT_ST_CMD_INSERT, RBT_ST_ENTRY_VAL(11, 0x04)) == RESP_OKAY,
        "INSERT after the flip answered SLVERR");
  bench.push(add_request(11, 2, 7, 200, 1, 0, 1000, true));
  bench.collect_all();
  wait_copy(bench);
  expect_lookup(bench, second, RBT_ST_CMD_READ_SHADOW, false, 0, "key of a refused flip after restore (section 7.6)");
  expect_lookup(bench, first, RBT_ST_CMD_READ_SHADOW, true, 10, "key of the accepted flip after restore");
  expect_lookup(bench, second, RBT_ST_CMD_READ_ACTIVE, false, 0, "key of a refused flip in the active bank");

  check(bench.write(RBT_ST_CMD, RBT_ST_CMD_FLIP) == RESP_OKAY, "FLIP with nothing queued answered SLVERR");
  wait_copy(bench);
  expect_lookup(bench, second, RBT_ST_CMD_READ_ACTIVE, false, 0, "key of a refused flip after a later FLIP");
  expect_lookup(bench, first, RBT_ST_CMD_READ_ACTIVE, true, 10, "key of the accepted flip after a later FLIP");
  bench.check_state();
}

// R4: a swap whose junction closes the class for a whole cycle
void case_junction(AdmitBench& bench) {
  const int port = 6;
  bench.set_classes(port, 0x80, 0);
  start_list(bench, port, two_entry_list(bench.env.time.ns() + SWAP_LEAD_NS, 1000000, 0xFF, 500000, 0x7F, 500000));

  check_model(bench.model.bounds(port, 7, bench.model.wire(port, 200)).oper, 5418320, "oper bound of R4");
  bench.push(add_request(20, port, 7, 200, 1, 0, 6000000));
  bench.collect_all();

  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 1000000, 0x7F, 500000, 0xFF, 500000));
  bench.request_change(port);
  bench.collect_all();
  check(!bench.model.pending(port), "model: R4 swap accepted");

  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 1000000, 0xFF, 500000, 0x7F, 500000));
  bench.request_change(port);
  bench.collect_all();
  BoundParts parts = bench.model.bounds(port, 7, 0);
  check_model(parts.junction, 5418320, "junction bound of the repeated list");
  bench.push(add_request(21, port, 7, 100, 1, 0, 6000000));
  bench.collect_all();
  bench.check_state();
}

// R7: Block of an express class is the residue plus lower express frames
void case_express_residue(AdmitBench& bench) {
  const int port = 3;
  bench.set_express_map(port, 0xC0);
  bench.set_classes(port, 0xC0, 0);
  uint64_t hand = bench.env.preempt_en ? 183360 : 170000;
  check_model(bench.model.bounds(port, 7, bench.model.wire(port, 200)).oper, hand, "class 7 bound of R7");
  bench.push(add_request(30, port, 7, 200, 1, 0, 10000000));
  bench.push(add_request(31, port, 6, 1000, 2, 0, 10000000));
  bench.collect_all();
  bench.check_state();

  // an express class 0 waits for the residue too
  const int other = 2;
  bench.set_express_map(other, 0xC1);
  bench.set_classes(other, 0xC0, 0);
  bench.push(add_request(32, other, 7, 200, 1, 0, 10000000));
  bench.collect_all();
  check_model(bench.model.bounds(other, 0, 0).oper, bench.env.preempt_en ? 59200 : 45840, "class 0 bound of R7");
  bench.check_state();
}

// R8: shaped classes and the settings locked by a reservation
void case_shaped(AdmitBench& bench) {
  const int port = 4;
  bench.set_classes(port, 0xF0, 1);
  bench.set_shaper(port, 0, 5, true);
  bench.push(add_request(40, port, 5, 300, 1, 0, 10000000));
  bench.push(add_request(41, port, 4, 300, 1, 0, 10000000));
  bench.push(add_request(42, port, 1, 300, 1, 0, 10000000));
  bench.push(add_request(43, port, 6, 300, 0, 0, 10000000));
  bench.collect_all();
  bench.push(add_request(44, port, 3, 300, 1, 0, 10000000));
  bench.push(add_request(45, port, 6, 300, 1, 0, 10000000));
  bench.collect_all();
  check(bench.model.locked(port), "model: R8 class 6 refused");

  bench.write_refused(RBT_SCH_CBS_CFG(port, 0), 0, "CBS0_CFG while reserved (section 6.7)");
  bench.write_refused(RBT_SCH_CBS_IDLE(port, 0), 100, "CBS0_IDLE while reserved (section 6.7)");
  bench.write_refused(RBT_SCH_CBS_CFG(port, 1), 7u | 1u << 8, "CBS1_CFG while reserved (section 6.7)");
  bench.write_refused(RBT_SCH_EXPRESS_MAP(port), 0x80, "EXPRESS_MAP while reserved (section 6.7)");
  bench.write_refused(RBT_SCH_QMAX_SDU(port, 2), 500, "QMAX_SDU while reserved (section 6.7)");
  bench.write_refused(RBT_AD_RESIDUE(port), 300, "RESIDUE while reserved (section 6.9)");
  bench.write_refused(RBT_AD_UNGATED_CYCLE(port), 5000, "UNGATED_CYCLE while reserved (section 6.9)");
  bench.write_refused(RBT_BUF_PORT_BE_CLASS(port), 0, "PORT_BE_CLASS while reserved (section 6.6)");
  bench.write_refused(RBT_BUF_RESERVED_CLASSES(port), 0xFF, "RESERVED_CLASSES while reserved (section 6.6)");
  check((bench.read(RBT_SCH_CBS_CFG(port, 0)) & 0x107u) == (5u | 1u << 8), "CBS0_CFG changed by a refused write");
  check(bench.read(RBT_SCH_QMAX_SDU(port, 2)) == 1518, "QMAX_SDU changed by a refused write");
  check(bench.read(RBT_BUF_RESERVED_CLASSES(port)) == 0xF0, "RESERVED_CLASSES changed by a refused write");

  bench.push(remove_request(45, port, 6));
  bench.collect_all();
  check(bench.write(RBT_SCH_CBS_CFG(port, 0), 0) == RESP_OKAY, "CBS0_CFG refused after the last removal");
  bench.model.set_shaper(port, 0, 5, false);
  bench.push(add_request(46, port, 5, 300, 1, 0, 10000000));
  bench.collect_all();
  bench.check_state();
}

// R11: another cycle time is refused, the same cycle time accepted
void case_cycle(AdmitBench& bench) {
  const int port = 5;
  bench.set_classes(port, 0x80, 0);
  start_list(bench, port, two_entry_list(bench.env.time.ns() + SWAP_LEAD_NS, 250000, 0xFF, 200000, 0x7F, 50000));
  bench.push(add_request(50, port, 7, 200, 1, 0, 5000000));
  bench.collect_all();

  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 1000000, 0xFF, 970000, 0x7F, 30000));
  bench.request_change(port);
  bench.collect_all();
  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 250000, 0xFF, 220000, 0x7F, 30000));
  bench.request_change(port);
  bench.collect_all();
  check_model(bench.model.bounds(port, 7, 0).junction, 918320, "junction bound of R11");
  bench.check_state();
  bench.push(add_request(51, port, 7, 500, 1, 0, 5000000));
  bench.collect_all();
  bench.check_state();
}

// S5: the closed run adds a guard band and a second Block
void case_second_block(AdmitBench& bench) {
  const int port = 7;
  bench.set_classes(port, 0x80, 0);
  start_list(bench, port, two_entry_list(bench.env.time.ns() + SWAP_LEAD_NS, 100000, 0x7F, 30000, 0xFF, 70000));
  check_model(bench.model.bounds(port, 7, bench.model.wire(port, 200)).oper, 718320, "bound of S5");
  bench.push(add_request(60, port, 7, 200, 1, 0, 10000000));
  bench.collect_all();
  bench.check_state();
}

// Requests on one port queued back to back, each checked after the other
void case_same_port(AdmitBench& bench) {
  const int port = 1;
  bench.set_classes(port, 0x80, 0);
  check_model(bench.model.bounds(port, 7, 10 * bench.model.wire(port, 1500)).oper, 266256, "bound of the first");

  bench.push(add_request(70, port, 7, 1500, 10, 0, 1000000));
  bench.push(add_request(71, port, 7, 100, 1, 0, 100000));
  check_model(bench.model.bounds(port, 7, bench.model.wire(port, 100)).oper, 268240, "bound of the second");
  bench.collect_all();

  bench.push(remove_request(70, port, 7));
  bench.push(add_request(72, port, 7, 1500, 10, 0, 266756));
  bench.push(add_request(73, port, 7, 100, 1, 0, 10000000));
  bench.collect_all();
  check(!bench.model.admitted(73), "model: second request of the pair accepted");
  bench.check_state();
}

// Admission registers after reset
void case_reset_values(AdmitBench& bench) {
  uint32_t delay = bench.read(RBT_AD_BRIDGE_DELAY);
  check(delay == AdmitModel::BRIDGE_DELAY, format("BRIDGE_DELAY reads %u, expected %llu", delay,
                                                  (unsigned long long)AdmitModel::BRIDGE_DELAY));
  uint32_t status = bench.read(RBT_AD_RES_STATUS);
  check(status == 0, format("RES_STATUS reads 0x%08x after reset, expected 0", status));
  for (int p = 0; p < NUM_PORTS; p++) {
    uint32_t residue = bench.read(RBT_AD_RESIDUE(p)) & 0x7FFu;
    check(residue == 143, format("RESIDUE[%d] reads %u after reset, expected 143", p, residue));
    uint32_t ungated = bench.read(RBT_AD_UNGATED_CYCLE(p));
    check(ungated == 0, format("UNGATED_CYCLE[%d] reads %u after reset, expected 0", p, ungated));
    bench.sweep_ports.insert(p);
  }
  for (int h = 0; h < 1024; h += 97) bench.sweep_handles.insert(h);
  bench.check_state();

  // Without gate control and an ungated cycle, no add has a cycle to count in.
  bench.set_classes(2, 0x80, 0);
  bench.push(add_request(5, 2, 7, 200, 1, 0, 10000000));
  check(bench.pending_results.back().second.reason == RBT_AD_INFINITE_BW,
        "model: add on an ungated port with UNGATED_CYCLE 0 not refused as INFINITE");
  bench.collect_all();
  bench.check_state();
}

// Request queue full, result FIFO order and the interrupt
void case_queue_full(AdmitBench& bench) {
  const int port = 0;
  bench.set_classes(port, 0xC0, 1);
  bench.write_ok(RBT_IRQ_STATUS, 0x1F);
  bench.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_ADMIT);
  fill_results(bench, port, 100);
  uint32_t irq = bench.read(RBT_IRQ_STATUS);
  check(irq & RBT_IRQ_ADMIT, format("IRQ_STATUS 0x%02x after results, ADMIT not set", irq));
  check(bench.env.top_irq(), "o_irq low with ADMIT set and enabled");

  bench.push(add_request(200, port, 7, 300, 1, 0, 10000000));
  bench.push(add_request(201, port, 3, 300, 1, 0, 10000000));
  bench.push(add_request(202, port, 6, 300, 1, 0, 10));
  bench.push(add_request(200, port, 7, 300, 1, 0, 10000000));
  bench.env.run(200);
  check(queued(bench) == 4, format("RES_STATUS shows %u requests queued, expected 4", queued(bench)));
  int resp = bench.push_resp(add_request(203, port, 6, 300, 1, 0, 10000000));
  check(resp == RESP_SLVERR, "fifth queued request answered OKAY (section 6.9)");

  bench.collect_all();
  uint32_t status = bench.read(RBT_AD_RES_STATUS);
  check(!RBT_AD_RES_VALID(status), format("a result is left after the last one: %s", describe_status(status).c_str()));
  check(bench.read(RBT_AD_ADMITTED(203)) == 0, "the refused fifth request was admitted");
  bench.write_ok(RBT_IRQ_STATUS, RBT_IRQ_ADMIT);
  check(!(bench.read(RBT_IRQ_STATUS) & RBT_IRQ_ADMIT), "IRQ_STATUS ADMIT not cleared by a write of one");
  bench.check_state();
}

// Least headroom rescan on removal
void case_rescan(AdmitBench& bench) {
  const int port = 2;
  bench.set_classes(port, 0xC0, 0);
  bench.push(add_request(80, port, 7, 200, 1, 100000, 2100000));
  bench.push(add_request(81, port, 7, 200, 1, 0, 1000000));
  bench.push(add_request(82, port, 6, 200, 1, 0, 3000000));
  bench.collect_all();
  bench.check_state();
  bench.push(remove_request(81, port, 7));
  bench.collect_all();
  bench.check_state();
  bench.push(remove_request(80, port, 7));
  bench.push(remove_request(80, port, 7));
  bench.collect_all();
  bench.check_state();
}

// A junction longer than the oper cycle counts three bursts
void case_three_bursts(AdmitBench& bench) {
  const int port = 1;
  bench.set_classes(port, 0x80, 0);
  GateList first = two_entry_list(bench.env.time.ns() + SWAP_LEAD_NS, 100000, 0xFF, 10000, 0x7F, 90000);
  first.cycle_ext = 20000;
  start_list(bench, port, first);
  bench.push(add_request(95, port, 7, 200, 1, 0, 10000000));
  bench.collect_all();

  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 100000, 0x7F, 30000, 0xFF, 70000));
  bench.request_change(port);
  bench.collect_all();
  BoundParts parts = bench.model.bounds(port, 7, 0);
  check_model(parts.bursts, 3, "bursts of the junction");
  check_model(parts.junction, 1452624, "junction bound with three bursts");
  check_model(parts.admin, 350832, "admin bound");
  bench.push(add_request(96, port, 7, 100, 1, 0, 10000000));
  bench.collect_all();
  bench.check_state();
}

// An accepted list change on a port without reservations sets BOUND
void case_list_change_bound(AdmitBench& bench) {
  const int port = 5;
  bench.set_classes(port, 0x80, 0);
  start_list(bench, port, two_entry_list(bench.env.time.ns() + SWAP_LEAD_NS, 250000, 0xFF, 200000, 0x7F, 50000));
  bench.program_list(port, two_entry_list(bench.env.time.ns() + 5000000, 250000, 0x3F, 100000, 0xFF, 150000));
  bench.request_change(port);
  bench.collect_all();
  bench.check_state();
}

// A finite bound past 32 bits
void case_saturation(AdmitBench& bench) {
  const int port = 4;
  bench.set_classes(port, 0x80, 0);
  bench.set_ungated_cycle(port, 0xFFFFFFFFu);
  bench.push(add_request(90, port, 7, 1522, 65535, 0, 0xF0000000u));
  bench.collect_all();
  bench.check_state();
}

}  // namespace

constexpr uint32_t DIRECTED_UNGATED_CYCLE_NS = 1000000;

void test_admission_directed(Env& env) {
  struct Case {
    const char* name;
    void (*run)(AdmitBench&);
  };
  static const Case cases[] = {
      {"reset_values", case_reset_values},
      {"flip_flag", case_flip_flag},
      {"junction", case_junction},
      {"three_bursts", case_three_bursts},
      {"express_residue", case_express_residue},
      {"shaped", case_shaped},
      {"cycle_change", case_cycle},
      {"second_block", case_second_block},
      {"same_port_commit", case_same_port},
      {"queue_full_order", case_queue_full},
      {"headroom_rescan", case_rescan},
      {"list_change_bound", case_list_change_bound},
      {"saturation", case_saturation},
  };

  std::vector<std::string> failed;
  for (const Case& item : cases) {
    // Register mismatches are listed and the case goes on. Any other failed
    // check ends the case.
    env.reset();
    AdmitBench bench(env);
    bench.soft = true;
    std::printf("case %s\n", item.name);

    // Ports without gate control count FPI in a 1 ms cycle, long enough for
    // two bursts in every case, except where a case shows the reset value.
    if (std::string(item.name) != "reset_values")
      for (int p = 0; p < NUM_PORTS; p++) bench.set_ungated_cycle(p, DIRECTED_UNGATED_CYCLE_NS);
    try {
      item.run(bench);
      if (bench.errors.empty()) std::printf("case %-18s passed\n", item.name);
    } catch (const Failure& failure) {
      bench.errors.push_back(failure.what());
      std::printf("mismatch: %s\n", failure.what());
    }
    if (!bench.errors.empty()) {
      std::printf("case %-18s FAILED with %zu mismatches\n", item.name, bench.errors.size());
      failed.push_back(item.name);
    }
    std::fflush(stdout);
  }
  if (!failed.empty()) {
    std::string names;
    for (const auto& name : failed) names += " " + name;
    throw Failure(format("%zu of %zu cases failed:%s", failed.size(), std::size(cases), names.c_str()));
  }
}

// ----------------------------------------------------------------------------
// admission_latency
// ----------------------------------------------------------------------------
namespace {

constexpr uint32_t LATENCY_CYCLE_NS  = 25000;
constexpr int      LATENCY_FAST_PORT = 1;
constexpr int      LATENCY_SLOW_PORT = 4;
constexpr uint64_t QUIET_LIMIT       = 200000;
constexpr int      LATENCY_PARTS     = 3;

// Admitted streams of both egress ports, and one class 7 stream whose
// request is refused, so that its copies are demoted beside the others.
// Fields: handle, ingress, mask, class, maximum frame, frames per interval.
std::vector<TrafficStream> latency_streams() {
  const int table[][6] = {
      {1, 0, 0x02, 7, 300, 2},  {2, 2, 0x12, 6, 600, 1}, {3, 7, 0x10, 7, 200, 2},
      {4, 0, 0x10, 6, 1000, 1}, {5, 3, 0x02, 7, 128, 3}, {6, 5, 0x10, 7, 300, 1},
  };
  std::vector<TrafficStream> streams;
  for (const auto& row : table) {
    TrafficStream stream;
    stream.handle    = row[0];
    stream.ingress   = row[1];
    stream.mask      = static_cast<uint8_t>(row[2]);
    stream.cls       = row[3];
    stream.max_frame = static_cast<uint32_t>(row[4]);
    stream.fpi       = static_cast<uint32_t>(row[5]);
    streams.push_back(stream);
  }
  return streams;
}

// Best-effort sources: three ports overload port 1 and two ports port 4.
const std::array<uint8_t, NUM_PORTS> LATENCY_BE_MASK = {0x02, 0x00, 0x02, 0x02, 0x00, 0x10, 0x10, 0x00};
const std::array<int, NUM_PORTS>     LATENCY_BE_PCP  = {0, 0, 0, 0, 0, 1, 1, 0};

class LatencyBench {
 public:
  LatencyBench(Env& environment, AdmitBench& admit) : env(environment), bench(admit), traffic(environment) {
    traffic.streams      = latency_streams();
    traffic.cycle_ns     = LATENCY_CYCLE_NS;
    traffic.plan_lead_ns = LATENCY_CYCLE_NS;
    traffic.best_effort  = [](int port, FrameSpec& spec) {
      if (!LATENCY_BE_MASK[port]) return false;
      spec.da = 0x02000000BE00ull | static_cast<uint64_t>(port);
      return true;
    };
  }

  Env&         env;
  AdmitBench&  bench;
  AdmitTraffic traffic;

  // The bound in force is the BOUND register after the last decision, which
  // the register sweep has compared with the model.
  void take_bounds() {
    bench.check_state();
    for (int port : {LATENCY_FAST_PORT, LATENCY_SLOW_PORT})
      for (int c = 0; c < NUM_CLASSES; c++) traffic.set_bound(port, c, bench.read(RBT_AD_BOUND(port, c)));
    for (const TrafficStream& stream : traffic.streams)
      env.model.admitted_ports[stream.handle] = bench.model.admitted(stream.handle);
  }

  void step(bool streams_on) {
    traffic.streams_on = streams_on;
    traffic.poll();
    env.tick();
  }

  // Stream traffic for a number of list cycles, then until every checked
  // copy has left. Best effort goes on throughout.
  void traffic_cycles(int cycles) {
    uint64_t now       = env.time.ns();
    uint64_t& next     = traffic.next_cycle;
    next               = (now - traffic.grid_ns) / LATENCY_CYCLE_NS + 1;
    // The first burst is planned after a best-effort frame already on the
    // way in can end (12.4 us at 1 Gb/s), so that the burst enters on time.
    if (traffic.grid_ns + next * LATENCY_CYCLE_NS < now + 13000) next++;
    uint64_t end = traffic.grid_ns + (next + uint64_t(cycles)) * LATENCY_CYCLE_NS;
    while (env.time.ns() < end) step(env.time.ns() + LATENCY_CYCLE_NS < end);
    quiet();
  }

  void progress(const char* phase) {
    std::printf("%s: cycle %llu, %llu copies checked, worst ratio %.3f, %llu late\n", phase,
                (unsigned long long)env.cycle, (unsigned long long)traffic.copies(), traffic.worst_ratio(),
                (unsigned long long)traffic.late);
    std::fflush(stdout);
  }

  void quiet() {
    uint64_t start = env.cycle;
    while (traffic.busy()) {
      if (env.cycle - start > QUIET_LIMIT)
        throw Failure(format("%zu admitted copies still not sent %llu cycles after the streams stopped",
                             traffic.waiting.size(), (unsigned long long)QUIET_LIMIT));
      step(false);
    }
  }

  // Register traffic runs while best effort goes on.
  void idle_run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++) step(false);
  }
};

AdmitRequest latency_request(const TrafficStream& stream, int port, uint32_t acc_lat, uint32_t budget) {
  AdmitRequest request;
  request.kind             = AdmitKind::add;
  request.handle           = stream.handle;
  request.port             = port;
  request.params.cls       = stream.cls;
  request.params.max_frame = stream.max_frame;
  request.params.fpi       = stream.fpi;
  request.params.acc_lat   = acc_lat;
  request.params.budget    = budget;
  return request;
}

}  // namespace

// The three phases run as parts of their own. Each part makes every
// admission decision up to its phase again and then runs the traffic of its
// phase alone.
void test_admission_latency(Env& env) {
  const std::string& name   = env.options.test;
  size_t             digits = name.find_last_not_of("0123456789") + 1;
  if (digits == name.size()) throw Failure(format("testbench: test name %s has no part number", name.c_str()));
  const int part = std::atoi(name.c_str() + digits);
  if (part >= LATENCY_PARTS) throw Failure(format("testbench: part %d of %d latency parts", part, LATENCY_PARTS));
  env.figure(format("latency_part_of_%d", LATENCY_PARTS), part, "");

  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench   bench(env);
  LatencyBench latency(env, bench);
  if (env.options.store_only) env.write_ok(RBT_BUF_CTRL, 0);

  // ports, classes and buffer limits
  for (int p = 0; p < NUM_PORTS; p++)
    env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, LATENCY_BE_PCP[p], LATENCY_BE_MASK[p]));
  for (int c : {6, 7}) {
    env.write_ok(RBT_BUF_CELL_RESERVED(c), 96);
    env.write_ok(RBT_BUF_NODE_RESERVED(c), 96);
  }
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(0), 60);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(1), 48);
  env.droppable_classes = 0x03;
  const std::pair<int, int> egress[] = {{LATENCY_FAST_PORT, 0}, {LATENCY_SLOW_PORT, 1}};
  for (auto [port, best_effort] : egress) {
    env.write_ok(RBT_BUF_RESERVED_CLASSES(port), 0xC0);
    env.write_ok(RBT_BUF_PORT_BE_CLASS(port), static_cast<uint32_t>(best_effort));
    bench.model.set_reserved_classes(port, 0xC0);
    bench.model.set_be_class(port, best_effort);
  }
  bench.set_ungated_cycle(LATENCY_FAST_PORT, LATENCY_CYCLE_NS);
  env.write_ok(RBT_SCH_EXPRESS_MAP(LATENCY_SLOW_PORT), 0xC0);
  bench.model.set_express_map(LATENCY_SLOW_PORT, 0xC0);

  // stream table
  for (const TrafficStream& stream : latency.traffic.streams) {
    uint64_t mac = latency.traffic.stream_mac(stream.handle);
    env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(mac));
    env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(mac >> 32, TRAFFIC_STREAM_VID, RBT_ST_KIND_DA));
    env.write_ok(RBT_ST_ENTRY, RBT_ST_ENTRY_VAL(stream.handle, stream.mask));
    env.write_ok(RBT_ST_CMD, RBT_ST_CMD_INSERT);
  }
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  uint64_t copy_start = env.cycle;
  while (env.read_ok(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
    if (env.cycle - copy_start > 100000) throw Failure("stream table copy after FLIP never finished");

  // Port 4 closes class 7 for 3 us of every 25 us cycle, and keeps the last
  // 3 us for the reserved classes.
  GateList list;
  list.base  = env.time.ns() + 20000;
  list.cycle = LATENCY_CYCLE_NS;
  list.entries.push_back({0xFF, 0, 19000});
  list.entries.push_back({0x7F, 0, 3000});
  list.entries.push_back({0xC0, 0, 3000});
  bench.program_list(LATENCY_SLOW_PORT, list);
  bench.request_change(LATENCY_SLOW_PORT);
  bench.collect_all();
  latency.traffic.grid_ns = bench.model.change_time(LATENCY_SLOW_PORT);
  bench.wait_swap(LATENCY_SLOW_PORT);
  latency.traffic.hook(false);

  // Budgets leave room for every later add, and stream 6 gets one below
  // its own bound, so it is refused and its copies are demoted.
  const uint32_t ACC_LAT = 400000;
  const uint32_t BUDGET  = ACC_LAT + 2000000;
  auto decide = [&] {
    while (!bench.pending_results.empty()) {
      latency.idle_run(100);
      bench.collect_one();
    }
  };
  auto admit = [&](int index, int port) {
    const TrafficStream& stream = latency.traffic.streams[index];
    bench.push(latency_request(stream, port, ACC_LAT, BUDGET));
    if (!bench.pending_results.back().second.accepted)
      throw Failure(format("testbench: the model refuses stream %d on port %d", stream.handle, port));
    decide();
  };

  // phase 1: streams 1, 2 and 3
  latency.idle_run(2000);
  admit(0, LATENCY_FAST_PORT);
  admit(1, LATENCY_FAST_PORT);
  admit(1, LATENCY_SLOW_PORT);
  admit(2, LATENCY_SLOW_PORT);
  latency.take_bounds();
  if (part == 0) {
    latency.traffic_cycles(3);
    latency.progress("phase 1");
  }

  // phase 2: streams 4 and 5 raise the bounds, stream 6 is refused
  if (part >= 1) {
    admit(3, LATENCY_SLOW_PORT);
    admit(4, LATENCY_FAST_PORT);
    const TrafficStream& refused = latency.traffic.streams[5];
    uint64_t extra = uint64_t(refused.fpi) * bench.model.wire(LATENCY_SLOW_PORT, refused.max_frame);
    uint64_t own   = bench.model.bounds(LATENCY_SLOW_PORT, refused.cls, extra).larger();
    bench.push(latency_request(refused, LATENCY_SLOW_PORT, ACC_LAT, static_cast<uint32_t>(ACC_LAT + own - 1)));
    if (bench.pending_results.back().second.reason != RBT_AD_BUDGET)
      throw Failure("testbench: the model does not refuse stream 6 for its budget");
    decide();
    latency.take_bounds();
    if (part == 1) {
      latency.traffic_cycles(3);
      latency.progress("phase 2");
    }
  }

  // phase 3: stream 1 removed, so its copies are demoted and the bound falls
  if (part >= 2) {
    AdmitRequest removal;
    removal.kind       = AdmitKind::remove;
    removal.handle     = latency.traffic.streams[0].handle;
    removal.port       = LATENCY_FAST_PORT;
    removal.params.cls = latency.traffic.streams[0].cls;
    bench.push(removal);
    decide();
    latency.take_bounds();
    latency.traffic_cycles(2);
    latency.progress("phase 3");
  }

  // results
  latency.traffic.be_on = false;
  latency.traffic.unhook();
  double   worst_ratio = 0;
  uint64_t checked     = 0;
  for (const auto& [key, figure] : latency.traffic.figures) {
    auto [port, cls] = key;
    env.figure(format("port%d_class%d_frames", port, cls), static_cast<double>(figure.frames), "copies");
    env.figure(format("port%d_class%d_worst_latency", port, cls), static_cast<double>(figure.worst), "cycles");
    env.figure(format("port%d_class%d_worst_bound", port, cls), figure.bound, "x 0.1 ns");
    env.figure(format("port%d_class%d_worst_ratio", port, cls), figure.worst_ratio, "");
    worst_ratio = std::max(worst_ratio, figure.worst_ratio);
    checked += figure.frames;
  }
  for (const TrafficStream& stream : latency.traffic.streams)
    env.figure(format("stream%d_frames_sent", stream.handle), static_cast<double>(stream.sent), "frames");
  uint64_t best_effort = 0;
  for (uint64_t count : latency.traffic.be_frames) best_effort += count;
  env.figure("best_effort_frames_sent", static_cast<double>(best_effort), "frames");
  env.figure("admitted_copies_checked", static_cast<double>(checked), "copies");
  env.figure("late_copies", static_cast<double>(latency.traffic.late), "copies");
  env.figure("worst_latency_to_bound", worst_ratio, "");

  // A best-effort frame can wait most of a list cycle for its gate, longer
  // than the idle time after which the end-of-test drain stops.
  uint64_t drain_start = env.cycle;
  while ((env.read_ok(RBT_BUF_FREE_CELLS) & 0xFFFu) != 2048 || !env.traffic_idle()) {
    if (env.cycle - drain_start > QUIET_LIMIT) break;
    env.run(200);
  }
  env.finish();
  uint32_t drops = env.read_ok(RBT_BUF_CLASS_DROPS(6)) + env.read_ok(RBT_BUF_CLASS_DROPS(7));
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  env.figure("wall_time", wall.count(), "s");

  if (latency.traffic.figures.size() != 4)
    throw Failure(format("latency measured for %zu of the 4 admitted port and class pairs",
                         latency.traffic.figures.size()));
  if (drops) throw Failure(format("CLASS_DROPS of the reserved classes 6 and 7 read %u, expected 0", drops));
  if (env.scoreboard.dropped == 0)
    throw Failure("no best-effort copy was dropped, so the egress ports were never overloaded");
  if (latency.traffic.late)
    throw Failure(format("%llu admitted copies above their bound, first: %s", (unsigned long long)latency.traffic.late,
                         latency.traffic.first_late.c_str()));
}

}  // namespace tb
