// ============================================================================
// test_stats.cpp : statistics against the model at the top level
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "admit_bench.h"
#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_stats_drops(Env& env);
void test_stats_psfp(Env& env);
void test_stats_frer(Env& env);
void test_stats_admission(Env& env);

namespace {

constexpr uint64_t QUIET_LIMIT   = 400000;
constexpr uint64_t FRAME_SPACING = 160;
constexpr uint64_t LIVE_LAG      = 4000;
constexpr int      LIVE_READS    = 6;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

void start(Env& env) {
  env.model.trace = env.options.trace;
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
}

uint64_t port_mac(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | uint64_t(index); }

// ----------------------------------------------------------------------------
// Comparison at quiet points
// ----------------------------------------------------------------------------
// Mismatches are gathered, so that one read-back names every wrong counter.
class Mismatches {
 public:
  explicit Mismatches(const char* when) : when_(when) {}

  void compare(const std::string& what, uint64_t seen, uint64_t want) {
    checked_++;
    if (seen != want)
      text_ += format("\n  %s reads %llu, model %llu", what.c_str(), (unsigned long long)seen,
                      (unsigned long long)want);
  }

  void note(const std::string& text) { text_ += "\n  " + text; }

  void done(Env& env) {
    std::string name = std::string("counters_checked_") + when_;
    std::replace(name.begin(), name.end(), ' ', '_');
    env.figure(name, static_cast<double>(checked_), "counters");
    if (!text_.empty()) throw Failure(format("statistics %s differ from the model:%s", when_, text_.c_str()));
  }

 private:
  const char* when_;
  std::string text_;
  uint64_t    checked_ = 0;
};

size_t held_copies(const Env& env) {
  size_t held = 0;
  for (const auto& item : env.model.stored_frames) held += __builtin_popcount(item.second.ports);
  return held;
}

// Waits until nothing enters and every copy the model does not hold in the
// buffer has left. An aborted cut-through copy keeps its QMAX_SDU charge, so
// the next frame of its channel can wait more than the idle time of drain.
void quiet(Env& env) {
  env.drain(QUIET_LIMIT);
  env.run_until([&] { return env.scoreboard.pending_required() <= held_copies(env); }, QUIET_LIMIT,
                "the predicted copies to leave");
  env.drain(QUIET_LIMIT);
}

// Copies that the model holds in the buffer have not been sent yet.
void compare_ports(Env& env, Mismatches& out) {
  std::array<uint64_t, NUM_PORTS> held_frames{};
  std::array<uint64_t, NUM_PORTS> held_octets{};
  size_t                          held = 0;
  for (const auto& item : env.model.stored_frames)
    for (int p = 0; p < NUM_PORTS; p++)
      if (item.second.ports & (1u << p)) {
        held_frames[p]++;
        held_octets[p] += item.second.octets[p];
        held++;
      }
  size_t waiting = env.scoreboard.pending_required();
  if (waiting != held)
    out.note(format("%zu good copies have not left, the model holds %zu in the buffer", waiting, held));

  for (int p = 0; p < NUM_PORTS; p++) {
    const PortCounters& want = env.model.counters[p];
    out.compare(format("RX_FRAMES[%d]", p), env.read64(RBT_IN_RX_FRAMES_LO(p)), want.rx_frames);
    out.compare(format("RX_OCTETS[%d]", p), env.read64(RBT_IN_RX_OCTETS_LO(p)), want.rx_octets);
    out.compare(format("RX_ERR_FCS[%d]", p), env.read_ok(RBT_IN_RX_ERR_FCS(p)), want.rx_fcs);
    out.compare(format("RX_ERR_RUNT[%d]", p), env.read_ok(RBT_IN_RX_ERR_RUNT(p)), want.rx_runt);
    out.compare(format("RX_ERR_OVER[%d]", p), env.read_ok(RBT_IN_RX_ERR_OVER(p)), want.rx_oversize);
    out.compare(format("RX_ERR_KEEP[%d]", p), env.read_ok(RBT_IN_RX_ERR_KEEP(p)), want.rx_keep);

    // A cut-through copy of a failing frame is aborted or discarded without
    // a beat, at the design's choice, so aborts are bounded by the model.
    uint64_t frames = env.read64(RBT_ED_TX_FRAMES_LO(p));
    uint64_t octets = env.read64(RBT_ED_TX_OCTETS_LO(p));
    uint32_t aborts = env.read_ok(RBT_ED_TX_ABORTS(p));
    if (env.model.tx_exact && !env.droppable_classes) {
      out.compare(format("TX_FRAMES[%d]", p), frames, want.tx_frames - held_frames[p]);
      out.compare(format("TX_OCTETS[%d]", p), octets, want.tx_octets - held_octets[p]);
    }
    out.compare(format("TX_ABORTS[%d] against the wire", p), aborts, env.scoreboard.aborts_per_port[p]);
    if (aborts > want.tx_aborts_max)
      out.note(format("TX_ABORTS[%d] reads %u, the model allows at most %u", p, aborts, want.tx_aborts_max));
  }
}

void compare_buffer(Env& env, Mismatches& out) {
  const BridgeModel& model = env.model;
  out.compare("FREE_CELLS", env.read_ok(RBT_BUF_FREE_CELLS) & 0xFFFu, model.free_cells() & 0xFFFu);
  out.compare("FREE_NODES", env.read_ok(RBT_BUF_FREE_NODES) & 0x1FFFu, model.free_nodes() & 0x1FFFu);
  for (int c = 0; c < NUM_CLASSES; c++) {
    out.compare(format("CELLS_USED[%d]", c), env.read_ok(RBT_BUF_CELLS_USED(c)), model.usage[c].cells);
    out.compare(format("NODES_USED[%d]", c), env.read_ok(RBT_BUF_NODES_USED(c)), model.usage[c].nodes);
    out.compare(format("CLASS_DROPS[%d]", c), env.read_ok(RBT_BUF_CLASS_DROPS(c)), model.usage[c].drops);
  }
  for (int q = 0; q < NUM_PORTS * NUM_CLASSES; q++)
    out.compare(format("QUEUE_DEPTH[port %d class %d]", q / NUM_CLASSES, q % NUM_CLASSES),
                env.read_ok(RBT_BUF_QUEUE_DEPTH(q)) & 0x1FFFu, model.queue_depth[q]);
  for (int q = 0; q < NUM_PORTS * NUM_CLASSES; q++)
    out.compare(format("QUEUE_DROPS[port %d class %d]", q / NUM_CLASSES, q % NUM_CLASSES),
                env.read_ok(RBT_BUF_QUEUE_DROPS(q)), model.queue_drops[q]);
}

void compare_filters(Env& env, Mismatches& out, const std::vector<int>& filters) {
  for (int f : filters) {
    const FilterModel& want = env.model.filters[f];
    out.compare(format("MATCHING[%d]", f), env.read_ok(RBT_PSFP_MATCHING(f)), want.matching);
    out.compare(format("PASSING[%d]", f), env.read_ok(RBT_PSFP_PASSING(f)), want.passing);
    out.compare(format("GATE_DROP[%d]", f), env.read_ok(RBT_PSFP_GATE_DROP(f)), want.gate_drop);
    out.compare(format("SDU_DROP[%d]", f), env.read_ok(RBT_PSFP_SDU_DROP(f)), want.sdu_drop);
    out.compare(format("RED_DROP[%d]", f), env.read_ok(RBT_PSFP_RED_DROP(f)), want.red_drop);
  }
}

void compare_recovery(Env& env, Mismatches& out, const std::vector<int>& functions) {
  static const char* names[] = {"PASSED", "DISCARDED", "OUT_OF_ORD", "ROGUE", "LOST", "TAGLESS", "RESETS"};
  for (int n : functions) {
    if (!env.frer_en) {
      int resp = 0;
      env.read(RBT_FRER_PASSED(n), &resp);
      if (resp != RESP_SLVERR) out.note(format("PASSED[%d] answered %d without FRER, expected SLVERR", n, resp));
      continue;
    }
    env.run_until([&] { return env.model.frer_settled(n, env.cycle); }, 200000, "a settled recovery timer");
    env.model.frer_advance(env.cycle);
    const RecoveryModel& want = env.model.recovery[n];
    uint32_t expected[] = {want.passed, want.discarded, want.out_of_order, want.rogue,
                           want.lost,   want.tagless,   want.resets};
    for (int i = 0; i < 7; i++)
      out.compare(format("%s[%d]", names[i], n), env.read_ok(RBT_FRER_PASSED(n) + 4u * i), expected[i]);
    uint32_t status = env.read_ok(RBT_FRER_RCV_STATUS(n));
    out.compare(format("RCV_STATUS[%d] frames held", n), (status >> 24) & 0x3Fu, want.held.size());
  }
}

// ----------------------------------------------------------------------------
// Live reads of the 64-bit counters
// ----------------------------------------------------------------------------
// The moment a frame counts is left open, so a counter read under traffic
// must lie between the model count LIVE_LAG cycles before the read and the
// count when the read ends. The low word is read first and latches the high
// word (Registers, Access).
struct LiveSnapshot {
  uint64_t cycle = 0;
  std::array<uint64_t, NUM_PORTS> rx_octets{};
  std::array<uint64_t, NUM_PORTS> tx_octets{};
};

class LiveReader {
 public:
  explicit LiveReader(Env& env) : env_(env) {}

  void attach() {
    env_.on_cycle_hook = [this] {
      if (env_.cycle % 64) return;
      LiveSnapshot snapshot;
      snapshot.cycle = env_.cycle;
      for (int p = 0; p < NUM_PORTS; p++) {
        snapshot.rx_octets[p] = env_.model.counters[p].rx_octets;
        snapshot.tx_octets[p] = env_.scoreboard.octets_per_port[p];
      }
      history_.push_back(snapshot);
      while (history_.size() > 2 && history_[1].cycle + LIVE_LAG < env_.cycle) history_.pop_front();
    };
  }

  void detach() { env_.on_cycle_hook = nullptr; }

  void read_all() {
    for (int p = 0; p < NUM_PORTS; p++) {
      read_one(format("RX_OCTETS[%d]", p), RBT_IN_RX_OCTETS_LO(p), p, true);
      read_one(format("TX_OCTETS[%d]", p), RBT_ED_TX_OCTETS_LO(p), p, false);
    }
    reads_++;
  }

  uint64_t reads() const { return reads_; }

 private:
  const LiveSnapshot& floor() const {
    const LiveSnapshot* best = &history_.front();
    for (const LiveSnapshot& item : history_)
      if (item.cycle + LIVE_LAG <= env_.cycle) best = &item;
    return *best;
  }

  void read_one(const std::string& name, uint32_t low_address, int port, bool receive) {
    if (history_.empty()) return;
    uint64_t  low_floor = receive ? floor().rx_octets[port] : floor().tx_octets[port];
    uint64_t  value     = env_.read64(low_address);
    uint64_t  ceiling   = receive ? env_.model.counters[port].rx_octets : env_.scoreboard.octets_per_port[port];
    uint64_t& last      = last_[name];
    check(value >= low_floor && value <= ceiling && value >= last,
          format("%s read under traffic as %llu, the model allows %llu to %llu and the last read gave %llu", name.c_str(),
                 (unsigned long long)value, (unsigned long long)low_floor, (unsigned long long)ceiling,
                 (unsigned long long)last));
    last = value;
  }

  Env&                            env_;
  std::deque<LiveSnapshot>        history_;
  std::map<std::string, uint64_t> last_;
  uint64_t                        reads_ = 0;
};

// The high word latch belongs to the last low word read of the window, and
// a high word of another counter reads live (Registers, Access). Traffic in
// a test never carries a counter past 2^32, so every high word reads 0.
void check_latch_rules(Env& env) {
  for (int p = 0; p < NUM_PORTS; p += 3) {
    uint32_t before = env.read_ok(RBT_IN_RX_OCTETS_HI(p));
    check(before == 0, format("RX_OCTETS_HI[%d] reads 0x%08x before any low word read", p, before));
    env.read_ok(RBT_IN_RX_OCTETS_LO(p));
    env.read_ok(RBT_IN_RX_FRAMES_LO(p));
    uint32_t live = env.read_ok(RBT_IN_RX_OCTETS_HI(p));
    uint32_t held = env.read_ok(RBT_IN_RX_FRAMES_HI(p));
    check(live == 0 && held == 0, format("port %d high words 0x%08x 0x%08x, expected 0", p, live, held));
    env.read_ok(RBT_ED_TX_FRAMES_LO(p));
    uint32_t other = env.read_ok(RBT_ED_TX_OCTETS_HI(p));
    check(other == 0, format("TX_OCTETS_HI[%d] reads 0x%08x, expected 0", p, other));
  }
}

// ----------------------------------------------------------------------------
// Receive errors
// ----------------------------------------------------------------------------
enum class Fault { none, fcs, runt, oversize, keep_middle, keep_gap, keep_zero };

Frame faulty_frame(std::mt19937_64& rng, int port, Fault fault) {
  FrameSpec spec;
  spec.da = port_mac(7 - port, 0x300 + int(rng() % 7));
  spec.sa = port_mac(port, 0x40);
  if (rng() % 2) {
    spec.vid = 100;
    spec.pcp = static_cast<int>(rng() % 3);
  }
  size_t tags   = spec.vid >= 0 ? 4 : 0;
  spec.length   = 64 + rng() % (fast_port(port) ? 900 : 200);
  if (fault == Fault::runt) spec.length = 30 + rng() % 30;
  if (fault == Fault::oversize) spec.length = MAX_STORED + tags + 1 + rng() % 8;
  // The receive MAC clears tkeep bit 1 for a gap, which leaves a legal
  // tkeep when the last beat holds two bytes.
  if (fault == Fault::keep_gap && spec.length % 8 == 2) spec.length++;
  Frame frame;
  frame.bytes = build_frame(spec);
  if (fault == Fault::fcs) frame.fcs_error = true;
  if (fault == Fault::keep_middle) frame.keep_fault = KeepFault::short_middle;
  if (fault == Fault::keep_gap) frame.keep_fault = KeepFault::gap_last;
  if (fault == Fault::keep_zero) frame.keep_fault = KeepFault::zero_last;
  return frame;
}

// One round of random good and bad frames on every port, each port to its
// pair, with the 10 Gb/s ports also sending to a 1 Gb/s port.
void error_round(Env& env, int frames_per_port) {
  static const Fault faults[] = {Fault::fcs,         Fault::runt,     Fault::oversize,
                                 Fault::keep_middle, Fault::keep_gap, Fault::keep_zero};
  for (int i = 0; i < frames_per_port; i++) {
    for (int p = 0; p < NUM_PORTS; p++) {
      if (!fast_port(p) && i % 4) continue;
      Fault fault = env.rng() % 3 == 0 ? faults[env.rng() % 6] : Fault::none;
      env.send(p, faulty_frame(env.rng, p, fault));
    }
  }
}

// ----------------------------------------------------------------------------
// Buffer limits
// ----------------------------------------------------------------------------
// One frame at a time from port 0 to the gated ports 1 and 2, so that every
// admission sees the state the frame before left.
void send_one(Env& env, int port, const FrameSpec& spec) {
  env.send(port, spec);
  env.run_until([&] { return env.traffic_idle(); }, 100000, "a buffered frame to enter");
  env.run(FRAME_SPACING);
}

void buffer_round(Env& env, int frames) {
  static const int classes[] = {0, 1, 1, 2, 3, 3};
  for (int i = 0; i < frames; i++) {
    int       cls = classes[env.rng() % 6];
    FrameSpec spec;
    spec.da     = port_mac(1, 0x500 + i % 9);
    spec.sa     = port_mac(0, 0x50);
    spec.vid    = 7;
    spec.pcp    = cls;
    spec.length = cls == 2 ? 64 : 130 + env.rng() % 300;
    send_one(env, 0, spec);
  }
}

// A good frame keeps the egress busy while an oversize frame's header
// completes, so the oversize frame is stored and dropped at its end. A bad
// frame is then cut through and aborted, and a good frame queued behind it.
void abort_sequence(Env& env, int port) {
  FrameSpec spec;
  spec.da     = port_mac(port ^ 1, 0x320);
  spec.sa     = port_mac(port, 0x41);
  spec.length = 150;
  env.send(port, spec);
  spec.vid    = 100;
  spec.pcp    = 1;
  spec.length = 1530;
  env.send(port, spec);
  spec.pcp    = 0;
  spec.length = 158;
  Frame bad;
  bad.bytes     = build_frame(spec);
  bad.fcs_error = true;
  env.send(port, bad);
  spec.vid    = -1;
  spec.length = 163;
  env.send(port, spec);
}

}  // namespace

// ----------------------------------------------------------------------------
// stats_drops
// ----------------------------------------------------------------------------
// Receive errors of every kind on every port, live 64-bit reads, then the
// three buffer refusals (shared cell limit, shared node limit, reserved pool
// only) behind closed gates, with the occupancy compared while the frames
// wait and after they leave.
void test_stats_drops(Env& env) {
  start(env);
  check_latch_rules(env);
  static const uint8_t masks[NUM_PORTS] = {0x02, 0x01, 0x08, 0x04, 0x20, 0x10, 0x80, 0x40};
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, masks[p]));

  // receive errors under traffic
  LiveReader live(env);
  live.attach();
  error_round(env, 28);
  for (int i = 0; i < LIVE_READS; i++) {
    env.run(1500);
    live.read_all();
  }
  live.detach();
  quiet(env);
  {
    Mismatches out("after the first error round");
    compare_ports(env, out);
    compare_buffer(env, out);
    out.done(env);
  }

  // buffer refusals, store-and-forward so that the hold falls back at END
  env.write_ok(RBT_BUF_CTRL, 0);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(1), 40);
  env.write_ok(RBT_BUF_NODE_SHARED_MAX(2), 10);
  env.write_ok(RBT_BUF_CELL_RESERVED(3), 24);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(3), 0);
  env.model.buffer_tracked = true;
  env.write_ok(RBT_IN_PORT_CFG(0), RBT_PORT_CFG(1, 0, 0x06));
  for (int p = 1; p <= 2; p++) env.write_ok(RBT_SCH_PORT_CTRL(p), RBT_SCH_GATE_ENABLE | RBT_SCH_ADMIN_GATES(0xF1));
  buffer_round(env, 48);
  quiet(env);
  {
    Mismatches out("while the gates hold the frames");
    compare_buffer(env, out);
    compare_ports(env, out);
    out.done(env);
  }
  uint32_t drops = 0;
  for (const ClassUsage& item : env.model.usage) drops += item.drops;
  check(env.model.usage[1].drops && env.model.usage[2].drops && env.model.usage[3].drops,
        "testbench: a buffer limit was never reached");
  env.figure("class_drops", drops, "frames");
  uint32_t copies_refused = 0;
  for (uint32_t count : env.model.queue_drops) copies_refused += count;
  check(copies_refused >= drops, "testbench: fewer refused copies than refused frames");
  env.figure("queue_drops", copies_refused, "copies");

  // release, then a second fill
  for (int p = 1; p <= 2; p++) env.write_ok(RBT_SCH_PORT_CTRL(p), RBT_SCH_ADMIN_GATES(0xFF));
  quiet(env);
  for (int p = 1; p <= 2; p++) env.write_ok(RBT_SCH_PORT_CTRL(p), RBT_SCH_GATE_ENABLE | RBT_SCH_ADMIN_GATES(0xF1));
  buffer_round(env, 20);
  for (int p = 1; p <= 2; p++) env.write_ok(RBT_SCH_PORT_CTRL(p), RBT_SCH_ADMIN_GATES(0xFF));
  quiet(env);
  {
    Mismatches out("after the buffer limits");
    compare_buffer(env, out);
    compare_ports(env, out);
    out.done(env);
  }

  // second error round with cut-through, and a time step
  env.model.buffer_tracked = false;
  env.write_ok(RBT_BUF_CTRL, RBT_BUF_CUT_THROUGH_EN);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(1), 2048);
  env.write_ok(RBT_BUF_NODE_SHARED_MAX(2), 4096);
  env.write_ok(RBT_BUF_CELL_RESERVED(3), 0);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(3), 2048);
  env.write_ok(RBT_IN_PORT_CFG(0), RBT_PORT_CFG(1, 0, masks[0]));
  live.attach();
  error_round(env, 28);
  for (int port : {0, 4, 6}) abort_sequence(env, port);
  env.time.step(5000);
  for (int i = 0; i < LIVE_READS; i++) {
    env.run(1500);
    live.read_all();
  }
  live.detach();
  quiet(env);
  {
    Mismatches out("after the second error round");
    compare_ports(env, out);
    compare_buffer(env, out);
    out.compare("STEP_COUNT", env.read_ok(RBT_SCH_STEP_COUNT), env.model.sched.steps());
    out.done(env);
  }
  env.figure("live_reads", static_cast<double>(live.reads()), "rounds");
  env.finish();
}

// ----------------------------------------------------------------------------
// stats_psfp
// ----------------------------------------------------------------------------
// Every filter outcome from port 0 to port 1, with best-effort traffic on
// the other ports. Meters have no refill, so every color follows from the
// bucket sizes alone.
namespace {

constexpr int PSFP_VID = 30;

struct FilterStream {
  int      handle;
  uint32_t cfg;
  uint32_t max_sdu;
};

void psfp_send(Env& env, int handle, size_t length, bool dei = false, Fault fault = Fault::none) {
  FrameSpec spec;
  spec.da     = stream_mac(handle);
  spec.sa     = port_mac(0, 0x60);
  spec.vid    = PSFP_VID;
  spec.pcp    = 2;
  spec.dei    = dei;
  spec.length = length;
  Frame frame;
  frame.bytes = build_frame(spec);
  if (fault == Fault::fcs) frame.fcs_error = true;
  if (fault == Fault::keep_gap) frame.keep_fault = KeepFault::gap_last;
  env.send(0, frame);
}

void background(Env& env, int frames) {
  for (int i = 0; i < frames; i++)
    for (int p = 2; p < NUM_PORTS; p++) {
      FrameSpec spec;
      spec.da     = port_mac(p ^ 1, 0x700 + i % 5);
      spec.sa     = port_mac(p, 0x70);
      spec.length = 64 + env.rng() % 200;
      env.send(p, spec);
    }
}

}  // namespace

void test_stats_psfp(Env& env) {
  start(env);
  static const uint8_t masks[NUM_PORTS] = {0x02, 0x01, 0x08, 0x04, 0x20, 0x10, 0x80, 0x40};
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, masks[p]));

  // gates: 0 closed, 1 open with IPV 5, 2 disabled with closed admin state
  env.write_ok(RBT_SG_CTRL(0), RBT_SG_CTRL_ENABLE);
  env.write_ok(RBT_SG_CTRL(1), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_OPEN | (1u << 6) | (5u << 3));
  env.write_ok(RBT_SG_CTRL(2), 0);

  // meters without refill: green then red, yellow dropped, yellow passed,
  // and MARK_ALL_RED
  env.write_ok(RBT_METER_CBS(0), 1000);
  env.write_ok(RBT_METER_EBS(1), 1000);
  env.write_ok(RBT_METER_CFG(1), RBT_METER_DROP_YELLOW);
  env.write_ok(RBT_METER_EBS(2), 700);
  env.write_ok(RBT_METER_CBS(3), 700);
  env.write_ok(RBT_METER_CFG(3), RBT_METER_MARK_ALL_RED);
  env.write_ok(RBT_METER_CBS(4), 800);
  env.write_ok(RBT_METER_EBS(4), 800);
  env.write_ok(RBT_METER_CFG(4), RBT_METER_COLOR_AWARE);

  const FilterStream streams[] = {
      {10, RBT_FILTER_ENABLE, 0},
      {11, RBT_FILTER_ENABLE | RBT_FILTER_BLOCK_OVERSIZE, 300},
      {12, RBT_FILTER_ENABLE, 300},
      {13, RBT_FILTER_ENABLE | RBT_FILTER_GATE(0), 0},
      {14, RBT_FILTER_ENABLE | RBT_FILTER_GATE(1), 0},
      {15, RBT_FILTER_ENABLE | RBT_FILTER_GATE(2), 0},
      {16, RBT_FILTER_ENABLE | RBT_FILTER_METER(0), 0},
      {17, RBT_FILTER_ENABLE | RBT_FILTER_METER(1), 0},
      {18, RBT_FILTER_ENABLE | RBT_FILTER_METER(2), 0},
      {19, RBT_FILTER_ENABLE | RBT_FILTER_METER(3), 0},
      {20, RBT_FILTER_ENABLE | RBT_FILTER_METER(4) | RBT_FILTER_GATE(1), 500},
      {21, 0, 200},
  };
  std::vector<int> filters;
  for (const FilterStream& stream : streams) {
    stream_insert(env, stream_mac(stream.handle), PSFP_VID, stream.handle, 0x02);
    env.write_ok(RBT_PSFP_MAX_SDU(stream.handle), stream.max_sdu);
    env.write_ok(RBT_PSFP_FILTER_CFG(stream.handle), stream.cfg);
    filters.push_back(stream.handle);
  }
  stream_flip(env);

  // first round
  LiveReader live(env);
  live.attach();
  background(env, 12);
  for (int round = 0; round < 2; round++) {
    psfp_send(env, 10, 100 + 200 * round);
    psfp_send(env, 10, 300, false, Fault::fcs);
    psfp_send(env, 11, 300);
    psfp_send(env, 11, 301 + 4 + 100 * round);
    psfp_send(env, 11, 120);
    psfp_send(env, 12, 500);
    psfp_send(env, 12, 304);
    psfp_send(env, 13, 200);
    psfp_send(env, 14, 150);
    psfp_send(env, 15, 150);
    psfp_send(env, 21, 400);
  }
  for (int i = 0; i < 4; i++) {
    psfp_send(env, 16, 304);
    psfp_send(env, 17, 304);
    psfp_send(env, 18, 304);
    psfp_send(env, 19, 304);
    psfp_send(env, 20, 300, i % 2 == 1);
  }
  psfp_send(env, 10, MAX_STORED + 4 + 3);
  for (int i = 0; i < LIVE_READS; i++) {
    env.run(1200);
    live.read_all();
  }
  live.detach();
  quiet(env);
  {
    Mismatches out("after the first round");
    compare_filters(env, out, filters);
    compare_ports(env, out);
    out.done(env);
  }

  // Clearing the blocked flag and RED_STATE and refilling the buckets by a
  // write of CBS and EBS lets the streams pass again.
  env.write_ok(RBT_PSFP_FILTER_CFG(11), RBT_FILTER_ENABLE | RBT_FILTER_BLOCK_OVERSIZE);
  env.write_ok(RBT_METER_CFG(3), RBT_METER_MARK_ALL_RED);
  env.write_ok(RBT_METER_CBS(3), 700);
  env.write_ok(RBT_METER_CBS(0), 1000);
  env.write_ok(RBT_METER_EBS(1), 1000);
  env.write_ok(RBT_SG_CTRL(0), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_OPEN);
  background(env, 6);
  for (int i = 0; i < 3; i++) {
    psfp_send(env, 11, 200);
    psfp_send(env, 13, 200);
    psfp_send(env, 16, 304);
    psfp_send(env, 17, 304);
    psfp_send(env, 19, 304);
  }
  quiet(env);
  {
    Mismatches out("at the end");
    compare_filters(env, out, filters);
    compare_ports(env, out);
    out.done(env);
  }
  // A frame that the closed gate drops at its header and that then ends
  // with a receive error counts as matching and gate drop.
  env.write_ok(RBT_SG_CTRL(0), RBT_SG_CTRL_ENABLE);
  psfp_send(env, 13, 200, false, Fault::keep_gap);
  psfp_send(env, 13, 300, false, Fault::fcs);
  quiet(env);
  {
    Mismatches out("after gate drops with receive errors");
    compare_filters(env, out, {13});
    compare_ports(env, out);
    compare_buffer(env, out);
    out.done(env);
  }
  const FilterModel& blocked = env.model.filters[11];
  check(blocked.gate_drop && blocked.sdu_drop && env.model.filters[13].gate_drop &&
            env.model.filters[16].red_drop && env.model.filters[17].red_drop && env.model.filters[19].red_drop &&
            env.model.filters[18].passing,
        "testbench: a filter outcome was never reached");
  env.finish();
}

// ----------------------------------------------------------------------------
// stats_frer
// ----------------------------------------------------------------------------
// Two 1 Gb/s paths into port 0, one frame at a time, so that recovery sees
// the frames in the order they are sent. Function 0 runs without IN_ORDER,
// function 1 with it, function 2 has a reset timeout, and handle 33
// generates numbers.
namespace {

constexpr int FRER_VID    = 40;
constexpr int PATH_FIRST  = 2;
constexpr int PATH_SECOND = 3;

void frer_setting(Env& env, uint32_t address, uint32_t data) {
  int resp = env.write(address, data);
  if (env.frer_en) check(resp == RESP_OKAY, format("write of 0x%08x to 0x%05x answered %d", data, address, resp));
  else check(resp == RESP_SLVERR, format("FRER write to 0x%05x answered %d without FRER, expected SLVERR", address, resp));
}

// seq -1 sends a frame without an R-TAG
void frer_send(Env& env, int port, int handle, int seq, size_t length = 64) {
  FrameSpec spec;
  spec.da     = stream_mac(handle);
  spec.sa     = port_mac(port, 0x80);
  spec.vid    = FRER_VID;
  spec.pcp    = 4;
  spec.seq    = seq;
  spec.length = length;
  send_one(env, port, spec);
}

}  // namespace

void test_stats_frer(Env& env) {
  start(env);
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, 0x00));
  for (int handle = 30; handle <= 33; handle++) stream_insert(env, stream_mac(handle), FRER_VID, handle, 0x01);
  stream_flip(env);

  frer_setting(env, RBT_FRER_RCV_CFG(0), 4);
  frer_setting(env, RBT_FRER_RCV_CFG(1), 4 | RBT_FRER_IN_ORDER);
  frer_setting(env, RBT_FRER_RCV_RESET(2), 10);
  frer_setting(env, RBT_FRER_RCV_CFG(2), 8);
  for (int n = 0; n < 3; n++) frer_setting(env, RBT_FRER_SEL(30 + n), RBT_FRER_SEL_VAL(0, 0, 1, n));
  frer_setting(env, RBT_FRER_GEN_SEQ(5), 65533);
  frer_setting(env, RBT_FRER_SEL(33), RBT_FRER_SEL_VAL(1, 5, 0, 0));
  const std::vector<int> functions = {0, 1, 2};

  // function 0: duplicates, out of order, rogue, tagless and gaps
  static const int plain[] = {0, 1, 1, 3, 2, 2, 20, -1, 6, 9, 12, 11, 40, 13};
  int index = 0;
  for (int seq : plain) frer_send(env, index++ % 3 ? PATH_FIRST : PATH_SECOND, 30, seq);

  // function 1: held frames released by the missing ones from the other
  // path, and numbers given up when a frame runs a history ahead
  static const int ordered_first[]  = {100, 102, -2, 103, 105, 106, 107, 108, 104, -2};
  static const int ordered_second[] = {-2, -2, 101, -2, -2, -2, -2, -2, -2, 109};
  for (size_t i = 0; i < sizeof ordered_first / sizeof ordered_first[0]; i++) {
    if (ordered_first[i] >= 0) frer_send(env, PATH_FIRST, 31, ordered_first[i]);
    if (ordered_second[i] >= 0) frer_send(env, PATH_SECOND, 31, ordered_second[i]);
  }

  // generation across the wrap, with and without an incoming R-TAG
  for (int i = 0; i < 5; i++) frer_send(env, PATH_FIRST, 33, i % 2 ? 7 : -1);

  // function 2: one frame, then a reset by timeout lets the same number pass
  frer_send(env, PATH_SECOND, 32, 500);
  frer_send(env, PATH_FIRST, 32, 500);
  quiet(env);
  {
    Mismatches out("before the reset timeout");
    compare_recovery(env, out, functions);
    compare_ports(env, out);
    if (env.frer_en) out.compare("GEN_SEQ[5]", env.read_ok(RBT_FRER_GEN_SEQ(5)) & 0xFFFFu, env.model.gen_next[5]);
    out.done(env);
  }
  env.run(12 * 480);
  frer_send(env, PATH_FIRST, 32, 500);
  frer_send(env, PATH_SECOND, 32, 501);

  // RCV_CFG write resets function 0, so an old number passes again
  frer_setting(env, RBT_FRER_RCV_CFG(0), 4);
  frer_send(env, PATH_FIRST, 30, 3);
  frer_send(env, PATH_SECOND, 30, 3);
  quiet(env);
  {
    Mismatches out("at the end");
    compare_recovery(env, out, functions);
    compare_ports(env, out);
    out.done(env);
  }
  if (env.frer_en) {
    const RecoveryModel& plain_model   = env.model.recovery[0];
    const RecoveryModel& ordered_model = env.model.recovery[1];
    check(plain_model.discarded && plain_model.out_of_order && plain_model.rogue && plain_model.lost &&
              plain_model.tagless && plain_model.resets >= 2 && ordered_model.lost &&
              env.model.recovery[2].timeout_resets,
          format("testbench: a recovery counter was never reached (function 0 discarded %u out of order %u rogue %u "
                 "lost %u tagless %u resets %u, function 1 lost %u, function 2 timeouts %u)",
                 plain_model.discarded, plain_model.out_of_order, plain_model.rogue, plain_model.lost,
                 plain_model.tagless, plain_model.resets, ordered_model.lost, env.model.recovery[2].timeout_resets));
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// stats_admission
// ----------------------------------------------------------------------------
// Every reason code once or more, the request queue count with the result
// FIFO full, the bound registers, then traffic of an admitted and an
// unadmitted handle before and after the removal of the admission.
namespace {

constexpr int ADMIT_PORT = 4;
constexpr int LIST_PORT  = 5;
constexpr int ADMIT_VID  = 50;

// The result FIFO holds eight results and no request leaves the queue while
// it is full (Admission registers).
void compare_queue(AdmitBench& bench, Mismatches& out, int outstanding) {
  bench.env.run(400);
  uint32_t status = bench.read(RBT_AD_RES_STATUS);
  out.compare("RES_STATUS requests queued", RBT_AD_RES_QUEUED(status), uint32_t(std::max(0, outstanding - 8)));
  out.compare("RES_STATUS valid", RBT_AD_RES_VALID(status), outstanding > 0);
}

// Every result has been read, so each counter holds the count of its
// decisions (Admission registers).
void compare_decisions(AdmitBench& bench, Mismatches& out) {
  for (int reason = 0; reason < 9; reason++)
    out.compare(reason ? "REFUSED_" + reason_name(reason) : std::string("ACCEPTED"),
                bench.read(RBT_AD_REFUSED(reason)), bench.reasons[reason]);
  out.compare("LIST_ACCEPTED", bench.read(RBT_AD_LIST_ACCEPTED), bench.list_accepted);
  out.compare("LIST_REFUSED", bench.read(RBT_AD_LIST_REFUSED), bench.list_refused);
}

void admit_traffic(Env& env, int rounds) {
  static const int handles[] = {40, 60, 61};
  for (int i = 0; i < rounds; i++)
    for (int handle : handles) {
      FrameSpec spec;
      spec.da     = stream_mac(handle);
      spec.sa     = port_mac(0, 0x90);
      spec.vid    = ADMIT_VID;
      spec.pcp    = handle == 61 ? 0 : 6;
      spec.length = 64 + env.rng() % 400;
      env.send(0, spec);
    }
}

}  // namespace

void test_stats_admission(Env& env) {
  start(env);
  AdmitBench bench(env);
  std::array<uint64_t, 9> seen{};

  // Settings reach the bridge model too, so that it demotes the copies.
  bench.mirror = true;
  bench.set_classes(ADMIT_PORT, 0xF0, 1);
  bench.set_classes(LIST_PORT, 0x80, 0);
  bench.mirror = false;
  bench.set_shaper(ADMIT_PORT, 0, 5, true);
  bench.set_ungated_cycle(ADMIT_PORT, 1000000);

  // reasons on the ungated port
  const uint64_t wide = 100000000;
  bench.push(add_request(40, ADMIT_PORT, 6, 300, 1, 0, wide));
  bench.push(add_request(40, ADMIT_PORT, 6, 300, 1, 0, wide));
  bench.push(add_request(41, ADMIT_PORT, 2, 300, 1, 0, wide));
  bench.push(add_request(42, ADMIT_PORT, 6, 300, 0, 0, wide));
  bench.collect_all();
  bench.push(add_request(43, ADMIT_PORT, 5, 300, 1, 0, wide));
  bench.push(add_request(44, ADMIT_PORT, 4, 300, 1, 0, wide));
  bench.push(remove_request(45, ADMIT_PORT, 6));
  bench.push(add_request(46, ADMIT_PORT, 7, 300, 1, 0, 10));
  bench.collect_all();

  // a tight class 6 stream, broken by a class 7 burst
  uint64_t tight = bench.model.bounds(ADMIT_PORT, 6, bench.model.wire(ADMIT_PORT, 300)).larger();
  bench.push(add_request(47, ADMIT_PORT, 6, 300, 1, 0, static_cast<uint32_t>(tight + 10)));
  bench.push(add_request(48, ADMIT_PORT, 7, 1500, 4, 0, wide));
  bench.collect_all();

  // a gated port: a window too short, then a list with another cycle time
  GateList list;
  list.base  = env.time.ns() + 20000;
  list.cycle = 250000;
  list.entries.push_back({0xFF, 0, 200000});
  list.entries.push_back({0x7F, 0, 50000});
  bench.program_list(LIST_PORT, list);
  bench.request_change(LIST_PORT);
  bench.collect_all();
  bench.wait_swap(LIST_PORT);
  bench.push(add_request(50, LIST_PORT, 7, 200, 1, 0, 5000000));
  bench.push(add_request(51, LIST_PORT, 7, 1500, 20, 0, wide));
  bench.collect_all();
  list.base  = env.time.ns() + 5000000;
  list.cycle = 1000000;
  list.entries[0].interval = 950000;
  bench.program_list(LIST_PORT, list);
  bench.request_change(LIST_PORT);
  bench.collect_all();
  bench.check_state();
  for (int reason = 0; reason < 9; reason++) seen[reason] = bench.reasons[reason];
  for (int reason = 0; reason < 9; reason++)
    check(seen[reason] > 0, format("testbench: reason %s was never expected", reason_name(reason).c_str()));
  check(bench.list_accepted > 0 && bench.list_refused > 0, "testbench: a list change outcome was never expected");
  {
    Mismatches out("of the decision counters after every reason");
    compare_decisions(bench, out);
    out.done(env);
  }

  // queue count with the result FIFO full
  {
    Mismatches out("of the admission queue");
    for (int i = 0; i < 8; i++) bench.push(remove_request(100 + i, ADMIT_PORT, 7));
    compare_queue(bench, out, 8);
    for (int i = 0; i < 4; i++) bench.push(remove_request(110 + i, ADMIT_PORT, 7));
    compare_queue(bench, out, 12);
    int resp = bench.push_resp(remove_request(120, ADMIT_PORT, 7));
    if (resp != RESP_SLVERR) out.note(format("a fifth queued request answered %d, expected SLVERR", resp));
    bench.collect_one();
    compare_queue(bench, out, 11);
    bench.collect_all();
    compare_queue(bench, out, 0);
    compare_decisions(bench, out);
    out.done(env);
  }
  for (int p = 0; p < NUM_PORTS; p++) bench.sweep_ports.insert(p);
  for (int handle = 40; handle <= 51; handle++) bench.sweep_handles.insert(handle);
  bench.check_state();
  for (int reason = 0; reason < 9; reason++)
    env.figure(format("admission_%s", reason_name(reason).c_str()), static_cast<double>(bench.reasons[reason]),
               "results");

  // traffic of admitted and unadmitted handles, before and after removal
  for (int handle : {40, 60, 61}) stream_insert(env, stream_mac(handle), ADMIT_VID, handle, 1u << ADMIT_PORT);
  stream_flip(env);
  for (int handle = 0; handle < 1024; handle++) env.model.admitted_ports[handle] = bench.model.admitted(handle);
  admit_traffic(env, 10);
  quiet(env);
  {
    Mismatches out("with handle 40 admitted");
    compare_ports(env, out);
    compare_buffer(env, out);
    out.done(env);
  }
  bench.push(remove_request(40, ADMIT_PORT, 6));
  bench.collect_all();
  bench.check_state();
  env.model.admitted_ports[40] = bench.model.admitted(40);
  admit_traffic(env, 10);
  quiet(env);
  {
    Mismatches out("at the end");
    compare_ports(env, out);
    compare_decisions(bench, out);
    out.done(env);
  }
  env.finish();
}

}  // namespace tb
