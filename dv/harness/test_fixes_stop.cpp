// ============================================================================
// test_fixes_stop.cpp : cut-through stop, lock window and idle after drop
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vrbt_top.h"
#include "admit_bench.h"
#include "admit_model.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_gate_lists.h"
#include "tb_paced.h"

namespace tb {

void test_cut_through_stop_10g(Env& env);
void test_cut_through_stop_1g_a(Env& env);
void test_cut_through_stop_1g_b(Env& env);
void test_admission_lock_race(Env& env);
void test_cut_through_idle_after_drop(Env& env);

namespace {

double wall_seconds(std::chrono::steady_clock::time_point started) {
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  return wall.count();
}

double cycles_ns(int64_t cycles) { return static_cast<double>(cycles) * 25.0 / 12.0; }

// Express first-beat latency from a 10 Gb/s port on an idle egress (Limits)
constexpr int64_t FIRST_BEAT_CYCLES = 48;

// Failed checks, reported together after the figures
struct Faults {
  std::vector<std::string> list;

  void expect(bool condition, const std::string& reason) {
    if (!condition) list.push_back(reason);
  }

  void report() const {
    for (size_t i = 0; i < list.size() && i < 12; i++) std::printf("fault: %s\n", list[i].c_str());
    if (list.size() > 12) std::printf("fault: %zu more\n", list.size() - 12);
  }

  void done(const char* section) const {
    if (list.empty()) return;
    std::string text = list.front();
    if (list.size() > 1) text += format(" (and %zu more failed checks)", list.size() - 1);
    throw Failure(text + format(" (Interface Specification, %s)", section));
  }
};

// First and last beat of every frame, in and out
struct Seen {
  bool     in       = false;
  bool     out      = false;
  int      port     = -1;
  uint64_t rx_first = 0;
  uint64_t rx_last  = 0;
  uint64_t tx_first = 0;
  uint64_t tx_last  = 0;
  size_t   bytes    = 0;
  bool     aborted  = false;
  int      copies   = 0;
};

struct FrameLog {
  Env&                     env;
  std::map<uint32_t, Seen> frames;
  uint64_t                 unknown = 0;

  explicit FrameLog(Env& environment) : env(environment) {
    env.on_rx_hook = [this](int, const Frame& frame) {
      Seen& seen    = frames[frame.id];
      seen.in       = true;
      seen.rx_first = frame.first_cycle;
      seen.rx_last  = frame.last_cycle;
    };
    env.on_tx_hook = [this](const TxCollected& item) {
      uint32_t id = 0;
      if (!find_id(item.frame.bytes, id)) {
        unknown++;
        return;
      }
      Seen& seen = frames[id];
      seen.copies++;
      seen.out      = true;
      seen.port     = item.port;
      seen.tx_first = item.frame.first_cycle;
      seen.tx_last  = item.frame.last_cycle;
      seen.bytes    = item.frame.bytes.size();
      seen.aborted  = item.frame.fcs_error;
    };
  }
  ~FrameLog() {
    env.on_rx_hook = nullptr;
    env.on_tx_hook = nullptr;
  }

  const Seen& at(uint32_t id) { return frames[id]; }
};

struct TxCounters {
  uint64_t frames    = 0;
  uint64_t octets    = 0;
  uint32_t aborts    = 0;
  uint32_t sdu_drops = 0;
};

TxCounters read_counters(Env& env, int port) {
  TxCounters value;
  value.frames    = env.read64(RBT_ED_TX_FRAMES_LO(port));
  value.octets    = env.read64(RBT_ED_TX_OCTETS_LO(port));
  value.aborts    = env.read_ok(RBT_ED_TX_ABORTS(port));
  value.sdu_drops = env.read_ok(RBT_SCH_SDU_DROPS(port));
  return value;
}

void wait_ns(Env& env, uint64_t time_ns) {
  while (env.time.ns() < time_ns) env.tick();
}

bool line_quiet(Env& env, int egress) { return env.traffic_idle() && env.tx[egress].idle(); }

}  // namespace

// ----------------------------------------------------------------------------
// cut_through_stop
// ----------------------------------------------------------------------------
namespace {

constexpr int      STOP_INGRESS    = 0;
constexpr int      STOP_CLASS      = 5;
constexpr int      NEXT_CLASS      = 1;
constexpr size_t   NEXT_LENGTH     = 64;
constexpr uint64_t STOP_ROUND_LIMIT = 40000;

// The QMAX_SDU charge of a cut-through head counts the VLAN tag and the
// R-TAG, and the scheduler takes the next frame 114 ns before the charge ends.
constexpr size_t   CHARGE_TAGS  = 10;
constexpr size_t   ABORT_EXTRA  = 8;
constexpr uint64_t TAKE_NEXT_NS = 114;
constexpr uint64_t EDGE_NS      = 3;

// The next frame ends at ingress this long after the first beat of the
// cut-through frame, once its header has been decided and before its copy
// can end.
constexpr uint64_t NEXT_AFTER_HEADER_NS = 60;

enum class Outcome { whole, stopped, failed };

const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::whole:   return "whole";
    case Outcome::stopped: return "stopped";
    case Outcome::failed:  return "failed";
  }
  return "?";
}

struct StopRun {
  const char*           name;
  int                   egress;
  int                   next_port;
  std::vector<uint32_t> qmax;
};

// Charge lengths that the next frame may follow. A good frame replaces the
// QMAX_SDU charge with its own length, or leaves it when longer. A stop or a
// failed end replaces it with the bytes sent plus at most 8. The first event
// decides, and at 10 Gb/s either may come first.
void charge_range(Outcome outcome, bool fast, size_t length, uint32_t qmax, size_t sent, size_t& low, size_t& high) {
  size_t charge = qmax + CHARGE_TAGS;
  if (outcome == Outcome::whole) {
    low = high = length;
  } else if (outcome == Outcome::failed) {
    low  = sent;
    high = sent + ABORT_EXTRA;
  } else if (length > charge) {
    low  = sent;
    high = charge;
  } else if (!fast) {
    low = high = length;
  } else {
    low  = std::min(length, sent);
    high = std::max(length, sent + ABORT_EXTRA);
  }
}

void run_cut_through_stop(Env& env, const StopRun& run) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  env.write_ok(RBT_BUF_CTRL, RBT_BUF_CUT_THROUGH_EN);
  env.write_ok(RBT_IN_PORT_CFG(STOP_INGRESS), RBT_PORT_CFG(1, STOP_CLASS, 1u << run.egress));
  env.write_ok(RBT_IN_PORT_CFG(run.next_port), RBT_PORT_CFG(1, NEXT_CLASS, 1u << run.egress));

  FrameLog    log(env);
  PacedSender pacer(env);
  Faults      faults;
  bool        fast   = fast_port(run.egress);
  // The transmit MAC takes the first beat after an idle wire as already sent
  // when it accepts it, so the frame after it may be accepted one beat time
  // earlier than the wire time alone gives.
  double      beat_ns = fast ? 6.4 : 64.0;
  int         rounds = 0;
  int64_t     latency_max = 0;
  double      early_max   = 0;
  double      late_max    = -1e9;
  int         stopped     = 0;
  TxCounters  before      = read_counters(env, run.egress);

  std::printf("%s: QMAX_SDU, length, outcome, bytes out, tuser word (16 bytes), expected, first-beat latency cycles, "
              "next frame ns after the copy start [window]\n",
              run.name);
  for (uint32_t qmax : run.qmax) {
    env.write_ok(RBT_SCH_QMAX_SDU(run.egress, STOP_CLASS), qmax);
    size_t stop = qmax / 16 * 16;
    for (size_t length : {size_t(qmax), size_t(qmax) + 1, size_t(qmax) + 40}) {
      length = std::max(length, MIN_FRAME);
      env.run_until([&] { return line_quiet(env, run.egress) && pacer.ready(run.next_port) &&
                                 pacer.ready(STOP_INGRESS); },
                    STOP_ROUND_LIMIT, "an idle egress");
      env.run(100);

      FrameSpec first;
      first.da     = gate_lists::station(run.egress, 0x100 + rounds % 64);
      first.sa     = gate_lists::station(STOP_INGRESS, 0x10);
      first.length = length;
      FrameSpec next;
      next.da     = gate_lists::station(run.egress, 0x180 + rounds % 64);
      next.sa     = gate_lists::station(run.next_port, 0x11);
      next.length = NEXT_LENGTH;

      // A 10 Gb/s egress takes the next frame from a 1 Gb/s port, which is
      // never cut through, and a 1 Gb/s egress from the other 10 Gb/s port
      // once the copy is on the wire.
      uint32_t first_id = 0;
      uint32_t next_id  = 0;
      if (fast) {
        uint64_t next_end = pacer.end_cycle(run.next_port, NEXT_LENGTH);
        next_id           = pacer.send(run.next_port, next);
        uint64_t lead     = NEXT_AFTER_HEADER_NS * 12 / 25;
        while (env.cycle + lead < next_end) env.tick();
        first_id = pacer.send(STOP_INGRESS, first);
      } else {
        first_id = pacer.send(STOP_INGRESS, first);
        env.run(FIRST_BEAT_CYCLES + 10);
        next_id = pacer.send(run.next_port, next);
      }
      env.run_until([&] { return log.at(next_id).out && line_quiet(env, run.egress); }, STOP_ROUND_LIMIT,
                    "the frame after the cut-through copy");
      env.run(200);
      TxCounters after = read_counters(env, run.egress);

      // the copy
      const Seen& copy  = log.at(first_id);
      const Seen& after_copy = log.at(next_id);
      Outcome outcome = length > MAX_STORED ? Outcome::failed : length > qmax ? Outcome::stopped : Outcome::whole;
      std::string what = format("port %d: QMAX_SDU %u, frame of %zu bytes", run.egress, qmax, length);
      // The next frame leaves whole and is counted too.
      uint64_t next_frames = after_copy.out && !after_copy.aborted;
      uint64_t next_octets = next_frames ? after_copy.bytes : 0;
      before.frames += next_frames;
      before.octets += next_octets;
      faults.expect(copy.out, what + ": no copy left");
      int64_t latency = static_cast<int64_t>(copy.tx_first) - static_cast<int64_t>(copy.rx_first);
      latency_max     = std::max(latency_max, latency);
      faults.expect(!copy.out || latency <= FIRST_BEAT_CYCLES,
                    format("%s: first beat out %lld cycles after its first beat in, so not cut through within 48 "
                           "cycles",
                           what.c_str(), (long long)latency));
      switch (outcome) {
        case Outcome::whole:
          faults.expect(!copy.aborted && copy.bytes == length,
                        format("%s: %zu bytes left%s, expected the whole frame without tuser", what.c_str(),
                               copy.bytes, copy.aborted ? " with tuser" : ""));
          faults.expect(after.frames == before.frames + 1 && after.octets == before.octets + length &&
                            after.aborts == before.aborts,
                        format("%s: TX_FRAMES +%llu TX_OCTETS +%llu TX_ABORTS +%u beside the next frame, expected "
                               "+1 +%zu +0",
                               what.c_str(),
                               (unsigned long long)(after.frames - before.frames),
                               (unsigned long long)(after.octets - before.octets), after.aborts - before.aborts,
                               length));
          break;
        case Outcome::stopped:
          stopped++;
          // A stopped copy under 60 bytes is padded like any short frame.
          faults.expect(copy.aborted && copy.bytes == std::max<size_t>(stop, 60),
                        format("%s: %zu bytes left%s, expected tuser on the 16-byte word that ends at byte %zu",
                               what.c_str(), copy.bytes, copy.aborted ? " with tuser" : " without tuser", stop));
          break;
        case Outcome::failed:
          faults.expect(copy.aborted && copy.bytes >= 12 && copy.bytes <= stop,
                        format("%s (oversize): %zu bytes left%s, expected an abort of 12 to %zu bytes", what.c_str(),
                               copy.bytes, copy.aborted ? " with tuser" : " without tuser", stop));
          break;
      }
      if (outcome != Outcome::whole)
        faults.expect(after.frames == before.frames && after.octets == before.octets &&
                          after.aborts == before.aborts + 1,
                      format("%s: TX_FRAMES +%llu TX_OCTETS +%llu TX_ABORTS +%u beside the next frame, expected "
                             "+0 +0 +1",
                             what.c_str(),
                             (unsigned long long)(after.frames - before.frames),
                             (unsigned long long)(after.octets - before.octets), after.aborts - before.aborts));
      faults.expect(after.sdu_drops == before.sdu_drops,
                    format("%s: SDU_DROPS +%u for a cut-through copy", what.c_str(),
                           after.sdu_drops - before.sdu_drops));

      // the next frame of the channel
      size_t low  = 0;
      size_t high = 0;
      charge_range(outcome, fast, length, qmax, copy.bytes, low, high);
      double earliest = static_cast<double>(gate_lists::wire_ns(run.egress, low)) - beat_ns;
      double latest   = static_cast<double>(gate_lists::wire_ns(run.egress, high) + TAKE_NEXT_NS) +
                      cycles_ns(FIRST_BEAT_CYCLES);
      double gap = cycles_ns(static_cast<int64_t>(after_copy.tx_first) - static_cast<int64_t>(copy.tx_first));
      early_max  = std::max(early_max, earliest - gap);
      late_max   = std::max(late_max, gap - latest);
      faults.expect(after_copy.out && gap + EDGE_NS >= earliest && gap <= latest + EDGE_NS,
                    format("%s: next frame %.1f ns after the first beat of the copy of %zu bytes, expected %.1f to "
                           "%.1f ns",
                           what.c_str(), gap, copy.bytes, earliest, latest));
      std::printf("  %4u %4zu %-7s %4zu%s %3zu %3zu %3lld %8.1f [%.1f, %.1f]\n", qmax, length, outcome_name(outcome),
                  copy.bytes, copy.aborted ? " tuser" : "      ", (copy.bytes + 15) / 16,
                  outcome == Outcome::whole ? (length + 15) / 16 : stop / 16, (long long)latency, gap, earliest,
                  latest);
      before = after;
      rounds++;
    }
  }
  env.figure("copies", rounds, "copies");
  env.figure("copies_stopped", stopped, "copies");
  env.figure("first_beat_latency_max", static_cast<double>(latency_max), "cycles");
  env.figure("next_start_early_max", early_max, "ns before the window");
  env.figure("next_start_late_max", late_max, "ns past the window");
  faults.report();
  env.finish();
  env.figure("wall_time", wall_seconds(started), "s");
  faults.done("section 4.7");
}

}  // namespace

// All QMAX_SDU values to the other 10 Gb/s port, and to a 1 Gb/s port in two
// halves, each copy cut through into an idle egress
void test_cut_through_stop_10g(Env& env) {
  run_cut_through_stop(env, {"10g", 1, 3, {60, 496, 500, 512, 723, 1000, 1518}});
}

void test_cut_through_stop_1g_a(Env& env) { run_cut_through_stop(env, {"1g_a", 2, 1, {60, 496, 500, 512, 723}}); }

void test_cut_through_stop_1g_b(Env& env) { run_cut_through_stop(env, {"1g_b", 2, 1, {1000, 1518}}); }

// ----------------------------------------------------------------------------
// admission_lock_race
// ----------------------------------------------------------------------------
namespace {

constexpr int      RACE_PORT    = 5;
constexpr int      QUEUE_PORT   = 4;
constexpr int      RACE_CLASS   = 7;
constexpr uint32_t RACE_UNGATED = 30000;
// o_irq may follow the result write by a cycle or two.
constexpr uint64_t IRQ_LAG      = 2;

struct LockedWrite {
  const char* name;
  uint32_t    address;
  uint32_t    reset;
  uint32_t    value;
  uint32_t    mask;
};

const LockedWrite LOCKED_WRITES[] = {
    {"PORT_CTRL", RBT_SCH_PORT_CTRL(RACE_PORT), 0xFF00, 0x7F01, 0xFF01},
    {"QMAX_SDU", RBT_SCH_QMAX_SDU(RACE_PORT, RACE_CLASS), 1518, 1000, 0x7FF},
    {"UNGATED_CYCLE", RBT_AD_UNGATED_CYCLE(RACE_PORT), RACE_UNGATED, 20000, 0xFFFFFFFF},
    {"RESERVED_CLASSES", RBT_BUF_RESERVED_CLASSES(RACE_PORT), 0x80, 0xC0, 0xFF},
    {"PORT_BE_CLASS", RBT_BUF_PORT_BE_CLASS(RACE_PORT), 0, 1, 0x7},
    {"EXPRESS_MAP", RBT_SCH_EXPRESS_MAP(RACE_PORT), 0xFF, 0x7F, 0xFF},
    {"RESIDUE", RBT_AD_RESIDUE(RACE_PORT), 143, 200, 0x7FF},
    {"CBS0_CFG", RBT_SCH_CBS_CFG(RACE_PORT, 0), 0, 3, 0x107},
};

}  // namespace

// Port 5 has GATE_ENABLE clear, an UNGATED_CYCLE of 30 us and class 7
// reserved, and holds no reservation. Right after the REQ_PUSH of a class 7
// add on the port, each locked setting is written while the add is still
// queued or decided. The port counts as holding reservations from the push
// until the result is written, so the write must answer SLVERR and change
// nothing. Once a refused add has its result, the same write is taken.
void test_admission_lock_race(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  AdmitBench bench(env);
  bench.soft   = true;
  bench.mirror = true;
  Faults faults;

  bench.set_ungated_cycle(RACE_PORT, RACE_UNGATED);
  bench.set_classes(RACE_PORT, 0x80, 0);
  bench.set_ungated_cycle(QUEUE_PORT, RACE_UNGATED);
  bench.set_classes(QUEUE_PORT, 0x80, 0);
  bench.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_ADMIT);

  bool     irq_watch = false;
  bool     irq_seen  = false;
  uint64_t irq_cycle = 0;
  env.on_cycle_hook  = [&] {
    if (irq_watch && !irq_seen && env.top->o_irq) {
      irq_seen  = true;
      irq_cycle = env.cycle;
    }
  };

  int in_window   = 0;
  int refused     = 0;
  int undecided   = 0;
  int taken_after = 0;
  int handle      = 100;
  std::printf("write, add queued behind, cycles from REQ_PUSH answer to write answer, result write seen, queued at "
              "the read after, answer, read back\n");
  auto race = [&](const LockedWrite& item, bool queued, bool accept) {
    bench.write_ok(RBT_IRQ_STATUS, RBT_IRQ_ADMIT);
    irq_seen = false;
    if (queued)
      for (int k = 0; k < 3; k++) bench.push(add_request(handle++, QUEUE_PORT, RACE_CLASS, 200, 2, 0, 1));
    AdmitRequest add = add_request(handle++, RACE_PORT, RACE_CLASS, 200, 2, 0, accept ? 1000000 : 1);
    irq_watch        = !queued;
    bench.push(add);
    uint64_t pushed = env.cycle;

    // the locked write at once, and a look at the queue right after
    uint64_t issued = env.cycle;
    int      resp   = bench.write(item.address, item.value);
    uint64_t done   = env.cycle;
    uint32_t status = env.read_ok(RBT_AD_RES_STATUS);
    uint32_t seen   = env.read_ok(item.address) & item.mask;
    irq_watch       = false;

    // The add is the youngest request, so a queue count above 0 means that
    // its result was not written yet. Alone, the ADMIT interrupt marks it.
    bool window = queued ? RBT_AD_RES_QUEUED(status) > 0 : !irq_seen || irq_cycle > done + IRQ_LAG;
    bool before = !queued && irq_seen && irq_cycle <= issued;
    std::string what = format("%s write of 0x%x on port %d %llu cycles after the REQ_PUSH of a class 7 add%s",
                              item.name, item.value, RACE_PORT, (unsigned long long)(done - pushed),
                              queued ? " queued behind three requests" : "");
    if (window) {
      in_window++;
      refused += resp == RESP_SLVERR;
      faults.expect(resp == RESP_SLVERR, what + format(": answered %d, expected SLVERR", resp));
      faults.expect(seen == (item.reset & item.mask),
                    what + format(": reads 0x%x after, expected 0x%x unchanged", seen, item.reset & item.mask));
    } else if (before) {
      faults.expect(resp == RESP_OKAY, what + format(" after its result: answered %d, expected OKAY", resp));
    } else {
      undecided++;
    }
    std::printf("  %-16s %d %4llu %s %u %s 0x%x\n", item.name, int(queued), (unsigned long long)(done - pushed),
                irq_seen ? format("%llu", (unsigned long long)(irq_cycle - pushed)).c_str() : "no",
                RBT_AD_RES_QUEUED(status), resp == RESP_OKAY ? "OKAY" : "SLVERR", seen);

    // After the result the write is tried again, with the reset value when
    // the first one was wrongly taken, so that it still changes the setting.
    bench.collect_all();
    bool     held  = bench.model.locked(RACE_PORT);
    uint32_t value = resp == RESP_OKAY ? item.reset : item.value;
    int      again = bench.write(item.address, value);
    faults.expect(again == (held ? RESP_SLVERR : RESP_OKAY),
                  format("%s write of 0x%x on port %d after the result of a %s add: answered %d, expected %s",
                         item.name, value, RACE_PORT, held ? "accepted" : "refused", again,
                         held ? "SLVERR" : "OKAY"));
    taken_after += !held && again == RESP_OKAY;
    if (held) {
      bench.push(remove_request(handle - 1, RACE_PORT, RACE_CLASS));
      bench.collect_all();
      int freed = bench.write(item.address, value);
      faults.expect(freed == RESP_OKAY, format("%s write on port %d after the removal of its reservation: answered "
                                               "%d, expected OKAY",
                                               item.name, RACE_PORT, freed));
    }
    bench.write(item.address, item.reset);
  };

  for (const LockedWrite& item : LOCKED_WRITES) race(item, false, false);
  for (const LockedWrite& item : LOCKED_WRITES) race(item, true, false);
  race(LOCKED_WRITES[0], false, true);
  env.on_cycle_hook = nullptr;

  env.figure("locked_writes_in_window", in_window, "writes");
  env.figure("locked_writes_refused", refused, "writes");
  env.figure("writes_not_placed", undecided, "writes");
  env.figure("writes_taken_after_result", taken_after, "writes");
  faults.expect(in_window > 0, "no locked write fell between the REQ_PUSH of an add and its result");
  bench.check_state();
  env.figure("model_mismatches", static_cast<double>(bench.errors.size()), "registers");
  env.figure("wall_time", wall_seconds(started), "s");
  for (const std::string& error : bench.errors) faults.list.push_back(error);
  faults.report();
  env.finish();
  faults.done("sections 6.6, 6.7 and 6.9");
}

// ----------------------------------------------------------------------------
// cut_through_idle_after_drop
// ----------------------------------------------------------------------------
namespace {

constexpr int      DROP_INGRESS   = 0;
constexpr int      DROP_CLASS     = 6;
constexpr int      IDLE_CLASS     = 0;
constexpr int      DROP_VID       = 10;
constexpr uint32_t DROP_CLOSED_NS = 4000;
constexpr uint32_t DROP_OPEN_NS   = 2000;
constexpr uint32_t DROP_QMAX      = 128;
constexpr uint32_t DROP_MAX_SDU   = 80;
constexpr size_t   PROBE_LENGTH   = 100;
const int          DROP_EGRESS[]  = {1, 3, 6};

enum class Ending { fcs, runt, sdu };

const char* ending_name(Ending ending) {
  switch (ending) {
    case Ending::fcs:  return "fcs";
    case Ending::runt: return "runt";
    case Ending::sdu:  return "sdu";
  }
  return "?";
}

int drop_handle(int egress) { return 820 + egress; }

}  // namespace

// Class 6 is closed for 4 us of every 6 us cycle on ports 1, 3 and 6. A class
// 6 frame from port 0 reaches its idle egress while the gate is closed, so it
// is cut through and waits for the gate, and then fails at its end (FCS,
// runt or MAX_SDU). Its copy has sent no beat and must be discarded without a
// count. The egress then counts as idle, so a class 0 frame sent while class
// 6 is still closed, and a class 6 frame once its gate is open, are each cut
// through with the first beat out within 48 cycles of the first beat in.
void test_cut_through_idle_after_drop(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  env.write_ok(RBT_BUF_CTRL, RBT_BUF_CUT_THROUGH_EN);
  for (int egress : DROP_EGRESS) {
    env.write_ok(RBT_SCH_QMAX_SDU(egress, DROP_CLASS), DROP_QMAX);
    int handle = drop_handle(egress);
    stream_insert(env, stream_mac(handle), DROP_VID, handle, static_cast<uint8_t>(1u << egress));
    env.write_ok(RBT_PSFP_FILTER_CFG(handle), RBT_FILTER_ENABLE);
    env.write_ok(RBT_PSFP_MAX_SDU(handle), DROP_MAX_SDU);
  }
  stream_flip(env);

  uint8_t closed = static_cast<uint8_t>(~(1u << DROP_CLASS));
  uint64_t base  = gate_lists::future_base(env, 20000);
  std::vector<uint64_t> changes;
  for (int egress : DROP_EGRESS) {
    gate_lists::program(env, egress,
                        gate_lists::make_list(base, DROP_CLOSED_NS + DROP_OPEN_NS, 0,
                                              {gate_lists::entry(closed, DROP_CLOSED_NS),
                                               gate_lists::entry(0xFF, DROP_OPEN_NS)}));
    changes.push_back(gate_lists::request_change(env, egress));
  }
  for (size_t i = 0; i < changes.size(); i++) gate_lists::finish_change(env, DROP_EGRESS[i], changes[i]);

  FrameLog log(env);
  Faults   faults;
  int      rounds        = 0;
  int      discarded     = 0;
  int64_t  latency_max   = 0;
  uint32_t cycle_ns      = DROP_CLOSED_NS + DROP_OPEN_NS;

  // A probe frame of 100 bytes from port 0, with the egress idle
  auto probe = [&](int egress, int cls, uint64_t at) {
    wait_ns(env, at);
    FrameSpec next;
    next.da     = gate_lists::station(egress, 0x300 + rounds);
    next.sa     = gate_lists::station(DROP_INGRESS, 0x21);
    next.vid    = DROP_VID;
    next.pcp    = cls;
    next.length = PROBE_LENGTH;
    uint32_t id = env.send(DROP_INGRESS, next);
    env.run_until([&] { return log.at(id).out && line_quiet(env, egress); }, 20000, "a probe frame");
    const Seen& seen = log.at(id);
    return static_cast<int64_t>(seen.tx_first) - static_cast<int64_t>(seen.rx_first);
  };
  auto next_cycle = [&] {
    uint64_t start = env.time.ns() + 200;
    return base + (start - base + cycle_ns - 1) / cycle_ns * cycle_ns;
  };

  // the same probes before any drop, for reference
  std::map<int, int64_t> base_idle;
  std::map<int, int64_t> base_open;
  for (int egress : DROP_EGRESS) {
    env.write_ok(RBT_IN_PORT_CFG(DROP_INGRESS), RBT_PORT_CFG(1, 0, 1u << egress));
    uint64_t cycle    = next_cycle();
    base_idle[egress] = probe(egress, IDLE_CLASS, cycle + 1400);
    base_open[egress] = probe(egress, DROP_CLASS, cycle + DROP_CLOSED_NS + 200);
    std::printf("port %d without a drop: first-beat latency %lld cycles at class 0, %lld at class 6\n", egress,
                (long long)base_idle[egress], (long long)base_open[egress]);
    env.figure(format("port%d_reference_latency_class0", egress), static_cast<double>(base_idle[egress]), "cycles");
    env.figure(format("port%d_reference_latency_class6", egress), static_cast<double>(base_open[egress]), "cycles");
  }
  std::printf("egress, ending, drop frame beats out, first-beat latency cycles of the class 0 and class 6 frames "
              "after it\n");
  for (Ending ending : {Ending::fcs, Ending::runt, Ending::sdu}) {
    for (int egress : DROP_EGRESS) {
      env.write_ok(RBT_IN_PORT_CFG(DROP_INGRESS), RBT_PORT_CFG(1, 0, 1u << egress));
      uint64_t cycle = next_cycle();
      TxCounters before = read_counters(env, egress);
      wait_ns(env, cycle + 200);

      // the frame that fails while its copy waits for the gate
      FrameSpec spec;
      spec.da     = gate_lists::station(egress, 0x200 + rounds);
      spec.sa     = gate_lists::station(DROP_INGRESS, 0x20);
      spec.vid    = DROP_VID;
      spec.pcp    = DROP_CLASS;
      spec.length = PROBE_LENGTH;
      if (ending == Ending::runt) spec.length = 40;
      if (ending == Ending::sdu) {
        spec.da     = stream_mac(drop_handle(egress));
        spec.length = 120;
      }
      Frame frame;
      frame.bytes     = build_frame(spec);
      frame.fcs_error = ending == Ending::fcs;
      uint32_t drop_id = env.send(DROP_INGRESS, frame);
      wait_ns(env, cycle + 1200);
      TxCounters after = read_counters(env, egress);
      const Seen& drop = log.at(drop_id);
      std::string what = format("port %d: class 6 frame with a %s error, cut through behind its closed gate",
                                egress, ending_name(ending));
      faults.expect(!drop.out, what + format(": %d copies left (%zu bytes%s)", drop.copies, drop.bytes,
                                             drop.aborted ? " with tuser" : ""));
      faults.expect(after.frames == before.frames && after.octets == before.octets && after.aborts == before.aborts,
                    what + format(": TX_FRAMES +%llu TX_OCTETS +%llu TX_ABORTS +%u, expected no count",
                                  (unsigned long long)(after.frames - before.frames),
                                  (unsigned long long)(after.octets - before.octets), after.aborts - before.aborts));
      discarded += !drop.out;

      // the egress idle again, with class 6 still closed and then open
      int64_t idle_latency = probe(egress, IDLE_CLASS, cycle + 1400);
      int64_t open_latency = probe(egress, DROP_CLASS, cycle + DROP_CLOSED_NS + 200);
      latency_max          = std::max({latency_max, idle_latency, open_latency});
      auto late = [&](int cls, int64_t latency, int64_t reference) {
        faults.expect(latency <= FIRST_BEAT_CYCLES,
                      format("port %d: class %d frame after a class 6 copy discarded at its %s end left %lld cycles "
                             "after its first beat in, expected within 48 (%lld without the drop before it)",
                             egress, cls, ending_name(ending), (long long)latency, (long long)reference));
      };
      late(IDLE_CLASS, idle_latency, base_idle[egress]);
      late(DROP_CLASS, open_latency, base_open[egress]);
      std::printf("  %d %-4s %d %3lld %3lld\n", egress, ending_name(ending), drop.copies, (long long)idle_latency,
                  (long long)open_latency);
      rounds++;
    }
  }
  env.figure("drop_frames", rounds, "frames");
  env.figure("drop_copies_without_beat", discarded, "copies");
  env.figure("first_beat_latency_max", static_cast<double>(latency_max), "cycles");
  faults.report();
  env.finish();
  env.figure("wall_time", wall_seconds(started), "s");
  faults.done("section 4.7 and Limits");
}

}  // namespace tb
