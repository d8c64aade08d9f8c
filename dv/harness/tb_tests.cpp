// ============================================================================
// tb_tests.cpp : top-level tests
// ============================================================================
#include "tb_tests.h"

#include <algorithm>
#include <cstdio>

#include "rbt_regs.h"

namespace tb {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
static uint64_t port_mac(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | index; }

static void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

static void report_latency(Env& env) {
  const char* rate[2] = {"10g", "1g"};
  for (int r = 0; r < 2; r++) {
    const LatencyStats& first = env.scoreboard.first_beat[r];
    if (!first.count) continue;
    env.figure(format("first_beat_latency_%s_min", rate[r]), first.min, "cycles");
    env.figure(format("first_beat_latency_%s_max", rate[r]), first.max, "cycles");
    env.figure(format("last_beat_latency_%s_max", rate[r]), env.scoreboard.last_beat[r].max, "cycles");
  }
}

static void start(Env& env) {
  env.reset();
  env.figure("init_cycles", env.init_cycles, "cycles");
}

// ----------------------------------------------------------------------------
// smoke
// ----------------------------------------------------------------------------
static void test_smoke(Env& env) {
  start(env);
  uint32_t id = env.read_ok(RBT_ID);
  check(id == RBT_ID_VALUE, format("ID reads 0x%08x, expected 0x%08x", id, RBT_ID_VALUE));

  env.write_ok(RBT_IN_PORT_CFG(0), RBT_PORT_CFG(1, 0, 0x02));
  FrameSpec spec;
  spec.da     = port_mac(1, 1);
  spec.sa     = port_mac(0, 1);
  spec.length = 128;
  env.send(0, spec);
  env.finish();
  check(env.scoreboard.delivered == 1, format("%llu frames delivered, expected 1",
                                              (unsigned long long)env.scoreboard.delivered));
  report_latency(env);
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
const std::vector<TestInfo>& test_list() {
  static const std::vector<TestInfo> tests = {
      {"smoke", 200000, test_smoke},
  };
  return tests;
}

}  // namespace tb
