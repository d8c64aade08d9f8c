// ============================================================================
// test_live.cpp : live reconfiguration under best-effort overload
// ============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <vector>

#include "admit_bench.h"
#include "admit_traffic.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "verilated.h"

namespace tb {

void test_uc1_live(Env& env);
void test_uc1_sgate_edges(Env& env);

namespace {

// The changes are split over parts that run side by side. The harness make
// include lists one test per part.
constexpr int LIVE_CHANGES = 1000;
constexpr int LIVE_PARTS   = 20;

constexpr int      MAX_STREAMS     = 32;
constexpr int      INITIAL_STREAMS = 20;
constexpr int      FIRST_HANDLE    = 32;
constexpr uint32_t ACC_LAT         = 400000;
constexpr uint64_t FIRST_LEAD_NS   = 12000;
constexpr uint64_t SWAP_LEAD_NS    = 6000;
constexpr uint64_t SWAP_GUARD_NS   = 4000;
constexpr uint64_t PLAN_LEAD_NS    = 14000;
constexpr uint64_t END_SLACK_NS    = 2000;
constexpr uint64_t PAUSE_LIMIT     = 20000;
constexpr uint64_t PAUSE_SLACK     = 64;
constexpr uint64_t QUIET_LIMIT     = 200000;
constexpr int      BE_HANDLE       = 1;
constexpr uint32_t RESERVED_CELLS  = 128;
constexpr uint32_t RESERVED_NODES  = 128;
constexpr uint8_t  RESERVED        = 0xC0;

// Best effort takes class 0 toward the 1 Gb/s ports and class 1 toward the
// 10 Gb/s ports, each with its own small pool, so that the slow queues
// cannot hold every node while the fast egress runs dry.
struct BestEffort {
  int      cls;
  uint32_t cells;
  uint32_t nodes;
};
const BestEffort BE_CLASSES[] = {{0, 36, 12}, {1, 120, 60}};

// Each 10 Gb/s port sends 40% of its frames to every 1 Gb/s port and the rest
// to the other 10 Gb/s port, and each 1 Gb/s port sends to both 10 Gb/s
// ports, so every egress is oversubscribed.
constexpr uint8_t SLOW_PORTS = 0xFC;
constexpr uint8_t FAST_PORTS = 0x03;
uint64_t best_effort_mac(int port, bool slow) { return 0x02000000BE00ull | (slow ? 0x10u : 0x20u) | uint64_t(port); }

enum Kind { LIST_SWAP, STREAM_ADD, STREAM_REMOVE, METER_CHANGE, ADMISSION_COMMIT, KINDS };
const char* const KIND_NAMES[KINDS] = {"list_swap", "stream_add", "stream_remove", "meter_change",
                                       "admission_commit"};

// ----------------------------------------------------------------------------
// Lists
// ----------------------------------------------------------------------------
// Every list opens all classes for at least 14 us, so that a full-size
// best-effort frame fits at 1 Gb/s, and closes class 6 or 7 in at most one
// short entry, so that most adds stay finite.
GateList live_list(std::mt19937_64& rng, uint32_t cycle, uint64_t base, bool preempt) {
  auto op = [&] {
    if (!preempt || rng() % 5) return uint8_t(RBT_SCH_OP_SET_GATES);
    return uint8_t(rng() % 2 ? RBT_SCH_OP_SET_AND_HOLD : RBT_SCH_OP_SET_AND_RELEASE);
  };

  GateList list;
  list.base      = base;
  list.cycle     = cycle;
  list.cycle_ext = rng() % 3 ? 0 : static_cast<uint32_t>(rng() % (cycle / 4));

  std::vector<GateEntry> middle;
  int count = static_cast<int>(rng() % 3);
  for (int i = 0; i < count; i++)
    middle.push_back({static_cast<uint8_t>(rng() | RESERVED), op(), 500 + static_cast<uint32_t>(rng() % 2500)});
  if (rng() % 3) {
    uint8_t  shut     = rng() % 3 == 0 ? RESERVED : static_cast<uint8_t>(1u << (6 + rng() % 2));
    uint32_t interval = 800 + static_cast<uint32_t>(rng() % (rng() % 4 ? 1700 : 5200));
    middle.push_back({static_cast<uint8_t>(rng() & ~shut), op(), interval});
  }
  std::shuffle(middle.begin(), middle.end(), rng);

  uint32_t open = 14000 + static_cast<uint32_t>(rng() % 3000);
  list.entries.push_back({0xFF, op(), open});
  uint32_t used = open;
  for (const GateEntry& item : middle) {
    if (used + item.interval + 1000 > cycle) break;
    list.entries.push_back(item);
    used += item.interval;
  }
  list.entries.push_back({static_cast<uint8_t>(rng() | RESERVED | 1u), op(), cycle - used});
  return list;
}

// ----------------------------------------------------------------------------
// Traffic, latency and changes
// ----------------------------------------------------------------------------
class LiveBench {
 public:
  LiveBench(Env& environment, AdmitBench& admit) : env(environment), bench(admit), traffic(environment) {
    traffic.stream_mac_base = 0x02000000D000ull;
    traffic.plan_lead_ns    = PLAN_LEAD_NS;
    traffic.end_slack_ns    = END_SLACK_NS;
    traffic.be_on           = false;
    traffic.best_effort     = [this](int port, FrameSpec& spec) {
      bool slow = fast_port(port) && env.rng() % 5 < 2;
      spec.da   = best_effort_mac(port, slow);
      if (fast_port(port) && !slow) {
        spec.vid = 1;
        spec.pcp = 1;
      }
      return true;
    };
  }

  Env&         env;
  AdmitBench&  bench;
  AdmitTraffic traffic;
  int          next_handle = FIRST_HANDLE;
  int          next_meter  = 0;

  std::vector<TrafficStream>& streams = traffic.streams;

  std::array<uint64_t, KINDS> done{};
  std::array<uint64_t, KINDS> refused{};
  uint64_t pause_cycles = 0;

  // BOUND of the reserved classes after a decision on the port, compared with
  // the model. A copy that waits while a reservation is added on its port is
  // measured against the larger bound.
  void take_bounds(int port) {
    for (int c = 6; c < NUM_CLASSES; c++) {
      bench.check_class(port, c);
      traffic.set_bound(port, c, bench.read(RBT_AD_BOUND(port, c)));
    }
  }

  // ------------------------------------------------------------------------
  // Requests
  // ------------------------------------------------------------------------
  // A pending change near its change time takes effect before the next
  // request on its port, so that the model decides under the same list.
  void swap_due(bool all) {
    uint64_t now = env.time.ns();
    for (int p = 0; p < NUM_PORTS; p++) {
      if (!bench.model.pending(p)) continue;
      if (bench.model.change_time(p) + 200 <= now || (all && bench.model.change_time(p) <= now + SWAP_GUARD_NS))
        bench.wait_swap(p);
    }
  }

  void before_request(int port) {
    if (bench.model.pending(port) && bench.model.change_time(port) <= env.time.ns() + SWAP_GUARD_NS)
      bench.wait_swap(port);
  }

  bool decide(const AdmitRequest& request) {
    before_request(request.port);
    bench.push(request);
    bool accepted = bench.pending_results.back().second.accepted;
    bench.collect_all();
    take_bounds(request.port);
    return accepted;
  }

  AdmitRequest add_request(const TrafficStream& stream, int port, bool flip) {
    AdmitRequest request;
    request.kind             = AdmitKind::add;
    request.handle           = stream.handle;
    request.port             = port;
    request.flip             = flip;
    request.params.cls       = stream.cls;
    request.params.max_frame = stream.max_frame;
    request.params.fpi       = stream.fpi;
    request.params.acc_lat   = ACC_LAT;

    // A handle keeps one budget on every port. A new one is spread around
    // its bound, so that about one add in six misses it.
    const Reservation* held = bench.model.params_of(stream.handle);
    if (held) {
      request.params.budget = held->budget;
    } else {
      uint64_t extra = uint64_t(stream.fpi) * bench.model.wire(port, stream.max_frame);
      uint64_t bound = bench.model.bounds(port, stream.cls, extra).larger();
      if (bound == INFINITE_BOUND || bound > 20000000) bound = 20000000;
      request.params.budget = static_cast<uint32_t>(ACC_LAT + bound * (85 + env.rng() % 300) / 100);
    }
    return request;
  }

  AdmitRequest remove_request(const TrafficStream& stream, int port) {
    AdmitRequest request;
    request.kind       = AdmitKind::remove;
    request.handle     = stream.handle;
    request.port       = port;
    request.params.cls = stream.cls;
    return request;
  }

  void follow_admission(const TrafficStream& stream) {
    env.model.admitted_ports[stream.handle] = bench.model.admitted(stream.handle);
  }

  // Frames of a stream whose reservation changes are held back until the
  // last one has entered, because its class is decided in the frame.
  void pause(TrafficStream& stream) {
    uint64_t start = env.cycle;
    stream.paused  = true;
    env.run_until([&] { return stream.in_flight == 0; }, PAUSE_LIMIT, "a paused stream to enter");
    env.run(PAUSE_SLACK);
    pause_cycles += env.cycle - start;
  }

  // stream table
  void table_command(const TrafficStream& stream, uint32_t command) {
    table_command(stream, command, traffic.stream_mac(stream.handle), TRAFFIC_STREAM_VID);
  }

  void table_command(const TrafficStream& stream, uint32_t command, uint64_t mac, uint16_t vid) {
    bench.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(mac));
    bench.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(mac >> 32, vid, RBT_ST_KIND_DA));
    if (command == RBT_ST_CMD_INSERT) bench.write_ok(RBT_ST_ENTRY, RBT_ST_ENTRY_VAL(stream.handle, stream.mask));
    bench.write_ok(RBT_ST_CMD, command);
    uint32_t result = RBT_ST_RESULT(bench.read(RBT_ST_CMD_STATUS));
    if (result != env.model.last_result)
      throw Failure(format("stream table command %u for handle %d gave result %u, expected %u", command,
                           stream.handle, result, env.model.last_result));
  }

  void wait_copy() {
    uint64_t start = env.cycle;
    while (bench.read(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
      if (env.cycle - start > 100000) throw Failure("stream table copy after FLIP never finished");
  }

  // Meters are set well above every stream rate and burst, so that each
  // frame stays green far from a threshold whatever the change.
  void write_meter(int meter) {
    uint32_t cir = (1u << 20) / 2 + static_cast<uint32_t>(env.rng() % (3u << 20));
    uint32_t eir = static_cast<uint32_t>(env.rng() % (2u << 20));
    uint32_t cbs = 20000 + static_cast<uint32_t>(env.rng() % 40000);
    uint32_t ebs = static_cast<uint32_t>(env.rng() % 20000);
    bench.write_ok(RBT_METER_CIR(meter), cir);
    bench.write_ok(RBT_METER_EIR(meter), eir);
    bench.write_ok(RBT_METER_CBS(meter), cbs);
    bench.write_ok(RBT_METER_EBS(meter), ebs);
    bench.write_ok(RBT_METER_CFG(meter), env.rng() % 2 ? RBT_METER_COUPLING : 0u);
  }

  // ------------------------------------------------------------------------
  // Changes
  // ------------------------------------------------------------------------
  bool list_swap() {
    int port = static_cast<int>(env.rng() % NUM_PORTS);
    if (bench.model.pending(port)) return false;
    uint32_t cycle    = traffic.cycle_ns;
    uint64_t grid     = traffic.grid_ns;
    uint64_t earliest = env.time.ns() + SWAP_LEAD_NS + env.rng() % cycle;
    uint64_t base     = grid + ((earliest - grid) / cycle + 1) * cycle;
    bench.program_list(port, live_list(env.rng, cycle, base, env.preempt_en));
    bench.request_change(port);
    bench.collect_all();
    if (bench.model.pending(port)) {
      env.model.sched.confirm_change(port, bench.model.change_time(port));
    } else {
      env.model.sched.refuse_change(port);
      refused[LIST_SWAP]++;
    }
    take_bounds(port);
    return true;
  }

  // The bursts of every ingress and every egress port take at most half of
  // the list cycle at line rate, because a bound holds only for traffic that
  // the port can carry in each cycle. Copies that a port does not admit
  // count too.
  bool fits(const TrafficStream& stream) const {
    uint64_t half = traffic.cycle_ns / 2;
    if (traffic.port_load_ns(stream.ingress) + burst_ns(stream) > half) return false;
    for (int port = 0; port < NUM_PORTS; port++) {
      if (!((stream.mask >> port) & 1)) continue;
      uint64_t units = uint64_t(stream.fpi) * bench.model.wire(port, stream.max_frame);
      for (const TrafficStream& other : streams)
        if (other.live && ((other.mask >> port) & 1)) units += uint64_t(other.fpi) * bench.model.wire(port, other.max_frame);
      if (units > 10 * half) return false;
    }
    return true;
  }

  bool stream_add() {
    if (live_count() >= MAX_STREAMS) return false;

    // Two streams in three enter at a 10 Gb/s port, and a 1 Gb/s port
    // carries at most one stream.
    TrafficStream stream;
    stream.live    = false;
    stream.ingress = env.rng() % 3 ? static_cast<int>(env.rng() % 2) : 2 + static_cast<int>(env.rng() % 6);
    for (const TrafficStream& other : streams)
      if (other.live && other.ingress == stream.ingress && !fast_port(stream.ingress)) return false;
    stream.handle = next_handle++;
    int first     = (stream.ingress + 1 + static_cast<int>(env.rng() % (NUM_PORTS - 1))) % NUM_PORTS;
    if (fast_port(stream.ingress) && env.rng() % 4) first = 1 - stream.ingress;
    stream.mask = static_cast<uint8_t>(1u << first);
    if (env.rng() % 2) {
      int second = (stream.ingress + 1 + static_cast<int>(env.rng() % (NUM_PORTS - 1))) % NUM_PORTS;
      stream.mask |= static_cast<uint8_t>(1u << second);
    }

    // Streams between the 10 Gb/s ports send 4 to 16 short frames a cycle,
    // the others at most four or two. A burst that does not fit is halved.
    stream.cls = 6 + static_cast<int>(env.rng() % 2);
    bool slow  = (stream.mask & SLOW_PORTS) || !fast_port(stream.ingress);
    if (slow) {
      stream.max_frame = 64 + static_cast<uint32_t>(env.rng() % 237);
      stream.fpi       = 1 + static_cast<uint32_t>(env.rng() % (fast_port(stream.ingress) ? 4 : 2));
    } else {
      stream.max_frame = 64 + static_cast<uint32_t>(env.rng() % 37);
      stream.fpi       = 4 + static_cast<uint32_t>(env.rng() % 13);
    }
    while (!fits(stream) && stream.fpi > 1) stream.fpi /= 2;
    if (!fits(stream)) return false;
    if (env.rng() % 3 == 0) {
      stream.meter = next_meter++;
      write_meter(stream.meter);
      bench.write_ok(RBT_PSFP_FILTER_CFG(stream.handle), RBT_FILTER_ENABLE | RBT_FILTER_METER(stream.meter));
    }

    // The key is staged in the shadow bank, and the accepted add flips it
    // live in the same cycle as the reservation.
    table_command(stream, RBT_ST_CMD_INSERT);
    bool accepted = decide(add_request(stream, first, true));
    if (accepted) {
      env.model.active = env.model.shadow;
      stream.live      = true;
    } else {
      env.model.shadow = env.model.active;
      refused[STREAM_ADD]++;
    }
    follow_admission(stream);
    streams.push_back(stream);
    return true;
  }

  int live_count() const {
    int count = 0;
    for (const TrafficStream& stream : streams) count += stream.live;
    return count;
  }

  TrafficStream* pick_live() {
    std::vector<int> live;
    for (int s = 0; s < int(streams.size()); s++)
      if (streams[s].live) live.push_back(s);
    if (live.empty()) return nullptr;
    return &streams[live[env.rng() % live.size()]];
  }

  bool stream_remove() {
    TrafficStream* stream = pick_live();
    if (!stream) return false;
    pause(*stream);
    uint8_t held = bench.model.admitted(stream->handle);
    for (int port = 0; port < NUM_PORTS; port++)
      if ((held >> port) & 1) decide(remove_request(*stream, port));
    follow_admission(*stream);
    table_command(*stream, RBT_ST_CMD_DELETE);
    bench.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
    wait_copy();
    stream->live = false;
    return true;
  }

  bool meter_change() {
    TrafficStream* stream = pick_live();
    if (!stream) return false;
    if (stream->meter < 0) {
      stream->meter = next_meter++;
      write_meter(stream->meter);
      bench.write_ok(RBT_PSFP_FILTER_CFG(stream->handle), RBT_FILTER_ENABLE | RBT_FILTER_METER(stream->meter));
    } else {
      write_meter(stream->meter);
    }
    return true;
  }

  // An add on a port of the stream mask that does not hold it, a removal
  // from one of two ports, or a removal and a new add on a single port
  bool admission_commit() {
    TrafficStream* stream = pick_live();
    if (!stream) return false;
    uint8_t held  = bench.model.admitted(stream->handle);
    uint8_t spare = stream->mask & static_cast<uint8_t>(~held);
    pause(*stream);
    bool accepted = true;
    if (spare) {
      int port = __builtin_ctz(spare);
      accepted = decide(add_request(*stream, port, false));
    } else if (__builtin_popcount(held) > 1) {
      int port = env.rng() % 2 ? __builtin_ctz(held) : 31 - __builtin_clz(held);
      accepted = decide(remove_request(*stream, port));
    } else {
      int port = __builtin_ctz(held);
      decide(remove_request(*stream, port));
      follow_admission(*stream);
      accepted = decide(add_request(*stream, port, false));
    }
    if (!accepted) refused[ADMISSION_COMMIT]++;
    follow_admission(*stream);
    stream->paused = false;
    return true;
  }

  bool change(Kind kind) {
    switch (kind) {
      case LIST_SWAP:        return list_swap();
      case STREAM_ADD:       return stream_add();
      case STREAM_REMOVE:    return stream_remove();
      case METER_CHANGE:     return meter_change();
      default:               return admission_commit();
    }
  }

  // Stream traffic stops and every measured copy leaves.
  void quiet() {
    traffic.streams_on = false;
    traffic.be_on      = false;
    for (auto& queue : traffic.due) queue.clear();
    uint64_t start = env.cycle;
    while (!traffic.waiting.empty()) {
      if (env.cycle - start > QUIET_LIMIT)
        throw Failure(format("%zu admitted copies still not sent %llu cycles after the streams stopped",
                             traffic.waiting.size(), (unsigned long long)QUIET_LIMIT));
      env.tick();
    }
  }
};

void run_live(Env& env, int part) {
  int         wanted    = LIVE_CHANGES / LIVE_PARTS;
  const char* count_arg = env.context->commandArgsPlusMatch("live_changes=");
  if (count_arg[0]) wanted = std::atoi(count_arg + std::strlen("+live_changes="));

  // Each part draws its own list cycle, changes and traffic from its own seed.
  uint64_t seed = env.options.seed * 1000003ull + 15485863ull * static_cast<uint64_t>(part + 1);
  env.rng.seed(seed);
  env.figure(format("live_part_of_%d", LIVE_PARTS), part, "");
  env.figure("live_seed", static_cast<double>(seed), "");

  env.reset();
  AdmitBench bench(env);
  bench.mirror = true;
  if (env.options.store_only) bench.write_ok(RBT_BUF_CTRL, 0);
  LiveBench live(env, bench);
  static const uint32_t CYCLES[] = {18000, 20000, 22000};
  AdmitTraffic& traffic = live.traffic;
  traffic.cycle_ns = CYCLES[env.rng() % 3];
  env.figure("list_cycle", traffic.cycle_ns, "ns");

  // ports, classes and buffer limits
  for (int p = 0; p < NUM_PORTS; p++)
    bench.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, fast_port(p) ? 0 : 1, fast_port(p) ? 0 : FAST_PORTS));
  for (int c = 6; c < NUM_CLASSES; c++) {
    bench.write_ok(RBT_BUF_CELL_RESERVED(c), RESERVED_CELLS);
    bench.write_ok(RBT_BUF_NODE_RESERVED(c), RESERVED_NODES);
  }
  for (const BestEffort& best : BE_CLASSES) {
    bench.write_ok(RBT_BUF_CELL_SHARED_MAX(best.cls), best.cells);
    bench.write_ok(RBT_BUF_NODE_SHARED_MAX(best.cls), best.nodes);
  }
  env.droppable_classes = 0x03;
  for (int p = 0; p < NUM_PORTS; p++) bench.set_classes(p, RESERVED, 0);

  // best-effort keys of the 10 Gb/s ports
  for (int p = 0; p < 2; p++) {
    for (bool slow : {true, false}) {
      TrafficStream key;
      key.handle = BE_HANDLE + 2 * p + slow;
      key.mask   = slow ? SLOW_PORTS : static_cast<uint8_t>(1u << (1 - p));
      live.table_command(key, RBT_ST_CMD_INSERT, best_effort_mac(p, slow), 1);
    }
  }
  bench.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  live.wait_copy();

  // Best effort starts, then every port takes its first list on one grid.
  traffic.hook(true);
  traffic.be_on   = true;
  traffic.grid_ns = env.time.ns() + FIRST_LEAD_NS;
  for (int p = 0; p < NUM_PORTS; p++) {
    bench.program_list(p, live_list(env.rng, traffic.cycle_ns, traffic.grid_ns, env.preempt_en));
    bench.request_change(p);
  }
  bench.collect_all();
  for (int p = 0; p < NUM_PORTS; p++) {
    env.model.sched.confirm_change(p, bench.model.change_time(p));
    bench.wait_swap(p);
    live.take_bounds(p);
  }
  traffic.next_cycle = (env.time.ns() - traffic.grid_ns) / traffic.cycle_ns + 1;
  traffic.streams_on = true;

  // A first set of streams is admitted before the changes start, so that
  // every change meets running streams.
  for (int tries = 0; tries < 3 * INITIAL_STREAMS && live.live_count() < INITIAL_STREAMS; tries++)
    live.stream_add();
  live.refused[STREAM_ADD] = 0;
  env.figure("initial_streams", live.live_count(), "streams");

  // changes
  static const int WEIGHTS[KINDS] = {20, 20, 10, 15, 35};
  auto started = std::chrono::steady_clock::now();
  int  changes = 0;
  while (changes < wanted) {
    live.swap_due(false);
    int roll = static_cast<int>(env.rng() % 100);
    int kind = 0;
    while (roll >= WEIGHTS[kind]) roll -= WEIGHTS[kind++];
    if (!live.change(static_cast<Kind>(kind))) continue;
    live.done[kind]++;
    changes++;
    env.run(env.rng() % 600);
    if (changes % 20 == 0 || env.options.trace) {
      std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
      std::printf("changes %d: cycle %llu, %d streams, %llu stream frames, %llu copies measured, worst ratio "
                  "%.3f, %llu late, %.0f s\n",
                  changes, (unsigned long long)env.cycle, live.live_count(), (unsigned long long)traffic.stream_frames,
                  (unsigned long long)traffic.copies(), traffic.worst_ratio(), (unsigned long long)traffic.late,
                  wall.count());
      std::fflush(stdout);
    }
  }
  live.swap_due(true);
  bench.check_state();

  // Traffic stops, and a best-effort frame that waits for its window is let
  // out before the end checks.
  live.quiet();
  uint64_t drain_start = env.cycle;
  while ((env.read_ok(RBT_BUF_FREE_CELLS) & 0xFFFu) != 2048 || !env.traffic_idle()) {
    if (env.cycle - drain_start > QUIET_LIMIT) break;
    env.run(200);
  }
  traffic.unhook();
  env.finish();
  uint32_t drops = env.read_ok(RBT_BUF_CLASS_DROPS(6)) + env.read_ok(RBT_BUF_CLASS_DROPS(7));

  // figures
  for (int kind = 0; kind < KINDS; kind++) {
    env.figure(format("changes_%s", KIND_NAMES[kind]), static_cast<double>(live.done[kind]), "changes");
    env.figure(format("changes_%s_refused", KIND_NAMES[kind]), static_cast<double>(live.refused[kind]),
               "changes");
  }
  env.figure("changes", changes, "changes");
  env.figure("streams_drawn", static_cast<double>(live.streams.size()), "streams");
  env.figure("stream_frames_sent", static_cast<double>(traffic.stream_frames), "frames");
  uint64_t best_effort = 0;
  for (uint64_t count : traffic.be_frames) best_effort += count;
  env.figure("best_effort_frames_sent", static_cast<double>(best_effort), "frames");
  env.figure("frames_checked", static_cast<double>(env.scoreboard.delivered), "copies");
  CopyFigures worst = traffic.worst() ? *traffic.worst() : CopyFigures{};
  env.figure("admitted_copies_measured", static_cast<double>(traffic.copies()), "copies");
  env.figure("late_copies", static_cast<double>(traffic.late), "copies");
  env.figure("worst_latency", static_cast<double>(worst.worst), "cycles");
  env.figure("worst_latency_bound", worst.bound, "x 0.1 ns");
  env.figure("worst_latency_to_bound", worst.worst_ratio, "");
  env.figure("stream_pause", static_cast<double>(live.pause_cycles), "cycles");
  const GateChecker& checker = env.gate_checker;
  env.figure("gate_cycles_checked", static_cast<double>(checker.checked_cycles), "cycles");
  env.figure("gate_edges", static_cast<double>(checker.gate_edges), "edges");
  env.figure("hold_edges", static_cast<double>(checker.hold_edges), "edges");
  for (size_t lag = 0; lag < checker.edge_lag.size(); lag++)
    env.figure(format("gate_edges_at_lag_%zu", lag), static_cast<double>(checker.edge_lag[lag]), "edges");
  uint64_t swaps = 0;
  for (int p = 0; p < NUM_PORTS; p++) swaps += env.model.sched.swap_count(p);
  env.figure("list_swaps_taken", static_cast<double>(swaps), "changes");
  env.figure("register_accesses", static_cast<double>(env.axil.accesses), "accesses");

  if (drops) throw Failure(format("CLASS_DROPS of the reserved classes 6 and 7 read %u, expected 0", drops));
  if (env.scoreboard.dropped == 0) throw Failure("no best-effort copy was dropped, so no egress was overloaded");
  if (traffic.copies() == 0) throw Failure("no admitted copy was measured");
  if (traffic.late)
    throw Failure(format("%llu admitted copies above their bound, first: %s", (unsigned long long)traffic.late,
                         traffic.first_late.c_str()));
}

}  // namespace

// The part is the number at the end of the test name.
void test_uc1_live(Env& env) {
  const std::string& name   = env.options.test;
  size_t             digits = name.find_last_not_of("0123456789") + 1;
  if (digits == name.size()) throw Failure(format("testbench: test name %s has no part number", name.c_str()));
  int part = std::atoi(name.c_str() + digits);
  if (part >= LIVE_PARTS) throw Failure(format("testbench: part %d of %d live parts", part, LIVE_PARTS));

  auto started = std::chrono::steady_clock::now();
  auto report  = [&] {
    std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
    env.figure("cycles", static_cast<double>(env.cycle), "cycles");
    env.figure("wall_time", wall.count(), "s");
  };
  try {
    run_live(env, part);
  } catch (const Failure&) {
    env.on_cycle_hook = nullptr;
    env.on_rx_hook    = nullptr;
    env.on_tx_hook    = nullptr;
    report();
    throw;
  }
  report();
}

// ----------------------------------------------------------------------------
// uc1_sgate_edges
// ----------------------------------------------------------------------------
namespace {

// Every ingress port sends to its partner through a stream gate of its own.
// All eight gates switch together every EDGE_INTERVAL_NS, open and closed
// in turn, and each port places one frame around every edge.
constexpr uint32_t EDGE_INTERVAL_NS = 2000;
constexpr int      EDGE_FIRST       = 2;
constexpr int      EDGE_LAST        = 41;
constexpr int      EDGE_HANDLE      = 400;
constexpr int      EDGE_PCP         = 3;
constexpr int      EDGE_NEAR_FIRST  = -12;
constexpr int      EDGE_NEAR_LAST   = 4;
constexpr int      EDGE_FAR_FIRST   = -66;
constexpr int      EDGE_FAR_LAST    = -40;
constexpr uint64_t EDGE_BASE_LEAD   = 20000;
constexpr uint64_t EDGE_DRAIN_LIMIT = 100000;

// The filters read the gate for a frame F + W cycles after its header beat.
// F is fixed by the frame kind and W is the wait for the lookup slot and the
// entry arbiter, at most the figure below per ingress speed.
constexpr int64_t START_WAIT_MAX_10G = 37;
constexpr int64_t START_WAIT_MAX_1G  = 48;

// The state that the filters read changes in the cycle after the first one
// whose sampled time is at or after the edge, E1 + 1.
constexpr int64_t SGATE_CHANGE_FIRST = 1;
constexpr int64_t SGATE_CHANGE_LAST  = 1;

int64_t start_fixed(bool tagged, int64_t beat1_to_header) {
  return tagged ? std::max<int64_t>(6, 11 - beat1_to_header) : 11;
}

struct EdgeFrame {
  int      port    = 0;
  int      edge    = 0;
  uint64_t sent    = 0;
  uint64_t header  = 0;
  int64_t  fixed   = 0;
  bool     entered = false;
  bool     arrived = false;
};

uint64_t edge_mac(int port) { return 0x02000000E000ull | static_cast<uint64_t>(port); }

// The bridge model does not see these writes, so it forwards every edge frame
// as if it had no filter, and the test judges the gate itself.
void unmodelled_write(Env& env, uint32_t address, uint32_t data) {
  env.start_write(address, data);
  env.run_until([&] { return env.axil.write_done; }, 100000, format("write to 0x%05x", address).c_str());
  if (env.axil.write_resp != RESP_OKAY)
    throw Failure(format("write of 0x%08x to 0x%05x answered %d", data, address, env.axil.write_resp));
}

// Gate state after edge k: entry 0 (open) starts on the even edges.
bool open_after(int edge) { return edge % 2 == 0; }

}  // namespace

void test_uc1_sgate_edges(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();

  // streams
  for (int p = 0; p < NUM_PORTS; p++) {
    uint64_t mac = edge_mac(p);
    env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(mac));
    env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(mac >> 32, TRAFFIC_STREAM_VID, RBT_ST_KIND_DA));
    env.write_ok(RBT_ST_ENTRY, RBT_ST_ENTRY_VAL(EDGE_HANDLE + p, 1u << (p ^ 1)));
    env.write_ok(RBT_ST_CMD, RBT_ST_CMD_INSERT);
  }
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  uint64_t copy_start = env.cycle;
  while (env.read_ok(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
    if (env.cycle - copy_start > 100000) throw Failure("stream table copy after FLIP never finished");

  // gates and filters
  uint64_t base = (env.time.ns() + EDGE_BASE_LEAD) / 1000 * 1000;
  for (int p = 0; p < NUM_PORTS; p++) {
    unmodelled_write(env, RBT_SG_CYCLE(p), 2 * EDGE_INTERVAL_NS);
    unmodelled_write(env, RBT_SG_LEN(p), 2);
    unmodelled_write(env, RBT_SG_ADMIN(p, 0), RBT_SG_ENTRY(1, 0, 0, EDGE_INTERVAL_NS));
    unmodelled_write(env, RBT_SG_ADMIN(p, 1), RBT_SG_ENTRY(0, 0, 0, EDGE_INTERVAL_NS));
    unmodelled_write(env, RBT_SG_BASE_LO(p), static_cast<uint32_t>(base));
    unmodelled_write(env, RBT_SG_BASE_HI(p), static_cast<uint32_t>(base >> 32));
    unmodelled_write(env, RBT_PSFP_FILTER_CFG(EDGE_HANDLE + p), RBT_FILTER_ENABLE | RBT_FILTER_GATE(p));
  }
  for (int p = 0; p < NUM_PORTS; p++)
    unmodelled_write(env, RBT_SG_CTRL(p), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE | RBT_SG_CTRL_OPEN);
  if (env.time.ns() + 4000 > base + EDGE_FIRST * EDGE_INTERVAL_NS)
    throw Failure("testbench: the stream gates were set up after their first edge");
  env.droppable_classes = 1u << EDGE_PCP;

  // frames
  std::vector<EdgeFrame>  frames;
  std::map<uint32_t, int> frame_of_id;
  env.on_rx_hook = [&](int, const Frame& frame) {
    auto found = frame_of_id.find(frame.id);
    if (found == frame_of_id.end()) return;
    EdgeFrame& edge_frame = frames[found->second];
    Header     header     = parse_header(frame.bytes);
    size_t     beat       = (header.ether_offset + 1) / 8;
    edge_frame.header     = frame.beat_cycles.at(beat);
    edge_frame.fixed =
        start_fixed(header.tagged || header.rtag, static_cast<int64_t>(edge_frame.header - frame.beat_cycles.at(1)));
    edge_frame.entered    = true;
  };
  env.on_tx_hook = [&](const TxCollected& collected) {
    uint32_t id = 0;
    if (!find_id(collected.frame.bytes, id)) return;
    auto found = frame_of_id.find(id);
    if (found != frame_of_id.end()) frames[found->second].arrived = true;
  };

  // Each port aims the header beat of its frame at a random cycle near the
  // edge, where the earliest gate read may fall on E1 + 1, or far before it,
  // where the latest read may fall on E1. The aim uses the lead of the last frame of
  // the port, and where the header lands is taken from the receive MAC.
  std::array<int64_t, NUM_PORTS> lead{};
  for (int p = 0; p < NUM_PORTS; p++) lead[p] = fast_port(p) ? 7 : 62;
  std::vector<uint64_t> first_sample(EDGE_LAST + 1, 0);
  for (int edge = EDGE_FIRST; edge <= EDGE_LAST; edge++) {
    uint64_t edge_ns = base + uint64_t(edge) * EDGE_INTERVAL_NS;
    std::array<int64_t, NUM_PORTS> aim{};
    std::array<bool, NUM_PORTS>    sent{};
    for (int p = 0; p < NUM_PORTS; p++) {
      bool near  = env.rng() % 2;
      int  first = near ? EDGE_NEAR_FIRST : EDGE_FAR_FIRST;
      int  last  = near ? EDGE_NEAR_LAST : EDGE_FAR_LAST;
      aim[p]     = first + static_cast<int64_t>(env.rng() % static_cast<uint64_t>(last - first + 1));
      for (auto it = frames.rbegin(); it != frames.rend(); ++it)
        if (it->port == p && it->entered) {
          lead[p] = static_cast<int64_t>(it->header - it->sent);
          break;
        }
    }
    while (env.time.ns() < edge_ns + EDGE_INTERVAL_NS / 2) {
      uint64_t now = env.time.ns();
      if (!first_sample[edge] && now >= edge_ns) first_sample[edge] = env.cycle;
      int64_t to_edge = now >= edge_ns ? 0 : static_cast<int64_t>(((edge_ns - now) * 12 + 24) / 25);
      for (int p = 0; p < NUM_PORTS; p++) {
        if (sent[p] || to_edge + aim[p] > lead[p]) continue;
        FrameSpec spec;
        spec.da  = edge_mac(p);
        spec.sa  = 0x020000000300ull | static_cast<uint64_t>(p);
        spec.vid = TRAFFIC_STREAM_VID;
        spec.pcp = EDGE_PCP;
        EdgeFrame edge_frame;
        edge_frame.port = p;
        edge_frame.edge = edge;
        edge_frame.sent = env.cycle;
        frame_of_id[env.send(p, spec)] = static_cast<int>(frames.size());
        frames.push_back(edge_frame);
        sent[p] = true;
      }
      env.tick();
    }
  }
  uint64_t drain_start = env.cycle;
  while (!env.traffic_idle() && env.cycle - drain_start < EDGE_DRAIN_LIMIT) env.run(100);
  env.run(2000);
  env.on_rx_hook = nullptr;
  env.on_tx_hook = nullptr;

  // verdicts
  std::array<uint64_t, 3> judged{};
  std::array<uint64_t, NUM_PORTS> arrived{};
  std::array<uint64_t, NUM_PORTS> sent_count{};
  std::array<std::map<int64_t, std::array<uint64_t, 2>>, 2> by_read;
  uint64_t    wrong = 0;
  std::string first_wrong;
  for (const EdgeFrame& edge_frame : frames) {
    if (!edge_frame.entered) throw Failure(format("edge frame of port %d never entered", edge_frame.port));
    // E1 is the first cycle that samples a time at or after the edge. The
    // read falls from A + F to A + F + W, A being the cycle of the header beat.
    bool    fast     = fast_port(edge_frame.port);
    int64_t wait_max = fast ? START_WAIT_MAX_10G : START_WAIT_MAX_1G;
    int64_t read     = static_cast<int64_t>(edge_frame.header) + edge_frame.fixed -
                   static_cast<int64_t>(first_sample[edge_frame.edge]);
    int kind = read + wait_max < SGATE_CHANGE_FIRST ? 0 : read >= SGATE_CHANGE_LAST ? 2 : 1;
    judged[kind]++;
    sent_count[edge_frame.port]++;
    arrived[edge_frame.port] += edge_frame.arrived;
    by_read[fast][read][edge_frame.arrived == open_after(edge_frame.edge)]++;
    if (kind == 1) continue;
    bool open = kind == 2 ? open_after(edge_frame.edge) : !open_after(edge_frame.edge);
    if (edge_frame.arrived == open) continue;
    std::string text = format("port %d edge %d (%s): earliest read of the gate %lld cycles after the first "
                              "sample at or after the edge (header beat %lld, fixed part %lld), frame %s, expected "
                              "%s (Interface Specification, Filtering and Policing, Stream Gates)",
                              edge_frame.port, edge_frame.edge, open_after(edge_frame.edge) ? "opens" : "closes",
                              (long long)read, (long long)(read - edge_frame.fixed), (long long)edge_frame.fixed,
                              edge_frame.arrived ? "passed" : "dropped", open ? "passed" : "dropped");
    if (wrong++ < 8) std::printf("wrong: %s\n", text.c_str());
    if (first_wrong.empty()) first_wrong = text;
  }

  // filter counters
  for (int p = 0; p < NUM_PORTS; p++) {
    int      filter    = EDGE_HANDLE + p;
    uint32_t matching  = env.read_ok(RBT_PSFP_MATCHING(filter));
    uint32_t passing   = env.read_ok(RBT_PSFP_PASSING(filter));
    uint32_t gate_drop = env.read_ok(RBT_PSFP_GATE_DROP(filter));
    uint64_t dropped   = sent_count[p] - arrived[p];
    if (matching != sent_count[p] || passing != arrived[p] || gate_drop != dropped)
      throw Failure(format("filter %d MATCHING %u PASSING %u GATE_DROP %u, expected %llu %llu %llu from the frames "
                           "that left",
                           filter, matching, passing, gate_drop, (unsigned long long)sent_count[p],
                           (unsigned long long)arrived[p], (unsigned long long)dropped));
  }
  env.finish();

  // figures
  env.figure("edges", EDGE_LAST - EDGE_FIRST + 1, "edges");
  env.figure("edge_frames", static_cast<double>(frames.size()), "frames");
  env.figure("frames_judged_old_state", static_cast<double>(judged[0]), "frames");
  env.figure("frames_either_state", static_cast<double>(judged[1]), "frames");
  env.figure("frames_judged_new_state", static_cast<double>(judged[2]), "frames");
  for (int fast = 1; fast >= 0; fast--)
    for (const auto& [read, counts] : by_read[fast])
      if (read >= -8 && read <= 4)
        env.figure(format("%s_read_%+lld_new_state_seen", fast ? "10g" : "1g", (long long)read),
                   static_cast<double>(counts[1]),
                   format("of %llu", (unsigned long long)(counts[0] + counts[1])).c_str());
  env.figure("wrong_verdicts", static_cast<double>(wrong), "frames");
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  env.figure("cycles", static_cast<double>(env.cycle), "cycles");
  env.figure("wall_time", wall.count(), "s");

  if (judged[0] == 0 || judged[2] == 0) throw Failure("no frame was judged on one side of the edges");
  if (wrong)
    throw Failure(format("%llu frames saw the wrong stream gate state, first: %s", (unsigned long long)wrong,
                         first_wrong.c_str()));
}

}  // namespace tb
