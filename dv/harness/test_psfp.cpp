// ============================================================================
// test_psfp.cpp : filtering and policing tests at the top level
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_psfp_meter(Env& env);
void test_psfp_meter_change(Env& env);
void test_psfp_gates(Env& env);
void test_psfp_oversize(Env& env);

namespace {

constexpr int    STREAM_VID  = 10;
constexpr double CORE_HZ     = 480e6;
constexpr int    RETRY_LIMIT = 40;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

uint32_t rate_units(double megabits) {
  return static_cast<uint32_t>(std::llround(megabits * 1e6 / 8.0 / CORE_HZ * 1048576.0));
}

void start(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
}

// ----------------------------------------------------------------------------
// Counter read-back
// ----------------------------------------------------------------------------
void check_filter(Env& env, int filter) {
  const FilterModel& want = env.model.filters[filter];
  uint32_t matching  = env.read_ok(RBT_PSFP_MATCHING(filter));
  uint32_t passing   = env.read_ok(RBT_PSFP_PASSING(filter));
  uint32_t gate_drop = env.read_ok(RBT_PSFP_GATE_DROP(filter));
  uint32_t sdu_drop  = env.read_ok(RBT_PSFP_SDU_DROP(filter));
  uint32_t red_drop  = env.read_ok(RBT_PSFP_RED_DROP(filter));
  check(matching == want.matching && passing == want.passing && gate_drop == want.gate_drop &&
            sdu_drop == want.sdu_drop && red_drop == want.red_drop,
        format("filter %d counters MATCHING %u PASSING %u GATE_DROP %u SDU_DROP %u RED_DROP %u, expected %u %u %u "
               "%u %u",
               filter, matching, passing, gate_drop, sdu_drop, red_drop, want.matching, want.passing,
               want.gate_drop, want.sdu_drop, want.red_drop));
}

void check_meter_cfg(Env& env, int meter) {
  uint32_t seen = env.read_ok(RBT_METER_CFG(meter)) & 0x1Fu;
  uint32_t want = env.model.meters[meter].cfg & 0x1Fu;
  check(seen == want, format("METER_CFG of meter %d reads 0x%02x, expected 0x%02x", meter, seen, want));
}

// ----------------------------------------------------------------------------
// Metered streams
// ----------------------------------------------------------------------------
enum class Sizes { random, minimum, maximum, small };

struct Profile {
  const char* name;
  int         port;
  double      cir_mbps;
  uint32_t    cbs;
  double      eir_mbps;
  uint32_t    ebs;
  uint32_t    cfg;
  Sizes       sizes;
  bool        dei_random;
};

size_t pick_length(std::mt19937_64& rng, Sizes sizes) {
  switch (sizes) {
    case Sizes::minimum: return 64;
    case Sizes::maximum: return 1522;
    case Sizes::small:   return 64 + rng() % 237;
    case Sizes::random:  break;
  }
  return 64 + rng() % 1459;
}

void setup_meter(Env& env, int meter, const Profile& profile) {
  env.write_ok(RBT_METER_CIR(meter), rate_units(profile.cir_mbps));
  env.write_ok(RBT_METER_EIR(meter), rate_units(profile.eir_mbps));
  env.write_ok(RBT_METER_CBS(meter), profile.cbs);
  env.write_ok(RBT_METER_EBS(meter), profile.ebs);
  env.write_ok(RBT_METER_CFG(meter), profile.cfg);
}

void setup_stream(Env& env, int handle, int port, uint32_t filter_cfg) {
  stream_insert(env, stream_mac(handle), STREAM_VID, handle, port == 0 ? 0x02 : 0x01);
  env.write_ok(RBT_PSFP_FILTER_CFG(handle), filter_cfg);
}

FrameSpec stream_spec(int handle, int port, size_t length, bool dei) {
  FrameSpec spec;
  spec.da     = stream_mac(handle);
  spec.sa     = 0x020000000000ull | (uint64_t(port) << 16) | 0x55;
  spec.vid    = STREAM_VID;
  spec.pcp    = 3;
  spec.dei    = dei;
  spec.length = length;
  return spec;
}

// Picks a length whose meter decision stays clear of every bucket threshold
// by the model tolerance, and sends it. Returns false when none was found in
// this cycle.
size_t send_metered(Env& env, PacedSender& pacer, int handle, int meter, const Profile& profile) {
  for (int attempt = 0; attempt < RETRY_LIMIT; attempt++) {
    size_t length = pick_length(env.rng, profile.sizes);
    bool   dei    = profile.dei_random && env.rng() % 3 == 0;
    MeterTrial trial = env.model.meter_trial(meter, pacer.end_cycle(profile.port, length), length - 4, dei);
    if (trial.margin < 2 * env.model.meter_tolerance(meter)) continue;
    pacer.send(profile.port, stream_spec(handle, profile.port, length, dei));
    return length;
  }
  return 0;
}

// ----------------------------------------------------------------------------
// psfp_meter
// ----------------------------------------------------------------------------
// Each stream is offered about 2.3 Gb/s while its port sends.
const Profile METER_PROFILES[] = {
    {"blind_1g_1g", 0, 1000, 3000, 500, 3000, 0, Sizes::random, true},
    {"blind_single_rate", 0, 500, 1600, 0, 0, 0, Sizes::minimum, false},
    {"blind_coupled", 0, 800, 4000, 200, 2000, RBT_METER_COUPLING, Sizes::maximum, false},
    {"aware", 0, 600, 3000, 300, 2000, RBT_METER_COLOR_AWARE, Sizes::small, true},
    {"aware_coupled", 1, 800, 2000, 200, 4000, RBT_METER_COLOR_AWARE | RBT_METER_COUPLING, Sizes::random, true},
    {"drop_yellow", 1, 700, 3000, 400, 3000, RBT_METER_DROP_YELLOW, Sizes::small, false},
    {"mark_all_red", 1, 1000, 6000, 0, 0, RBT_METER_MARK_ALL_RED, Sizes::random, false},
    {"aware_coupled_drop", 1, 400, 6000, 200, 4000,
     RBT_METER_COLOR_AWARE | RBT_METER_COUPLING | RBT_METER_DROP_YELLOW, Sizes::maximum, true},
};
constexpr int PROFILE_COUNT = sizeof(METER_PROFILES) / sizeof(METER_PROFILES[0]);
constexpr int METER_BASE    = 100;
constexpr int HANDLE_BASE   = 200;

}  // namespace

void test_psfp_meter(Env& env) {
  start(env);
  for (int i = 0; i < PROFILE_COUNT; i++) {
    const Profile& profile = METER_PROFILES[i];
    setup_meter(env, METER_BASE + i, profile);
    setup_stream(env, HANDLE_BASE + i, profile.port,
                 RBT_FILTER_ENABLE | RBT_FILTER_METER(METER_BASE + i));
  }
  stream_flip(env);

  // Each port sends at line rate for 120 us and shares its bytes evenly
  // among its four streams. Two pauses of 12 us let the buckets fill again,
  // so that every stream also starts bursts.
  const uint64_t active_cycles = 57600;
  const uint64_t pause_cycles  = 5760;
  PacedSender  pacer(env);
  std::array<int, 2>      sent{};
  std::array<uint64_t, 2> resume{};
  std::array<int, 2>      pauses{};
  std::array<uint64_t, PROFILE_COUNT> stream_frames{};
  std::array<uint64_t, PROFILE_COUNT> stream_bytes{};
  bool         red_cleared = false;
  uint64_t     begin       = env.cycle;
  uint64_t     stop        = begin + active_cycles;
  int          retries     = 0;
  while (env.cycle < stop) {
    for (int port = 0; port < 2; port++) {
      if (env.cycle < resume[port] || !pacer.ready(port)) continue;
      if (pauses[port] < 2 && env.cycle >= begin + (pauses[port] + 1) * active_cycles / 3) {
        resume[port] = env.cycle + pause_cycles;
        pauses[port]++;
        continue;
      }
      // The stream furthest behind in bytes goes first. One whose every pick
      // meets a bucket threshold yields to the next.
      std::array<int, 4> order = {4 * port, 4 * port + 1, 4 * port + 2, 4 * port + 3};
      std::sort(order.begin(), order.end(), [&](int a, int b) { return stream_bytes[a] < stream_bytes[b]; });
      int    index  = -1;
      size_t length = 0;
      for (int candidate : order) {
        length = send_metered(env, pacer, HANDLE_BASE + candidate, METER_BASE + candidate, METER_PROFILES[candidate]);
        if (length) {
          index = candidate;
          break;
        }
        retries++;
      }
      if (index < 0) continue;
      stream_frames[index]++;
      stream_bytes[index] += length + WIRE_OVERHEAD;
      sent[port]++;
    }

    // RED_STATE is cleared once under traffic, with its own stream quiet.
    if (!red_cleared && env.cycle >= begin + active_cycles / 2 && pacer.ready(1)) {
      env.run(200);
      check_meter_cfg(env, METER_BASE + 6);
      env.write_ok(RBT_METER_CFG(METER_BASE + 6), RBT_METER_MARK_ALL_RED);
      check_meter_cfg(env, METER_BASE + 6);
      red_cleared = true;
    }
    env.tick();
  }
  env.finish();

  double seconds = (active_cycles - 2 * pause_cycles) / CORE_HZ;
  for (int i = 0; i < PROFILE_COUNT; i++) {
    const MeterModel& meter = env.model.meters[METER_BASE + i];
    env.figure(format("%s_green", METER_PROFILES[i].name), static_cast<double>(meter.green), "frames");
    env.figure(format("%s_yellow", METER_PROFILES[i].name), static_cast<double>(meter.yellow), "frames");
    env.figure(format("%s_red", METER_PROFILES[i].name), static_cast<double>(meter.red), "frames");
    env.figure(format("%s_offered", METER_PROFILES[i].name), static_cast<double>(stream_frames[i]), "frames");
    env.figure(format("%s_offered_rate", METER_PROFILES[i].name), stream_bytes[i] * 8.0 / seconds / 1e6, "Mb/s");
    env.figure(format("%s_green_rate", METER_PROFILES[i].name),
               meter.green_bytes * 8.0 / seconds / 1e6, "Mb/s");
    check_filter(env, HANDLE_BASE + i);
    check_meter_cfg(env, METER_BASE + i);
  }
  env.figure("sending_time_per_port", seconds * 1e6, "us");
  env.figure("port0_frames", sent[0], "frames");
  env.figure("port1_frames", sent[1], "frames");
  env.figure("meter_retries", retries, "picks");

  // Every profile must see each color it can produce, or the stimulus missed.
  for (int i = 0; i < PROFILE_COUNT; i++) {
    const MeterModel& meter = env.model.meters[METER_BASE + i];
    check(meter.green > 0 && meter.red > 0,
          format("profile %s saw %llu green and %llu red frames, the stimulus must reach both",
                 METER_PROFILES[i].name, (unsigned long long)meter.green, (unsigned long long)meter.red));
    if (METER_PROFILES[i].ebs)
      check(meter.yellow > 0, format("profile %s saw no yellow frame", METER_PROFILES[i].name));
  }
}

// ----------------------------------------------------------------------------
// psfp_meter_change
// ----------------------------------------------------------------------------
void test_psfp_meter_change(Env& env) {
  start(env);
  const Profile before = {"changed", 0, 1000, 3000, 1000, 3000, 0, Sizes::random, false};
  const Profile after  = {"changed", 0, 300, 1600, 2000, 8000, RBT_METER_COUPLING, Sizes::random, false};
  const Profile others[] = {
      {"untouched_a", 0, 1500, 4000, 800, 4000, RBT_METER_COLOR_AWARE, Sizes::random, true},
      {"untouched_b", 1, 2000, 8000, 1000, 2000, RBT_METER_COUPLING, Sizes::small, false},
  };
  setup_meter(env, 10, before);
  setup_meter(env, 11, others[0]);
  setup_meter(env, 12, others[1]);
  setup_stream(env, 30, 0, RBT_FILTER_ENABLE | RBT_FILTER_METER(10));
  setup_stream(env, 31, 0, RBT_FILTER_ENABLE | RBT_FILTER_METER(11));
  setup_stream(env, 32, 1, RBT_FILTER_ENABLE | RBT_FILTER_METER(12));
  stream_flip(env);

  PacedSender pacer(env);
  int         changed_frames[2] = {};
  int         other_frames      = 0;
  bool        changed           = false;
  uint64_t    quiet_until       = 0;
  const int   phase_frames      = 60;
  while (changed_frames[1] < phase_frames) {
    // port 0 alternates the changed stream with untouched stream a
    if (pacer.ready(0)) {
      bool changed_turn = env.rng() % 2 == 0 && env.cycle >= quiet_until;
      if (changed_turn) {
        if (send_metered(env, pacer, 30, 10, changed ? after : before)) changed_frames[changed ? 1 : 0]++;
      } else if (send_metered(env, pacer, 31, 11, others[0])) {
        other_frames++;
      }
    }
    if (pacer.ready(1) && send_metered(env, pacer, 32, 12, others[1])) other_frames++;

    // The meter is rewritten while its own stream is quiet and the others
    // run on, so that no frame of it meets the write.
    if (!changed && changed_frames[0] >= phase_frames) {
      quiet_until = ~0ull;
      env.run(600);
      env.write_ok(RBT_METER_CIR(10), rate_units(after.cir_mbps));
      env.write_ok(RBT_METER_EIR(10), rate_units(after.eir_mbps));
      env.write_ok(RBT_METER_CFG(10), after.cfg);
      env.write_ok(RBT_METER_CBS(10), after.cbs);
      env.write_ok(RBT_METER_EBS(10), after.ebs);
      changed     = true;
      quiet_until = env.cycle + 600;
    }
    env.tick();
  }
  env.finish();

  for (int meter = 10; meter <= 12; meter++) {
    const MeterModel& model = env.model.meters[meter];
    env.figure(format("meter%d_green", meter), static_cast<double>(model.green), "frames");
    env.figure(format("meter%d_yellow", meter), static_cast<double>(model.yellow), "frames");
    env.figure(format("meter%d_red", meter), static_cast<double>(model.red), "frames");
    check_meter_cfg(env, meter);
  }
  env.figure("changed_frames_before", changed_frames[0], "frames");
  env.figure("changed_frames_after", changed_frames[1], "frames");
  env.figure("untouched_frames", other_frames, "frames");
  for (int filter = 30; filter <= 32; filter++) check_filter(env, filter);
}

// ----------------------------------------------------------------------------
// psfp_gates
// ----------------------------------------------------------------------------
namespace {

struct GateSetup {
  uint32_t ctrl;
  uint32_t cycle_ns;
  std::vector<uint32_t> entries;
};

uint32_t open_entry(uint32_t us, int ipv = -1) { return RBT_SG_ENTRY(1, ipv >= 0, ipv < 0 ? 0 : ipv, us * 1000); }
uint32_t closed_entry(uint32_t us) { return RBT_SG_ENTRY(0, 0, 0, us * 1000); }

}  // namespace

void test_psfp_gates(Env& env) {
  start(env);
  const uint32_t ipv_admin = (1u << 6) | (3u << 3);
  const std::vector<GateSetup> gates = {
      // admin open with IPV 3 until the list starts
      {RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_OPEN | ipv_admin, 20000, {open_entry(6, 5), closed_entry(4), open_entry(10)}},
      // admin closed until the list starts
      {RBT_SG_CTRL_ENABLE, 20000, {closed_entry(5), open_entry(5, 7), open_entry(10, 2)}},
      // intervals end before the cycle, the last entry holds
      {RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_OPEN, 15000, {open_entry(3), closed_entry(3), open_entry(3, 1)}},
      // intervals run past the cycle, the last entry is cut
      {RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_OPEN, 12000, {open_entry(5, 6), closed_entry(5), open_entry(10, 4)}},
      // disabled, its list runs but frames see an open gate without IPV
      {RBT_SG_CTRL_OPEN, 10000, {closed_entry(5), open_entry(5, 6)}},
  };
  const int gate_count = static_cast<int>(gates.size());
  const int handle_base = 40;

  env.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_SGATE);
  uint64_t base = env.time.ns() + 40000;
  for (int g = 0; g < gate_count; g++) {
    const GateSetup& setup = gates[g];
    env.write_ok(RBT_SG_BASE_LO(g), static_cast<uint32_t>(base));
    env.write_ok(RBT_SG_BASE_HI(g), static_cast<uint32_t>(base >> 32));
    env.write_ok(RBT_SG_CYCLE(g), setup.cycle_ns);
    env.write_ok(RBT_SG_LEN(g), static_cast<uint32_t>(setup.entries.size()));
    for (size_t i = 0; i < setup.entries.size(); i++) env.write_ok(RBT_SG_ADMIN(g, i), setup.entries[i]);
    setup_stream(env, handle_base + g, 0, RBT_FILTER_ENABLE | RBT_FILTER_GATE(g));
  }
  stream_flip(env);
  for (int g = 0; g < gate_count; g++) env.write_ok(RBT_SG_CTRL(g), gates[g].ctrl | RBT_SG_CTRL_CHANGE);
  check(!env.top_irq(), "SGATE interrupt before any list change happened");

  // Frames whose header would meet a gate edge are put off by 100 ns, so
  // every frame samples a settled gate.
  PacedSender pacer(env);
  const uint64_t stop_ns      = base + 70000;
  const uint64_t enable_ns    = base + 35000;
  bool           enabled      = false;
  int            frames       = 0;
  int            put_off      = 0;
  while (env.time.ns() < stop_ns) {
    if (!enabled && env.time.ns() >= enable_ns && pacer.ready(0)) {
      env.run(300);
      env.write_ok(RBT_SG_CTRL(4), gates[4].ctrl | RBT_SG_CTRL_ENABLE);
      env.run(300);
      enabled = true;
    }
    if (pacer.ready(0) && env.rng() % 4 == 0) {
      int    g      = static_cast<int>(env.rng() % gate_count);
      size_t length = 64 + env.rng() % 200;
      uint64_t now  = env.time.ns();
      uint64_t to   = now + 600;
      if (env.model.sgate_settled(g, now - 200, to)) {
        pacer.send(0, stream_spec(handle_base + g, 0, length, false));
        frames++;
      } else {
        put_off++;
        env.run(48);
      }
    }
    env.tick();
  }
  env.finish();

  uint32_t irq = env.read_ok(RBT_IRQ_STATUS);
  check(irq & RBT_IRQ_SGATE, format("IRQ_STATUS 0x%02x without SGATE after the list changes", irq));
  env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_SGATE);
  for (int g = 0; g < gate_count; g++) {
    uint32_t cycle  = env.read_ok(RBT_SG_OPER_CYCLE(g));
    uint64_t change = env.read64(RBT_SG_CHANGE_LO(g));
    check(cycle == gates[g].cycle_ns, format("SG_OPER_CYCLE of gate %d reads %u", g, cycle));
    check(change == base, format("SG_CHANGE of gate %d reads %llu, expected %llu", g, (unsigned long long)change,
                                 (unsigned long long)base));
    check_filter(env, handle_base + g);
    env.figure(format("gate%d_passing", g), env.model.filters[handle_base + g].passing, "frames");
    env.figure(format("gate%d_dropped", g), env.model.filters[handle_base + g].gate_drop, "frames");
  }
  env.figure("gated_frames", frames, "frames");
  env.figure("frames_put_off", put_off, "times");
}

// ----------------------------------------------------------------------------
// psfp_oversize
// ----------------------------------------------------------------------------
void test_psfp_oversize(Env& env) {
  start(env);
  const int plain   = 50;
  const int blocker = 51;
  const int open    = 52;
  setup_stream(env, plain, 0, RBT_FILTER_ENABLE);
  setup_stream(env, blocker, 0, RBT_FILTER_ENABLE | RBT_FILTER_BLOCK_OVERSIZE);
  setup_stream(env, open, 0, RBT_FILTER_ENABLE);
  env.write_ok(RBT_PSFP_MAX_SDU(plain), 600);
  env.write_ok(RBT_PSFP_MAX_SDU(blocker), 600);
  stream_flip(env);

  auto frame = [&](int handle, size_t length, bool fcs_error = false) {
    Frame out;
    out.bytes     = build_frame(stream_spec(handle, 0, length, false));
    out.fcs_error = fcs_error;
    env.send(0, out);
  };
  auto settle = [&] {
    env.run_until([&] { return env.traffic_idle(); }, 200000, "receive queues to empty");
    env.run(300);
  };

  // without blocking: the limit is on the stored length, tag removed
  for (size_t length : {64, 603, 604, 605, 1000, 1522, 300, 605, 64}) frame(plain, length);
  frame(plain, 900, true);
  frame(plain, 200, true);
  for (int i = 0; i < 20; i++) frame(open, 64 + env.rng() % 1459);

  // with blocking: frames after the oversize one are dropped until cleared
  for (size_t length : {100, 604, 605, 64, 300}) frame(blocker, length);
  settle();
  uint32_t cfg = env.read_ok(RBT_PSFP_FILTER_CFG(blocker));
  check(cfg & RBT_FILTER_BLOCKED, format("FILTER_CFG 0x%05x without the blocked flag after an oversize frame", cfg));

  env.write_ok(RBT_PSFP_FILTER_CFG(blocker), RBT_FILTER_ENABLE | RBT_FILTER_BLOCK_OVERSIZE | RBT_FILTER_BLOCKED);
  for (size_t length : {64, 200}) frame(blocker, length);
  settle();
  cfg = env.read_ok(RBT_PSFP_FILTER_CFG(blocker));
  check(cfg & RBT_FILTER_BLOCKED, "writing the blocked flag as 1 cleared it");

  env.write_ok(RBT_PSFP_FILTER_CFG(blocker), RBT_FILTER_ENABLE | RBT_FILTER_BLOCK_OVERSIZE);
  cfg = env.read_ok(RBT_PSFP_FILTER_CFG(blocker));
  check(!(cfg & RBT_FILTER_BLOCKED), "writing the blocked flag as 0 left it set");
  for (size_t length : {64, 604, 1522, 70}) frame(blocker, length);
  settle();
  env.finish();

  for (int filter : {plain, blocker, open}) {
    check_filter(env, filter);
    env.figure(format("filter%d_passing", filter), env.model.filters[filter].passing, "frames");
    env.figure(format("filter%d_sdu_drop", filter), env.model.filters[filter].sdu_drop, "frames");
    env.figure(format("filter%d_gate_drop", filter), env.model.filters[filter].gate_drop, "frames");
  }
}

}  // namespace tb
