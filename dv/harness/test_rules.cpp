// ============================================================================
// test_rules.cpp : stream gate list change and port list limits
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_psfp_gate_change(Env& env);
void test_gate_min_interval(Env& env);

namespace {

constexpr int      RULE_VID      = 60;
constexpr int      GATE          = 5;
constexpr int      GATE_HANDLE   = 70;
constexpr uint32_t SG_CYCLE_NS   = 20000;
constexpr uint64_t SEND_EVERY    = 150;
constexpr uint64_t SETTLE_BEFORE = 100;
constexpr uint64_t SETTLE_AFTER  = 400;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

void start(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
}

struct SgEntry {
  bool     open;
  int      ipv;
  uint32_t interval;
};

void program_sgate(Env& env, int gate, uint64_t base, uint32_t cycle, uint32_t ext,
                   const std::vector<SgEntry>& entries) {
  env.write_ok(RBT_SG_BASE_LO(gate), static_cast<uint32_t>(base));
  env.write_ok(RBT_SG_BASE_HI(gate), static_cast<uint32_t>(base >> 32));
  env.write_ok(RBT_SG_CYCLE(gate), cycle);
  env.write_ok(RBT_SG_CYCLE_EXT(gate), ext);
  env.write_ok(RBT_SG_LEN(gate), static_cast<uint32_t>(entries.size()));
  for (size_t i = 0; i < entries.size(); i++) {
    const SgEntry& item = entries[i];
    env.write_ok(RBT_SG_ADMIN(gate, i), RBT_SG_ENTRY(item.open, item.ipv >= 0, item.ipv, item.interval));
  }
  env.write_ok(RBT_SG_CTRL(gate), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE);
}

// Sends a 64-byte frame of the gated stream whenever the gate holds its state
// around the header, until the time given.
uint64_t send_until(Env& env, uint64_t until_ns) {
  uint64_t sent = 0;
  while (env.time.ns() < until_ns) {
    uint64_t now = env.time.ns();
    if (env.rx[0].idle() && env.model.sgate_settled(GATE, now - SETTLE_BEFORE, now + SETTLE_AFTER)) {
      FrameSpec spec;
      spec.da     = stream_mac(GATE_HANDLE);
      spec.sa     = 0x020000000000ull | 0x61;
      spec.vid    = RULE_VID;
      spec.pcp    = 1;
      spec.length = 64;
      env.send(0, spec);
      sent++;
    }
    env.run(SEND_EVERY);
  }
  return sent;
}

void compare_filter(Env& env, int filter) {
  const FilterModel& want = env.model.filters[filter];
  uint32_t seen[5] = {env.read_ok(RBT_PSFP_MATCHING(filter)), env.read_ok(RBT_PSFP_PASSING(filter)),
                      env.read_ok(RBT_PSFP_GATE_DROP(filter)), env.read_ok(RBT_PSFP_SDU_DROP(filter)),
                      env.read_ok(RBT_PSFP_RED_DROP(filter))};
  uint32_t need[5] = {want.matching, want.passing, want.gate_drop, want.sdu_drop, want.red_drop};
  check(std::equal(seen, seen + 5, need),
        format("filter %d MATCHING PASSING GATE_DROP SDU_DROP RED_DROP read %u %u %u %u %u, model %u %u %u %u %u",
               filter, seen[0], seen[1], seen[2], seen[3], seen[4], need[0], need[1], need[2], need[3], need[4]));
}

}  // namespace

// ----------------------------------------------------------------------------
// psfp_gate_change
// ----------------------------------------------------------------------------
// A stream gate list whose entries run past its cycle is changed twice while
// it runs: once close after a cycle start, so that the cycle before is
// extended and its last entries take their turn (List Change), and once far
// from a cycle start, so that the cycle is cut short.
void test_psfp_gate_change(Env& env) {
  start(env);
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, 0x00));
  stream_insert(env, stream_mac(GATE_HANDLE), RULE_VID, GATE_HANDLE, 0x02);
  stream_flip(env);
  env.write_ok(RBT_PSFP_FILTER_CFG(GATE_HANDLE), RBT_FILTER_ENABLE | RBT_FILTER_GATE(GATE));

  uint64_t first = env.time.ns() + 5000;
  program_sgate(env, GATE, first, SG_CYCLE_NS, 6000,
                {{true, -1, 10000}, {false, -1, 8000}, {true, 3, 4000}, {false, -1, 4000}});
  uint64_t sent = send_until(env, first + 2 * SG_CYCLE_NS);

  // extended: the change lies 5 us after a cycle start, within the 6 us
  // extension, so the closed last entry runs from 22 to 25 us
  uint64_t extend_at = first + 4 * SG_CYCLE_NS + 5000;
  program_sgate(env, GATE, extend_at, SG_CYCLE_NS, 2000, {{false, -1, 5000}, {true, 6, 15000}});
  sent += send_until(env, extend_at + 2 * SG_CYCLE_NS);

  // cut short: 12 us after a cycle start, beyond the 2 us extension
  uint64_t cut_at = extend_at + 4 * SG_CYCLE_NS + 12000;
  program_sgate(env, GATE, cut_at, SG_CYCLE_NS, 0, {{true, 2, SG_CYCLE_NS}});
  sent += send_until(env, cut_at + SG_CYCLE_NS);

  env.drain(200000);
  compare_filter(env, GATE_HANDLE);
  const FilterModel& want = env.model.filters[GATE_HANDLE];
  env.figure("gated_frames", static_cast<double>(sent), "frames");
  env.figure("gate_drops", want.gate_drop, "frames");
  check(want.gate_drop && want.passing, "testbench: the gate never dropped or never passed a frame");
  env.finish();
}

// ----------------------------------------------------------------------------
// gate_min_interval
// ----------------------------------------------------------------------------
// Entry intervals and cycle times below 16 ns are refused at CONFIG_CHANGE,
// entries past ADMIN_LEN are not checked, and a list at the limit runs on
// schedule.
void test_gate_min_interval(Env& env) {
  start(env);
  const int port = 3;
  auto program = [&](uint64_t base, uint32_t cycle, const std::vector<uint32_t>& intervals, uint32_t length) {
    env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(base));
    env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(base >> 32));
    env.write_ok(RBT_SCH_ADMIN_CYCLE(port), cycle);
    env.write_ok(RBT_SCH_ADMIN_LEN(port), length);
    for (size_t i = 0; i < intervals.size(); i++) {
      env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i), RBT_SCH_ENTRY_CTRL(i % 2 ? 0xFE : 0xFF, 0));
      env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i) + 4, intervals[i]);
    }
  };
  auto refused = [&](const char* what) {
    int resp = env.write(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
    check(resp == RESP_SLVERR, format("CONFIG_CHANGE with %s answered %d, expected SLVERR (section 6.7)", what, resp));
    uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(port));
    uint32_t ctrl   = env.read_ok(RBT_SCH_PORT_CTRL(port));
    check(!(status & RBT_SCH_STATUS_PENDING) && !(ctrl & RBT_SCH_GATE_ENABLE),
          format("refused CONFIG_CHANGE with %s left LIST_STATUS 0x%08x PORT_CTRL 0x%08x", what, status, ctrl));
  };

  uint64_t base = env.time.ns() + 30000;
  program(base, 1000, {15, 985}, 2);
  refused("an entry of 15 ns");
  program(base, 15, {16}, 1);
  refused("a cycle time of 15 ns");
  program(base, 1000, {16, 16, 968}, 3);
  env.write_ok(RBT_SCH_ADMIN_ENTRY(port, 1) + 4, 0);
  refused("an entry of 0 ns");

  // at the limit, with an entry of 0 ns past ADMIN_LEN
  program(base, 1000, {16, 984, 0}, 2);
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
  uint32_t result = 0;
  uint64_t waited = env.cycle;
  do {
    check(env.cycle - waited < 20000, "no admission result for the list change");
    result = env.read_ok(RBT_AD_RES_STATUS);
  } while (!RBT_AD_RES_VALID(result));
  check(RBT_AD_RES_ACCEPTED(result), format("list change at the 16 ns limit refused, RES_STATUS 0x%08x", result));
  env.write_ok(RBT_AD_RES_POP, 1);
  env.run_until([&] { return env.time.ns() > base + 40000; }, 200000, "40 us of the list");
  uint32_t status = env.read_ok(RBT_SCH_LIST_STATUS(port));
  check((status & RBT_SCH_STATUS_RUNNING) && !(status & RBT_SCH_STATUS_PENDING),
        format("LIST_STATUS 0x%08x 40 us after the change", status));
  env.figure("gate_checked_cycles", static_cast<double>(env.gate_checker.checked_cycles), "cycles");
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_ADMIN_GATES(0xFF));
  env.finish();
}

}  // namespace tb
