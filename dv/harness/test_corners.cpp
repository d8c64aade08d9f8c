// ============================================================================
// test_corners.cpp : corner cases found missing by coverage
// ============================================================================
#include <cstdio>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_corner_sgate_restart(Env& env);

namespace {

constexpr int      STREAM_VID    = 10;
constexpr int      HANDLE_BASE   = 520;
constexpr uint64_t NS_PER_CYCLE  = 2;
// The model refuses to judge a frame at a restarting gate for 40 us after a
// step, so frames wait that long and a little more.
constexpr uint64_t RESTART_NS    = 45000;
constexpr uint32_t SG_RESTARTING = 1u << 1;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

uint32_t open_entry(uint32_t ns, int ipv = -1) { return RBT_SG_ENTRY(1, ipv >= 0, ipv < 0 ? 0 : ipv, ns); }
uint32_t closed_entry(uint32_t ns) { return RBT_SG_ENTRY(0, 0, 0, ns); }

struct GateList {
  uint32_t              cycle_ns;
  uint32_t              ext_ns;
  std::vector<uint32_t> entries;
};

void program_gate(Env& env, int gate, uint64_t base, const GateList& list) {
  env.write_ok(RBT_SG_BASE_LO(gate), static_cast<uint32_t>(base));
  env.write_ok(RBT_SG_BASE_HI(gate), static_cast<uint32_t>(base >> 32));
  env.write_ok(RBT_SG_CYCLE(gate), list.cycle_ns);
  env.write_ok(RBT_SG_CYCLE_EXT(gate), list.ext_ns);
  env.write_ok(RBT_SG_LEN(gate), static_cast<uint32_t>(list.entries.size()));
  for (size_t i = 0; i < list.entries.size(); i++) env.write_ok(RBT_SG_ADMIN(gate, i), list.entries[i]);
}

FrameSpec gated_spec(int gate, size_t length) {
  FrameSpec spec;
  spec.da     = stream_mac(HANDLE_BASE + gate);
  spec.sa     = 0x020000000055ull;
  spec.vid    = STREAM_VID;
  spec.pcp    = 2;
  spec.length = length;
  return spec;
}

// Frames through random gates on port 0, each only where the model shows
// its gate settled around the header.
int send_gated(Env& env, PacedSender& pacer, int gates, uint64_t until_ns) {
  int frames = 0;
  while (env.time.ns() < until_ns) {
    if (pacer.ready(0) && env.rng() % 4 == 0) {
      int      gate = static_cast<int>(env.rng() % gates);
      uint64_t now  = env.time.ns();
      if (env.model.sgate_settled(gate, now - 200, now + 600)) {
        pacer.send(0, gated_spec(gate, 64 + env.rng() % 200));
        frames++;
      } else {
        env.run(48);
        continue;
      }
    }
    env.tick();
  }
  return frames;
}

// The step falls on a quiet port, so no frame meets a gate while it restarts.
void quiet_step(Env& env, int64_t delta_ns, int gates, int& restarting_seen) {
  env.run_until([&] { return env.traffic_idle(); }, 100000, "port 0 idle before the step");
  env.run(2000);
  env.time.step(delta_ns);
  env.run(4);
  for (int g = 0; g < gates; g++)
    if (env.read_ok(RBT_SG_STATUS(g)) & SG_RESTARTING) restarting_seen++;
  env.run(RESTART_NS / NS_PER_CYCLE);
  for (int g = 0; g < gates; g++) {
    uint32_t status = env.read_ok(RBT_SG_STATUS(g));
    check(!(status & SG_RESTARTING),
          format("SG_STATUS of gate %d reads 0x%x %llu ns after a step of %lld ns, still restarting", g, status,
                 (unsigned long long)RESTART_NS, (long long)delta_ns));
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// corner_sgate_restart
// ----------------------------------------------------------------------------
// Four stream gates run their lists while the time steps forward, backward
// and past the change time of a pending list, and a running gate takes a
// list whose base time lies in the past. Frames through the gates are judged
// by the model before and after every restart.
void test_corner_sgate_restart(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();

  const std::vector<GateList> lists = {
      {10000, 0, {open_entry(4000, 5), closed_entry(3000), open_entry(3000)}},
      {7000, 0, {closed_entry(2000), open_entry(5000, 1)}},
      {12000, 2000, {open_entry(6000), closed_entry(6000)}},
      {9000, 0, {open_entry(3000), closed_entry(3000), open_entry(3000, 2)}},
  };
  const int gates = static_cast<int>(lists.size());

  uint64_t base = env.time.ns() + 40000;
  for (int g = 0; g < gates; g++) {
    program_gate(env, g, base, lists[g]);
    stream_insert(env, stream_mac(HANDLE_BASE + g), STREAM_VID, HANDLE_BASE + g, 0x02);
    env.write_ok(RBT_PSFP_FILTER_CFG(HANDLE_BASE + g), RBT_FILTER_ENABLE | RBT_FILTER_GATE(g));
  }
  stream_flip(env);
  for (int g = 0; g < gates; g++) env.write_ok(RBT_SG_CTRL(g), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE);

  PacedSender pacer(env);
  int frames          = 0;
  int restarting_seen = 0;
  frames += send_gated(env, pacer, gates, base + 30000);

  // forward and backward steps while every list runs
  quiet_step(env, 7300, gates, restarting_seen);
  frames += send_gated(env, pacer, gates, env.time.ns() + 30000);
  quiet_step(env, -9100, gates, restarting_seen);
  frames += send_gated(env, pacer, gates, env.time.ns() + 30000);

  // a step past the change time of a pending list, which then swaps in
  uint64_t pending = env.time.ns() + 20000;
  program_gate(env, 1, pending, {8000, 0, {open_entry(4000, 6), closed_entry(4000)}});
  env.write_ok(RBT_SG_CTRL(1), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE);
  quiet_step(env, 30000, gates, restarting_seen);
  check(env.time.ns() > pending + RESTART_NS, "testbench: the step did not pass the pending change time");
  frames += send_gated(env, pacer, gates, env.time.ns() + 30000);

  // a list whose base lies five cycles in the past starts at the next cycle
  // boundary, 6 us from now
  const GateList& late = lists[2];
  uint64_t        past = env.time.ns() + 6000 - 5 * uint64_t(late.cycle_ns);
  program_gate(env, 2, past, {late.cycle_ns, 0, {closed_entry(5000), open_entry(7000, 4)}});
  env.write_ok(RBT_SG_CTRL(2), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE);
  uint64_t change = env.model.sgates[2].lists.back().start;
  frames += send_gated(env, pacer, gates, env.time.ns() + 40000);
  env.finish();

  uint64_t seen = env.read64(RBT_SG_CHANGE_LO(2));
  check(seen == change, format("SG_CHANGE of gate 2 reads %llu after a list based in the past, expected %llu",
                               (unsigned long long)seen, (unsigned long long)change));
  for (int g = 0; g < gates; g++) {
    const FilterModel& want = env.model.filters[HANDLE_BASE + g];
    uint32_t passing   = env.read_ok(RBT_PSFP_PASSING(HANDLE_BASE + g));
    uint32_t gate_drop = env.read_ok(RBT_PSFP_GATE_DROP(HANDLE_BASE + g));
    check(passing == want.passing && gate_drop == want.gate_drop,
          format("filter %d PASSING %u GATE_DROP %u, expected %u %u", HANDLE_BASE + g, passing, gate_drop,
                 want.passing, want.gate_drop));
    env.figure(format("gate%d_passing", g), want.passing, "frames");
    env.figure(format("gate%d_dropped", g), want.gate_drop, "frames");
  }
  env.figure("frames", frames, "frames");
  env.figure("restarting_reads", restarting_seen, "reads");
}

}  // namespace tb
