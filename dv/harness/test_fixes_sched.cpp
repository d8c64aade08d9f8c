// ============================================================================
// test_fixes_sched.cpp : guard band, cut-through, SDU discard and admission
// ============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vrbt_top.h"
#include "admit_bench.h"
#include "admit_model.h"
#include "admit_traffic.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

// Defined here until the register header carries it.
#ifndef RBT_SCH_SDU_DROPS
#define RBT_SCH_SDU_DROPS(p) (RBT_SCH_PORT(p) + 0x044u)
#endif

namespace tb {

void test_guard_pending_change(Env& env);
void test_cut_through_window(Env& env);
void test_sdu_discard(Env& env);
void test_admission_gate_off(Env& env);
void test_admission_wide_bound(Env& env);
void test_gate_enable_lock(Env& env);

namespace {

// Gate edges and frame ends may be off by one cycle of 2.083 ns.
constexpr uint64_t TOLERANCE_NS = 3;
constexpr uint64_t STATUS_LIMIT = 20000;
constexpr uint64_t NEVER        = ~0ull;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

double wall_seconds(std::chrono::steady_clock::time_point started) {
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  return wall.count();
}

uint64_t station(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | uint64_t(index); }

// Wire time with preamble, FCS and gap, from the bytes as sent
uint64_t wire_ns(int port, size_t bytes) {
  double byte_ns = fast_port(port) ? 0.8 : 8.0;
  return static_cast<uint64_t>(std::ceil((std::max<size_t>(bytes, MIN_FRAME) + WIRE_OVERHEAD) * byte_ns));
}

// Time from the first beat of a frame to its last beat at the receive MAC
uint64_t ingress_ns(int port, size_t bytes) {
  uint64_t beats = (bytes + 7) / 8;
  return (beats - 1) * (fast_port(port) ? 64 : 640) / 10;
}

// ----------------------------------------------------------------------------
// Port lists
// ----------------------------------------------------------------------------
ScheduleEntry entry(uint8_t gates, uint32_t interval) {
  ScheduleEntry value;
  value.gates    = gates;
  value.op       = RBT_SCH_OP_SET_GATES;
  value.interval = interval;
  return value;
}

uint32_t cycle_of(const std::vector<ScheduleEntry>& entries) {
  uint32_t total = 0;
  for (const ScheduleEntry& item : entries) total += item.interval;
  return total;
}

// Everything but the base, which is written last, close to the change
void program_entries(Env& env, int port, const std::vector<ScheduleEntry>& entries) {
  env.write_ok(RBT_SCH_ADMIN_CYCLE(port), cycle_of(entries));
  env.write_ok(RBT_SCH_ADMIN_CYCLE_EXT(port), 0);
  env.write_ok(RBT_SCH_ADMIN_LEN(port), static_cast<uint32_t>(entries.size()));
  for (size_t i = 0; i < entries.size(); i++) {
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i), RBT_SCH_ENTRY_CTRL(entries[i].gates, entries[i].op));
    env.write_ok(RBT_SCH_ADMIN_ENTRY(port, i) + 4, entries[i].interval);
  }
}

void request_base(Env& env, int port, uint64_t base) {
  env.write_ok(RBT_SCH_ADMIN_BASE_LO(port), static_cast<uint32_t>(base));
  env.write_ok(RBT_SCH_ADMIN_BASE_HI(port), static_cast<uint32_t>(base >> 32));
  env.write_ok(RBT_SCH_PORT_CTRL(port), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
}

// Reads the change time, which must be the base, gives it to the model and
// takes the list change result off the admission result FIFO.
void confirm_base(Env& env, int port, uint64_t base) {
  uint64_t start = env.cycle;
  while (!(env.read_ok(RBT_SCH_LIST_STATUS(port)) & RBT_SCH_STATUS_CHANGE_VALID))
    check(env.cycle - start < STATUS_LIMIT, format("port %d: change time of a list change never valid", port));
  uint64_t change = env.read64(RBT_SCH_CHANGE_LO(port));
  check(change == base, format("port %d: CHANGE reads %llu ns, expected the base %llu ns (List Change)", port,
                               (unsigned long long)change, (unsigned long long)base));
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
}

void change_list(Env& env, int port, const std::vector<ScheduleEntry>& entries, uint64_t base) {
  program_entries(env, port, entries);
  request_base(env, port, base);
  confirm_base(env, port, base);
}

// First cycle start of the oper list at or after a time
uint64_t cycle_start_after(Env& env, int port, uint64_t time_ns) {
  const ScheduleList& oper = env.model.sched.oper(port);
  if (time_ns <= oper.base) return oper.base;
  return oper.base + (time_ns - oper.base + oper.cycle - 1) / oper.cycle * oper.cycle;
}

void wait_until_ns(Env& env, uint64_t time_ns) {
  while (env.time.ns() < time_ns) env.tick();
}

// ----------------------------------------------------------------------------
// Frames against the close of their gate
// ----------------------------------------------------------------------------
struct WireTimes {
  uint64_t ready = 0;
  uint64_t start = 0;
  uint64_t end   = 0;
  uint64_t close = NEVER;
  bool     left  = false;
};

// The close is taken from the schedule model, pending list included.
class GateWatch {
 public:
  GateWatch(Env& environment, int egress) : env_(environment), egress_(egress) {
    env_.on_rx_hook = [this](int, const Frame& frame) {
      auto found = frames.find(frame.id);
      if (found != frames.end()) found->second.times.ready = env_.gate_checker.time_at(frame.last_cycle);
    };
    env_.on_tx_hook = [this](const TxCollected& item) { observe(item); };
  }
  ~GateWatch() {
    env_.on_rx_hook = nullptr;
    env_.on_tx_hook = nullptr;
  }

  struct Watched {
    int       cls = 0;
    WireTimes times;
  };
  std::map<uint32_t, Watched> frames;
  uint64_t                    overrun_max = 0;
  uint32_t                    overrun_id  = 0;

  void watch(uint32_t id, int cls) { frames[id].cls = cls; }
  bool left(uint32_t id) const { return frames.at(id).times.left; }

 private:
  void observe(const TxCollected& item) {
    uint32_t id = 0;
    if (item.port != egress_ || !find_id(item.frame.bytes, id)) return;
    auto found = frames.find(id);
    if (found == frames.end()) return;
    WireTimes& times = found->second.times;
    times.start      = env_.gate_checker.time_at(item.frame.first_cycle);
    times.end        = times.start + wire_ns(egress_, item.frame.bytes.size());
    times.close      = env_.model.sched.next_close(egress_, found->second.cls, times.start + TOLERANCE_NS, times.end);
    times.left       = true;
    if (times.close != NEVER && times.end > times.close + TOLERANCE_NS && times.end - times.close > overrun_max) {
      overrun_max = times.end - times.close;
      overrun_id  = id;
    }
  }

  Env& env_;
  int  egress_;
};

long long relative(uint64_t time_ns, uint64_t origin) {
  return static_cast<long long>(time_ns) - static_cast<long long>(origin);
}

}  // namespace

// ----------------------------------------------------------------------------
// guard_pending_change
// ----------------------------------------------------------------------------
namespace {

constexpr int      GUARD_INGRESS  = 0;
constexpr int      GUARD_EGRESS   = 1;
constexpr int      GUARD_CLASS    = 4;
constexpr uint64_t GUARD_SETUP_NS = 1500;
constexpr uint64_t GUARD_WAIT_NS  = 2500;

struct GuardCase {
  const char*                name;
  std::vector<ScheduleEntry> running;
  std::vector<ScheduleEntry> next;
  uint64_t                   offset_ns;
  size_t                     length;
  std::vector<uint64_t>      ready_before_ns;
};

// A: the running list keeps class 4 open, the new one closes it for 1 us.
// B: two running entries with class 4 open, and a new list that opens it
// for 495 ns only, so that the frame can leave only after the list returns.
const GuardCase GUARD_CASES[] = {
    {"one_entry", {entry(0xFF, 1000)}, {entry(0xEF, 1000), entry(0xFF, 2000)}, 30, 1200, {960, 800, 600, 150}},
    {"two_entries",
     {entry(0x1F, 1719), entry(0xF0, 536)},
     {entry(0x10, 276), entry(0x52, 219), entry(0x00, 1760)},
     91,
     1491,
     {150, 333, 600}},
};

}  // namespace

// A frame of class 4 becomes ready on an idle 10 Gb/s port shortly before a
// pending list change that closes class 4, with the change time a few tens of
// ns after a cycle start of the running list. The guard band must bound the
// open time by the first entries of the new list, so no frame may run past a
// close of the schedule, the new list included.
void test_guard_pending_change(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  env.write_ok(RBT_BUF_CTRL, 0);
  env.write_ok(RBT_IN_PORT_CFG(GUARD_INGRESS), RBT_PORT_CFG(1, 0, 1u << GUARD_EGRESS));
  GateWatch watch(env, GUARD_EGRESS);

  struct Round {
    const char* name;
    uint64_t    change;
    uint64_t    aim;
    uint32_t    id;
  };
  std::vector<Round> rounds;
  int                index = 0;
  for (const GuardCase& item : GUARD_CASES) {
    // the running list from its first cycle start
    uint64_t first = env.time.ns() + 2 * GUARD_SETUP_NS;
    change_list(env, GUARD_EGRESS, item.running, first);
    wait_until_ns(env, first + 100);

    for (uint64_t before : item.ready_before_ns) {
      // the new list, its change time C just after a running cycle start
      size_t   length = item.length;
      program_entries(env, GUARD_EGRESS, item.next);
      uint64_t lead   = GUARD_SETUP_NS + before + ingress_ns(GUARD_INGRESS, length);
      uint64_t change = cycle_start_after(env, GUARD_EGRESS, env.time.ns() + lead) + item.offset_ns;
      request_base(env, GUARD_EGRESS, change);

      // the frame ends at ingress about before ns ahead of C
      uint64_t aim = change - before;
      wait_until_ns(env, aim - ingress_ns(GUARD_INGRESS, length));
      FrameSpec spec;
      spec.da     = station(GUARD_EGRESS, 0x100 + index);
      spec.sa     = station(GUARD_INGRESS, 0x10);
      spec.vid    = 10;
      spec.pcp    = GUARD_CLASS;
      spec.length = length;
      uint32_t id = env.send(GUARD_INGRESS, spec);
      watch.watch(id, GUARD_CLASS);
      confirm_base(env, GUARD_EGRESS, change);
      rounds.push_back({item.name, change, aim, id});
      index++;

      // back to the running list at a cycle start of the new one, once the
      // frame has left or cannot leave under the new list
      env.run_until(
          [&] { return env.time.ns() > change + 100 && (watch.left(id) || env.time.ns() > change + GUARD_WAIT_NS); },
          100000, "the frame under the new list");
      const ScheduleList& next = env.model.sched.oper(GUARD_EGRESS);
      program_entries(env, GUARD_EGRESS, item.running);
      uint64_t back = next.base + (env.time.ns() + GUARD_SETUP_NS - next.base + next.cycle - 1) / next.cycle * next.cycle;
      request_base(env, GUARD_EGRESS, back);
      confirm_base(env, GUARD_EGRESS, back);
      env.run_until([&] { return watch.left(id) && env.time.ns() > back + 100; }, 100000,
                    "the frame after the return to the running list");
    }
  }

  // figures, then the common end checks
  std::printf("times in ns from the change time C: frame ready (last beat in), first byte, end on the wire, "
              "close of its gate\n");
  for (const Round& round : rounds) {
    const WireTimes& times = watch.frames[round.id].times;
    long long        close = times.close == NEVER ? 0 : relative(times.close, round.change);
    std::printf("  %-12s aimed %5lld ready %5lld start %6lld end %6lld close %6lld%s\n", round.name,
                relative(round.aim, round.change), relative(times.ready, round.change),
                relative(times.start, round.change), relative(times.end, round.change), close,
                times.close != NEVER && times.end > times.close + TOLERANCE_NS ? "  overrun" : "");
  }
  env.figure("frames_checked", static_cast<double>(rounds.size()), "frames");
  env.figure("worst_overrun_past_close", static_cast<double>(watch.overrun_max), "ns");
  env.figure("gate_cycles_checked", static_cast<double>(env.gate_checker.checked_cycles), "cycles");
  env.finish();
  env.figure("wall_time", wall_seconds(started), "s");
  if (watch.overrun_max) {
    const WireTimes& times = watch.frames[watch.overrun_id].times;
    throw Failure(format("frame id %u of class %d on the wire from %llu to %llu ns, %llu ns past the close of its "
                         "gate at %llu ns under the pending list (Interface Specification, Transmission Selection)",
                         watch.overrun_id, GUARD_CLASS, (unsigned long long)times.start,
                         (unsigned long long)times.end, (unsigned long long)watch.overrun_max,
                         (unsigned long long)times.close));
  }
}

// ----------------------------------------------------------------------------
// cut_through_window
// ----------------------------------------------------------------------------
namespace {

constexpr int      WINDOW_INGRESS = 0;
constexpr int      WINDOW_EGRESS  = 1;
constexpr int      WINDOW_CLASS   = 6;
constexpr uint32_t WINDOW_CLOSED  = 2400;
constexpr uint32_t WINDOW_OPEN    = 600;
constexpr size_t   WINDOW_LENGTH  = 100;
constexpr int      WINDOW_FRAMES  = 4;

}  // namespace

// Class 6 is open for the last 600 ns of every 3 us cycle. One 100-byte
// class 6 frame at a time reaches its empty queue while the gate is closed,
// so it is cut through and queued at its header. Once it has ended good, its
// own wire time replaces the QMAX_SDU charge, and it must leave in the next
// window.
void test_cut_through_window(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  env.write_ok(RBT_IN_PORT_CFG(WINDOW_INGRESS), RBT_PORT_CFG(1, 0, 1u << WINDOW_EGRESS));
  GateWatch watch(env, WINDOW_EGRESS);

  const uint8_t others = static_cast<uint8_t>(~(1u << WINDOW_CLASS));
  uint64_t      base   = env.time.ns() + 3000;
  change_list(env, WINDOW_EGRESS, {entry(others, WINDOW_CLOSED), entry(1u << WINDOW_CLASS, WINDOW_OPEN)}, base);
  wait_until_ns(env, base + 100);

  struct Sent {
    uint32_t id;
    uint64_t open;
  };
  std::vector<Sent> sent;
  for (int k = 0; k < WINDOW_FRAMES; k++) {
    uint64_t open = cycle_start_after(env, WINDOW_EGRESS, env.time.ns() - 100) + WINDOW_CLOSED;
    wait_until_ns(env, open - 400 - 400 * static_cast<uint64_t>(k));
    FrameSpec spec;
    spec.da     = station(WINDOW_EGRESS, 0x200 + k);
    spec.sa     = station(WINDOW_INGRESS, 0x20);
    spec.vid    = 10;
    spec.pcp    = WINDOW_CLASS;
    spec.length = WINDOW_LENGTH;
    uint32_t id = env.send(WINDOW_INGRESS, spec);
    watch.watch(id, WINDOW_CLASS);
    sent.push_back({id, open});
    wait_until_ns(env, open + WINDOW_OPEN);
  }
  wait_until_ns(env, sent.back().open + 2 * (WINDOW_CLOSED + WINDOW_OPEN));

  int         in_window = 0;
  uint64_t    delay_max = 0;
  std::string first_miss;
  for (const Sent& item : sent) {
    const WireTimes& times = watch.frames[item.id].times;
    bool inside = times.left && times.start + TOLERANCE_NS >= item.open &&
                  times.end <= item.open + WINDOW_OPEN + TOLERANCE_NS;
    if (times.left)
      std::printf("  frame id %u ready %lld ns before the window, first byte %lld ns after it opened\n", item.id,
                  -relative(times.ready, item.open), relative(times.start, item.open));
    else
      std::printf("  frame id %u ready %lld ns before the window, not sent\n", item.id,
                  -relative(times.ready, item.open));
    if (inside) {
      in_window++;
      delay_max = std::max(delay_max, times.start - std::min(times.start, item.open));
    } else if (first_miss.empty()) {
      first_miss = times.left ? format("frame id %u left from %llu to %llu ns, outside the class 6 window from "
                                       "%llu ns after its arrival",
                                       item.id, (unsigned long long)times.start, (unsigned long long)times.end,
                                       (unsigned long long)item.open)
                              : format("frame id %u not sent in its window from %llu ns nor in the two after it",
                                       item.id, (unsigned long long)item.open);
    }
  }
  env.figure("frames_sent", WINDOW_FRAMES, "frames");
  env.figure("frames_in_next_window", in_window, "frames");
  env.figure("start_after_window_open_max", static_cast<double>(delay_max), "ns");
  env.figure("wall_time", wall_seconds(started), "s");
  if (!first_miss.empty())
    throw Failure(format("%d of %d cut-through class 6 frames left in the next 600 ns window, first miss: %s "
                         "(Interface Specification, Cut-Through)",
                         in_window, WINDOW_FRAMES, first_miss.c_str()));
  env.finish();
}

// ----------------------------------------------------------------------------
// sdu_discard
// ----------------------------------------------------------------------------
namespace {

constexpr int      SDU_BE_PORT     = 0;
constexpr int      SDU_EGRESS      = 1;
constexpr int      SDU_STREAM_PORT = 2;
constexpr int      SDU_HANDLE      = 40;
constexpr uint32_t SDU_QMAX        = 200;
constexpr uint32_t SDU_CYCLE_NS    = 4000;
constexpr uint32_t SDU_MAX_FRAME   = 100;
constexpr uint32_t SDU_BOUND       = 13856;
constexpr size_t   SDU_BE_LENGTH   = 1518;
constexpr int      SDU_STREAM      = 12;
// Stream frames end at ingress at least this far apart, so that no
// UNGATED_CYCLE holds two.
constexpr uint64_t SDU_SPACING_NS  = SDU_CYCLE_NS + 100;
constexpr uint64_t SDU_AIM_FIRST_NS = 40;
constexpr uint64_t SDU_AIM_STEP_NS  = 10;

// A best-effort frame follows the one before it at 10 Gb/s line rate.
constexpr double   SDU_BE_PERIOD_NS = (SDU_BE_LENGTH + WIRE_OVERHEAD) * 0.8;

}  // namespace

// A 10 Gb/s egress with its gates off carries one admitted class 7 stream
// and back-to-back best-effort frames of 1,518 bytes, while QMAX_SDU of the
// best-effort classes is 200. Every best-effort copy must be discarded at the
// head of its queue and counted in SDU_DROPS, and every stream frame must
// stay within its bound of 13,856. Each stream frame is aimed to end at
// ingress 40 to 150 ns before a best-effort frame would start on the wire,
// where a best-effort frame that is sent blocks it longest.
void test_sdu_discard(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench bench(env);
  bench.soft   = true;
  bench.mirror = true;

  // ports, classes and the stream
  bench.write_ok(RBT_BUF_CTRL, 0);
  bench.write_ok(RBT_IN_PORT_CFG(SDU_BE_PORT), RBT_PORT_CFG(1, 0, 1u << SDU_EGRESS));
  bench.write_ok(RBT_IN_PORT_CFG(SDU_STREAM_PORT), RBT_PORT_CFG(1, 0, 0));
  for (int c = 0; c < 7; c++) bench.set_qmax_sdu(SDU_EGRESS, c, SDU_QMAX);
  bench.set_ungated_cycle(SDU_EGRESS, SDU_CYCLE_NS);
  bench.set_classes(SDU_EGRESS, 0x80, 0);

  AdmitTraffic   traffic(env);
  TrafficStream& stream = traffic.streams.emplace_back();
  stream.handle         = SDU_HANDLE;
  stream.ingress        = SDU_STREAM_PORT;
  stream.mask           = 1u << SDU_EGRESS;
  stream.cls            = 7;
  stream.max_frame      = SDU_MAX_FRAME;
  stream_insert(env, traffic.stream_mac(SDU_HANDLE), TRAFFIC_STREAM_VID, SDU_HANDLE, stream.mask);
  stream_flip(env);

  AdmitRequest request = add_request(SDU_HANDLE, SDU_EGRESS, 7, SDU_MAX_FRAME, 1, 0, 2 * SDU_BOUND);
  uint64_t     burst   = bench.model.wire(SDU_EGRESS, SDU_MAX_FRAME);
  check(bench.model.bounds(SDU_EGRESS, 7, burst).oper == SDU_BOUND,
        format("testbench: the admission model gives a bound of %llu, expected %u",
               (unsigned long long)bench.model.bounds(SDU_EGRESS, 7, burst).oper, SDU_BOUND));
  bench.push(request);
  bench.collect_all();
  check(bench.model.admitted(SDU_HANDLE) == stream.mask, "testbench: the model refused the stream");
  env.model.admitted_ports[SDU_HANDLE] = stream.mask;
  traffic.set_bound(SDU_EGRESS, 7, SDU_BOUND);

  // Best-effort frames are timed at ingress and, while any leave, at egress.
  std::vector<uint64_t> be_in;
  std::vector<uint64_t> be_out;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> stream_times;
  env.on_rx_hook = [&](int port, const Frame& frame) {
    traffic.on_rx(port, frame);
    uint64_t time = env.gate_checker.time_at(frame.last_cycle);
    if (port == SDU_BE_PORT) be_in.push_back(time);
    if (port == SDU_STREAM_PORT) stream_times[frame.id].first = time;
  };
  env.on_tx_hook = [&](const TxCollected& item) {
    traffic.on_tx(item);
    uint32_t id = 0;
    if (item.port != SDU_EGRESS || !find_id(item.frame.bytes, id)) return;
    auto found = stream_times.find(id);
    if (found != stream_times.end()) found->second.second = env.gate_checker.time_at(item.frame.last_cycle);
    else be_out.push_back(env.gate_checker.time_at(item.frame.first_cycle));
  };
  int be_sent = 0;
  env.on_cycle_hook = [&] {
    if (env.rx[SDU_BE_PORT].queued() >= 2) return;
    FrameSpec spec;
    spec.da     = station(SDU_EGRESS, 0x300 + be_sent % 16);
    spec.sa     = station(SDU_BE_PORT, 0x30);
    spec.length = SDU_BE_LENGTH;
    env.send(SDU_BE_PORT, spec);
    be_sent++;
  };
  env.run(static_cast<uint64_t>(11 * SDU_BE_PERIOD_NS / 2.0833));
  check(be_in.size() >= 4, "testbench: best-effort frames do not arrive");

  // Best-effort frames that leave run back to back. A stream frame between
  // two of them moves the later ones, so the period is the shortest gap of
  // the last eight and the aim is taken from the latest start. While none
  // leaves, the frames are aimed at the ingress period.
  auto next_start = [&](uint64_t after) {
    double   period = SDU_BE_PERIOD_NS;
    uint64_t last   = be_in.back();
    if (be_out.size() >= 8) {
      last = be_out.back();
      for (size_t i = be_out.size() - 7; i < be_out.size(); i++)
        period = std::min(period, static_cast<double>(be_out[i] - be_out[i - 1]));
    }
    uint64_t count = static_cast<uint64_t>(std::ceil(static_cast<double>(after - last) / period));
    return last + static_cast<uint64_t>(std::llround(static_cast<double>(count) * period));
  };

  // stream frames, each ending at ingress just ahead of a best-effort start
  std::vector<std::pair<uint32_t, uint64_t>> aims;
  PacedSender pacer(env);
  uint64_t    aim = 0;
  for (int j = 0; j < SDU_STREAM; j++) {
    uint64_t before = SDU_AIM_FIRST_NS + SDU_AIM_STEP_NS * static_cast<uint64_t>(j);
    uint64_t at     = aims.empty() ? env.time.ns() + 1000 : aim + SDU_SPACING_NS;
    wait_until_ns(env, at - ingress_ns(SDU_STREAM_PORT, SDU_MAX_FRAME) - 300);
    aim = next_start(at + before) - before;
    FrameSpec spec;
    spec.da     = traffic.stream_mac(SDU_HANDLE);
    spec.sa     = station(SDU_STREAM_PORT, 0x40);
    spec.vid    = TRAFFIC_STREAM_VID;
    spec.pcp    = 7;
    spec.length = SDU_MAX_FRAME;
    wait_until_ns(env, aim - ingress_ns(SDU_STREAM_PORT, SDU_MAX_FRAME));
    uint32_t id = pacer.send(SDU_STREAM_PORT, spec);
    traffic.stream_of_id[id] = 0;
    stream.in_flight++;
    stream.sent++;
    aims.push_back({id, before});
  }
  env.run_until([&] { return traffic.waiting.empty() && env.rx[SDU_STREAM_PORT].idle(); }, 20000,
                "the last stream frame");
  env.on_cycle_hook = nullptr;
  env.run_until([&] { return env.traffic_idle(); }, 20000, "the last best-effort frame");
  env.run(2000);

  // each stream frame beside the best-effort frame that started after it
  std::printf("stream frames: aimed ns before a best-effort start, last beat in before the next best-effort start "
              "seen, latency x 0.1 ns\n");
  for (const auto& [id, before] : aims) {
    auto [in, out] = stream_times[id];
    auto next      = std::lower_bound(be_out.begin(), be_out.end(), in);
    std::string gap = next == be_out.end() ? std::string("none") : format("%lld", (long long)(*next - in));
    std::printf("  id %u aimed %llu seen %s latency %.0f\n", id, (unsigned long long)before, gap.c_str(),
                out ? static_cast<double>(out - in) * 10.0 : 0.0);
  }

  // figures
  const CopyFigures* worst = traffic.worst();
  int                resp  = 0;
  uint32_t           drops = env.read(RBT_SCH_SDU_DROPS(SDU_EGRESS), &resp);
  const PortCounters& want = env.model.counters[SDU_EGRESS];
  env.figure("stream_frames", static_cast<double>(stream.sent), "frames");
  env.figure("stream_frames_measured", worst ? static_cast<double>(worst->frames) : 0.0, "frames");
  env.figure("stream_worst_latency", worst ? worst->worst * 125.0 / 6.0 : 0.0, "x 0.1 ns");
  env.figure("stream_bound", SDU_BOUND, "x 0.1 ns");
  env.figure("stream_worst_ratio", traffic.worst_ratio(), "");
  env.figure("stream_late", static_cast<double>(traffic.late), "frames");
  env.figure("best_effort_frames_sent", be_sent, "frames");
  env.figure("best_effort_left_whole", static_cast<double>(env.scoreboard.discard_leaks), "frames");
  env.figure("best_effort_copies_on_wire", static_cast<double>(be_out.size()), "frames");
  env.figure("sdu_drops_read", resp == RESP_OKAY ? drops : -1.0, "frames");
  env.figure("sdu_drops_expected", want.sdu_drops, "frames");

  std::vector<std::string> faults;
  if (env.scoreboard.discard_leaks)
    faults.push_back(format("%llu best-effort copies of 1,518 bytes left whole with QMAX_SDU 200, first: %s",
                            (unsigned long long)env.scoreboard.discard_leaks,
                            env.scoreboard.first_discard_leak.c_str()));
  if (traffic.late) faults.push_back(format("%llu stream frames above their bound, first: %s",
                                            (unsigned long long)traffic.late, traffic.first_late.c_str()));
  if (resp != RESP_OKAY) faults.push_back(format("SDU_DROPS of port %d answered %d", SDU_EGRESS, resp));
  else if (drops != want.sdu_drops)
    faults.push_back(format("SDU_DROPS of port %d reads %u, expected %u", SDU_EGRESS, drops, want.sdu_drops));
  if (!bench.errors.empty()) faults.push_back(bench.errors.front());
  env.on_rx_hook = nullptr;
  env.on_tx_hook = nullptr;
  env.figure("wall_time", wall_seconds(started), "s");
  if (!faults.empty()) {
    std::string text = faults.front();
    for (size_t i = 1; i < faults.size(); i++) text += "; " + faults[i];
    throw Failure(text + " (Interface Specification, Transmission Selection and Bound)");
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// Admission helpers
// ----------------------------------------------------------------------------
namespace {

// Pushes one request, reads its result and bounds for the log and lets the
// bench compare them with the model.
AdmitResult decide(Env& env, AdmitBench& bench, const AdmitRequest& request, const char* label) {
  bench.push(request);
  AdmitResult want   = bench.pending_results.back().second;
  uint32_t    status = bench.wait_result();
  uint32_t    oper   = bench.read(RBT_AD_RES_BOUND_OPER);
  uint32_t    admin  = bench.read(RBT_AD_RES_BOUND_ADMIN);
  bench.collect_one();
  std::printf("%s: %s\n  seen     %s, RES_BOUND_OPER %u, RES_BOUND_ADMIN %u\n  expected %s", label,
              describe(request).c_str(), describe_status(status).c_str(), oper, admin,
              describe_status(want.status_image()).c_str());
  if (want.has_bounds)
    std::printf(", bound %llu (reads %u)", (unsigned long long)want.bound_oper, bound_image(want.bound_oper));
  if (want.has_bounds && want.has_pending)
    std::printf(", pending bound %llu (reads %u)", (unsigned long long)want.bound_admin,
                bound_image(want.bound_admin));
  std::printf("\n");
  env.figure(format("%s_reason", label), RBT_AD_RES_REASON(status), "");
  env.figure(format("%s_reason_expected", label), want.reason, "");
  if (!want.has_bounds) return want;
  env.figure(format("%s_bound_oper", label), oper, "x 0.1 ns");
  env.figure(format("%s_bound_oper_expected", label), bound_image(want.bound_oper), "x 0.1 ns");
  if (want.has_pending) {
    env.figure(format("%s_bound_admin", label), admin, "x 0.1 ns");
    env.figure(format("%s_bound_admin_expected", label), bound_image(want.bound_admin), "x 0.1 ns");
  }
  return want;
}

void finish_bench(Env& env, AdmitBench& bench, std::chrono::steady_clock::time_point started) {
  bench.check_state();
  env.figure("mismatches", static_cast<double>(bench.errors.size()), "registers");
  env.figure("wall_time", wall_seconds(started), "s");
  if (!bench.errors.empty())
    throw Failure(format("%zu mismatches with the admission model, first: %s", bench.errors.size(),
                         bench.errors.front().c_str()));
  env.finish();
}

constexpr uint32_t LARGE_BUDGET = 1000000;

}  // namespace

// ----------------------------------------------------------------------------
// admission_gate_off
// ----------------------------------------------------------------------------
// Port 5 (1 Gb/s) runs a 30 us list that closes classes 6 and 7 for 1.5 us,
// then clears GATE_ENABLE and counts FPI in an UNGATED_CYCLE of 30 us. Gate
// is 0 while GATE_ENABLE is clear, under the oper list, under a list made
// pending with GATE_ENABLE clear and across the junction of the two.
void test_admission_gate_off(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench bench(env);
  bench.soft = true;

  const int port = 5;
  GateList  first;
  first.base    = env.time.ns() + 20000;
  first.cycle   = 30000;
  first.entries = {{0xFF, 0, 28500}, {0x3F, 0, 1500}};
  bench.program_list(port, first);
  bench.request_change(port);
  bench.collect_all();
  bench.wait_swap(port);

  bench.set_gate_enable(port, false);
  bench.set_ungated_cycle(port, 30000);
  bench.set_classes(port, 0x80, 0);

  // 2 x 17,920 twice plus 124,160 and 10,000
  AdmitRequest add = add_request(400, port, 7, 200, 2, 0, LARGE_BUDGET);
  AdmitResult  one = decide(env, bench, add, "oper");
  check(one.accepted && one.bound_oper == 205840,
        format("testbench: the admission model gives %llu, expected 205,840", (unsigned long long)one.bound_oper));

  // a pending list that closes class 7 at both ends of its cycle
  GateList next;
  next.base    = env.time.ns() + 400000;
  next.cycle   = 30000;
  next.entries = {{0x7F, 0, 2000}, {0xFF, 0, 26000}, {0x7F, 0, 2000}};
  bench.program_list(port, next);
  bench.request_change(port, false);
  bench.collect_all();
  check(bench.model.pending(port), "testbench: the admission model refused the pending list");

  AdmitRequest second = add_request(401, port, 7, 200, 2, 0, LARGE_BUDGET);
  AdmitResult  two    = decide(env, bench, second, "pending");
  check(two.accepted && two.has_pending && two.bound_oper == 277520 && two.bound_admin == 277520,
        "testbench: the admission model does not give 277,520 under both lists");
  finish_bench(env, bench, started);
}

// ----------------------------------------------------------------------------
// admission_wide_bound
// ----------------------------------------------------------------------------
// Port 3 (1 Gb/s) with its gates off and an UNGATED_CYCLE of 0xFFFFFFFF ns
// gives bounds above 32 bits. Checks 3 and 4 compare the bound itself, and
// only RES_BOUND_OPER and BOUND saturate.
void test_admission_wide_bound(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench bench(env);
  bench.soft = true;

  const int port = 3;
  bench.set_ungated_cycle(port, 0xFFFFFFFFu);
  bench.set_classes(port, 0xC0, 0);

  // A reservation that the design takes against the model is removed
  // again, so that the next case starts from the state the model gives.
  bench.follow_design = true;
  auto undo = [&](int handle, int cls) {
    if (bench.model.admitted(handle)) decide(env, bench, remove_request(handle, port, cls), "undo");
  };

  // check 3
  AdmitResult widest = decide(env, bench, add_request(500, port, 7, 2047, 65535, 0, 0xFFFFFFFFu), "check3_2047");
  check(widest.reason == RBT_AD_BUDGET && widest.bound_oper == 21715811760ull,
        format("testbench: the admission model gives %llu and %s, expected 21,715,811,760 and BUDGET",
               (unsigned long long)widest.bound_oper, reason_name(widest.reason).c_str()));
  undo(500, 7);
  AdmitResult wide = decide(env, bench, add_request(501, port, 7, 1522, 65535, 0, 0xFFFFFFFFu), "check3_1522");
  check(wide.reason == RBT_AD_BUDGET && wide.bound_oper > 0xFFFFFFFFull,
        "testbench: the admission model does not refuse a bound above 32 bits");
  undo(501, 7);

  // check 4: class 6 just below 2^32, pushed above it by a class 7 add
  AdmitResult lower = decide(env, bench, add_request(502, port, 6, 2047, 12960, 0, 0xFFFFFFFEu), "class6");
  check(lower.accepted && lower.bound_oper == 4294559760ull,
        format("testbench: the admission model gives %llu for class 6, expected 4,294,559,760",
               (unsigned long long)lower.bound_oper));
  uint64_t    pushed = bench.model.bounds(port, 6, 2 * bench.model.wire(port, 2047)).oper;
  AdmitResult upper  = decide(env, bench, add_request(503, port, 7, 2047, 2, 0, 0xFFFFFFFEu), "check4");
  check(upper.reason == RBT_AD_BREAKS && pushed == 4295222480ull,
        format("testbench: the admission model gives %s and a class 6 bound of %llu, expected BREAKS and "
               "4,295,222,480",
               reason_name(upper.reason).c_str(), (unsigned long long)pushed));
  env.figure("check4_class6_bound_expected", static_cast<double>(pushed), "x 0.1 ns");
  finish_bench(env, bench, started);
}

// ----------------------------------------------------------------------------
// gate_enable_lock
// ----------------------------------------------------------------------------
// Port 5 holds a class 7 reservation with its gates off, port 4 one under a
// running list. Writes of PORT_CTRL that change GATE_ENABLE on either port
// must answer SLVERR and leave the gates as they are, while writes that keep
// GATE_ENABLE, and any write once the reservations are removed, pass.
void test_gate_enable_lock(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench bench(env);
  bench.soft   = true;
  bench.mirror = true;

  const int off_port = 5;
  const int on_port  = 4;
  bench.set_ungated_cycle(off_port, 30000);
  bench.set_classes(off_port, 0x80, 0);
  decide(env, bench, add_request(600, off_port, 7, 200, 2, 0, LARGE_BUDGET), "gates_off_add");

  GateList list;
  list.base    = env.time.ns() + 20000;
  list.cycle   = 30000;
  list.entries = {{0xFF, 0, 20000}, {0x80, 0, 10000}};
  bench.program_list(on_port, list);
  bench.request_change(on_port);
  bench.collect_all();
  env.model.sched.confirm_change(on_port, bench.model.change_time(on_port));
  bench.wait_swap(on_port);
  bench.set_classes(on_port, 0x80, 0);
  decide(env, bench, add_request(601, on_port, 7, 200, 2, 0, LARGE_BUDGET), "gates_on_add");

  // PORT_CTRL writes, each followed by a read back and a look at the gates
  std::array<uint32_t, NUM_PORTS> ctrl;
  ctrl.fill(RBT_SCH_ADMIN_GATES(0xFF));
  ctrl[on_port] |= RBT_SCH_GATE_ENABLE;
  int locked_writes = 0;
  int refused       = 0;
  int writes        = 0;
  std::printf("PORT_CTRL writes: port, value, locked, answer, read back, o_gate_state of the port 32 cycles on\n");
  auto probe = [&](int port, bool enable, uint8_t admin_gates) {
    uint32_t value  = RBT_SCH_ADMIN_GATES(admin_gates) | (enable ? RBT_SCH_GATE_ENABLE : 0u);
    bool     locked = bench.model.locked(port) && enable != bench.model.gate_enable(port);
    int      resp   = bench.set_gate_enable(port, enable, admin_gates);
    writes++;
    locked_writes += locked;
    if (resp == RESP_OKAY) ctrl[port] = value;
    else refused++;
    uint32_t seen = bench.read(RBT_SCH_PORT_CTRL(port)) & 0xFF01u;
    if (seen != ctrl[port])
      bench.fail(format("port %d: PORT_CTRL reads 0x%04x after a write of 0x%04x answered %d, expected 0x%04x", port,
                        seen, value, resp, ctrl[port]),
                 "PORT_CTRL");
    env.run(32);
    uint8_t gates = static_cast<uint8_t>(env.top->o_gate_state >> (8 * port));
    std::printf("  %d 0x%04x %d %s 0x%04x 0x%02x\n", port, value, int(locked), resp == RESP_OKAY ? "OKAY" : "SLVERR",
                seen, gates);
    if (port == off_port && gates != 0xFF && !(ctrl[off_port] & RBT_SCH_GATE_ENABLE))
      bench.fail(format("port %d: o_gate_state 0x%02x with GATE_ENABLE expected clear", off_port, gates), "gates");
  };

  probe(off_port, true, 0xFF);
  probe(off_port, true, 0x7F);
  probe(off_port, false, 0x7F);
  probe(off_port, false, 0xFF);
  probe(on_port, false, 0xFF);
  probe(on_port, true, 0x7F);
  probe(on_port, true, 0xFF);
  env.figure("locked_writes", locked_writes, "writes");
  env.figure("locked_writes_refused", refused, "writes");

  // once the reservations are gone, GATE_ENABLE may change again
  decide(env, bench, remove_request(600, off_port, 7), "gates_off_remove");
  probe(off_port, true, 0xFF);
  probe(off_port, false, 0xFF);
  env.figure("port_ctrl_writes", writes, "writes");
  env.figure("port_ctrl_refused", refused, "writes");
  finish_bench(env, bench, started);
}

}  // namespace tb
