// ============================================================================
// test_corners.cpp : corner cases found missing by coverage
// ============================================================================
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_corner_sgate_restart(Env& env);
void test_corner_swap_guard(Env& env);
void test_corner_table_race(Env& env);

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

// ----------------------------------------------------------------------------
// Port lists
// ----------------------------------------------------------------------------
constexpr uint64_t STATUS_LIMIT = 20000;

ScheduleEntry entry(uint8_t gates, uint32_t interval) {
  ScheduleEntry value;
  value.gates    = gates;
  value.op       = RBT_SCH_OP_SET_GATES;
  value.interval = interval;
  return value;
}

void program_port(Env& env, int port, uint64_t base, uint32_t cycle, const std::vector<ScheduleEntry>& entries) {
  env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(base));
  env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(base >> 32));
  env.write_ok(RBT_SCH_ADMIN_CYCLE(port), cycle);
  env.write_ok(RBT_SCH_ADMIN_CYCLE_EXT(port), 0);
  env.write_ok(RBT_SCH_ADMIN_LEN(port), static_cast<uint32_t>(entries.size()));
  for (size_t i = 0; i < entries.size(); i++) {
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i), RBT_SCH_ENTRY_CTRL(entries[i].gates, entries[i].op));
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i) + 4, entries[i].interval);
  }
}

// Requests the change, checks its change time against the model and takes
// the list change result off the admission result FIFO.
uint64_t change_port(Env& env, int port) {
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
  uint64_t start = env.cycle;
  while (!(env.read_ok(RBT_SCH_LIST_STATUS(port)) & RBT_SCH_STATUS_CHANGE_VALID))
    check(env.cycle - start < STATUS_LIMIT, format("port %d: change time of a list change never valid", port));
  uint64_t change = (uint64_t(env.read_ok(RBT_SCH_CHANGE_HI(port))) << 32) | env.read_ok(RBT_SCH_CHANGE_LO(port));
  uint64_t want   = env.model.sched.change_time(port, env.time.ns());
  check(change == want, format("port %d: CHANGE reads %llu ns, expected %llu ns", port, (unsigned long long)change,
                               (unsigned long long)want));
  env.model.sched.confirm_change(port, change);

  uint32_t result = 0;
  start           = env.cycle;
  do {
    check(env.cycle - start < STATUS_LIMIT, format("port %d: no admission result for the list change", port));
    result = env.read_ok(RBT_AD_RES_STATUS);
  } while (!RBT_AD_RES_VALID(result));
  check(RBT_AD_RES_KIND(result) == 2 && RBT_AD_RES_ACCEPTED(result),
        format("port %d: RES_STATUS 0x%08x after a list change", port, result));
  env.write_ok(RBT_AD_RES_POP, 1);
  return change;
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

// ----------------------------------------------------------------------------
// corner_swap_guard
// ----------------------------------------------------------------------------
// Port 2 (1 Gb/s) opens class 1 for 4 us of every 20 us, too short for its
// queue of 1,000-byte frames, so the guard band holds them back. A new list
// that opens class 1 for 12 us takes over 1 us into such a window, while
// the gate is open and the guard band holds. Every frame must then leave
// before its gate closes under the new list.
void test_corner_swap_guard(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();
  for (int p = 0; p < NUM_PORTS; p++)
    env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, static_cast<uint8_t>(1u << (p ^ 1))));
  env.write_ok(RBT_BUF_CTRL, 0);

  const int      port  = 2;
  const uint32_t cycle = 20000;
  std::map<uint32_t, int> class_of;
  int  on_wire = 0;
  auto wire_ns = [](size_t bytes) { return static_cast<uint64_t>((std::max(bytes, MIN_FRAME) + WIRE_OVERHEAD) * 8); };
  env.on_tx_hook = [&](const TxCollected& item) {
    uint32_t id = 0;
    if (item.port != port || !find_id(item.frame.bytes, id) || !class_of.count(id)) return;
    uint64_t start = env.gate_checker.time_at(item.frame.first_cycle);
    uint64_t end   = start + wire_ns(item.frame.bytes.size());
    uint64_t close = env.model.sched.next_close(port, class_of[id], start + 3, end);
    check(close == ~0ull || end <= close + 3,
          format("frame id %u of class %d on the wire from %llu to %llu ns, but its gate closes at %llu ns", id,
                 class_of[id], (unsigned long long)start, (unsigned long long)end, (unsigned long long)close));
    on_wire++;
  };

  uint64_t base_a = env.time.ns() + 6000;
  program_port(env, port, base_a, cycle, {entry(0x02, 4000), entry(0x01, 16000)});
  uint64_t change_a = change_port(env, port);
  env.run_until([&] { return env.time.ns() > change_a + 50; }, 4000000, "the first change time");

  for (int i = 0; i < 4; i++) {
    FrameSpec spec;
    spec.da     = 0x020000000000ull | (uint64_t(port) << 16) | uint64_t(0x100 + i);
    spec.sa     = 0x020000000000ull | (uint64_t(port ^ 1) << 16) | 0x11;
    spec.vid    = 10;
    spec.pcp    = 1;
    spec.length = 1000;
    class_of[env.send(port ^ 1, spec)] = 1;
  }
  env.run(20000);
  check(on_wire == 0, format("%d frames of 1,000 bytes left through a 4 us window", on_wire));

  uint64_t window = base_a + ((env.time.ns() + 30000 - base_a) / cycle + 1) * cycle;
  uint64_t base_b = window + 1000;
  program_port(env, port, base_b, cycle, {entry(0x02, 12000), entry(0x01, 8000)});
  uint64_t change_b = change_port(env, port);
  check(change_b == base_b, format("CHANGE reads %llu ns, expected the base %llu ns", (unsigned long long)change_b,
                                   (unsigned long long)base_b));
  env.run_until([&] { return env.time.ns() > change_b + 50; }, 4000000, "the second change time");

  // one frame leaves per 20 us cycle, which is longer than the quiet time
  // after which the end of the test stops waiting
  env.run_until([&] { return on_wire == 4; }, 200000, "every frame on the wire");
  env.finish();
  env.on_tx_hook = nullptr;
  check(on_wire == 4, format("%d of 4 frames left under the new list", on_wire));
  env.figure("frames_on_wire", on_wire, "frames");
}

// ----------------------------------------------------------------------------
// corner_table_race
// ----------------------------------------------------------------------------
// Both 10 Gb/s ports send 64-byte frames of one stream to each other at line
// rate while software inserts the same key again and again, with the same
// entry, and flips the banks. Commands and frame lookups then meet in the
// same bucket, and every frame must still go where the entry sends it.
void test_corner_table_race(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();

  const int     handle = 600;
  const uint8_t mask   = 0x03;
  stream_insert(env, stream_mac(handle), STREAM_VID, handle, mask);
  stream_flip(env);

  for (int i = 0; i < 300; i++) {
    for (int port = 0; port < 2; port++) {
      FrameSpec spec;
      spec.da     = stream_mac(handle);
      spec.sa     = 0x020000000000ull | (uint64_t(port) << 16) | uint64_t(i);
      spec.vid    = STREAM_VID;
      spec.length = 64;
      env.send(port, spec);
    }
  }

  int inserts = 0;
  int flips   = 0;
  while (!env.traffic_idle()) {
    stream_insert(env, stream_mac(handle), STREAM_VID, handle, mask);
    inserts++;
    if (inserts % 4 == 0) {
      stream_flip(env);
      flips++;
    }
  }
  env.finish();

  env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(stream_mac(handle)));
  env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(stream_mac(handle) >> 32, STREAM_VID, RBT_ST_KIND_DA));
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_READ_ACTIVE);
  uint32_t status = env.read_ok(RBT_ST_CMD_STATUS);
  uint32_t value  = env.read_ok(RBT_ST_ENTRY);
  check(RBT_ST_RESULT(status) == RBT_ST_OK && value == RBT_ST_ENTRY_VAL(handle, mask),
        format("READ_ACTIVE gives result %u and ENTRY 0x%08x, expected 0 and 0x%08x", RBT_ST_RESULT(status), value,
               RBT_ST_ENTRY_VAL(handle, mask)));
  env.figure("inserts", inserts, "commands");
  env.figure("flips", flips, "commands");
}

}  // namespace tb
