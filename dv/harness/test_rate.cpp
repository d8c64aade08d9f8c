// ============================================================================
// test_rate.cpp : line rate, express throughput and cut-through latency
// ============================================================================
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"

namespace tb {

void test_line_rate(Env& env);
void test_line_rate_64(Env& env);
void test_line_rate_1522(Env& env);
void test_line_rate_mix(Env& env);
void test_line_rate_streams(Env& env);
void test_cut_through_rate_10g(Env& env);
void test_cut_through_rate_1g(Env& env);
void test_cut_through_latency(Env& env);
void test_cut_through_contention(Env& env);

namespace {

constexpr double   NS_PER_CYCLE     = 1000.0 / 480.0;
constexpr double   RATE_TOLERANCE   = 0.005;
constexpr uint64_t LATENCY_LIMIT    = 48;
constexpr uint64_t FRAME_WAIT_LIMIT = 100000;

const std::array<uint8_t, NUM_PORTS> PAIRED_MASKS = {0x02, 0x01, 0x08, 0x04, 0x20, 0x10, 0x80, 0x40};

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
uint64_t port_mac(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | index; }

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

int    partner(int port) { return port ^ 1; }
double line_gbps(int port) { return fast_port(port) ? 10.0 : 1.0; }
size_t wire_bytes(size_t length) { return std::max(length, MIN_FRAME) + WIRE_OVERHEAD; }

double wire_cycles(int port, size_t length) {
  return static_cast<double>(wire_bytes(length) * byte_units(port)) / UNITS_PER_CYCLE;
}

size_t random_length(std::mt19937_64& rng, size_t low, size_t high) {
  switch (rng() % 4) {
    case 0:  return low;
    case 1:  return high;
    default: return low + rng() % (high - low + 1);
  }
}

void start(Env& env) {
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
  if (env.options.store_only) env.write_ok(RBT_BUF_CTRL, 0);
}

void set_default_masks(Env& env, const std::array<uint8_t, NUM_PORTS>& masks) {
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, masks[p]));
}

void report_latency(Env& env) {
  const char* rate[2] = {"10g", "1g"};
  for (int r = 0; r < 2; r++) {
    const LatencyStats& first = env.scoreboard.first_beat[r];
    if (!first.count) continue;
    env.figure(format("first_beat_latency_%s_min", rate[r]), static_cast<double>(first.min), "cycles");
    env.figure(format("first_beat_latency_%s_max", rate[r]), static_cast<double>(first.max), "cycles");
    env.figure(format("last_beat_latency_%s_max", rate[r]), static_cast<double>(env.scoreboard.last_beat[r].max),
               "cycles");
  }
}

void wait_delivered(Env& env, uint64_t limit) {
  env.run_until([&] { return env.traffic_idle() && env.scoreboard.pending_required() == 0; }, limit,
                "expected frames to leave");
}

void table_insert(Env& env, uint64_t mac, uint16_t vid, int handle, uint8_t mask) {
  env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(mac));
  env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(mac >> 32, vid, RBT_ST_KIND_DA));
  env.write_ok(RBT_ST_ENTRY, RBT_ST_ENTRY_VAL(handle, mask));
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_INSERT);
  uint32_t result = RBT_ST_RESULT(env.read_ok(RBT_ST_CMD_STATUS));
  check(result == RBT_ST_OK, format("insert of key %012llx vid %u answered result %u", (unsigned long long)mac, vid,
                                    result));
}

void table_flip(Env& env) {
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  uint64_t begin = env.cycle;
  while (env.read_ok(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
    check(env.cycle - begin < 100000, "stream table copy after FLIP never finished");
}

// ----------------------------------------------------------------------------
// Monitor: frame starts on the wire and the passage of every frame id
// ----------------------------------------------------------------------------
struct Start {
  uint64_t cycle;
  size_t   wire;
};

struct Passage {
  int      ingress  = -1;
  uint64_t rx_first = 0;
  uint64_t rx_last  = 0;
  uint64_t tx_first = 0;
  bool     sent     = false;

  int64_t latency() const { return static_cast<int64_t>(tx_first) - static_cast<int64_t>(rx_first); }
  int64_t lead() const { return static_cast<int64_t>(tx_first) - static_cast<int64_t>(rx_last); }
};

class Monitor {
 public:
  void attach(Env& env) {
    env.on_rx_hook = [this](int port, const Frame& frame) {
      in[port].push_back(Start{frame.first_cycle, wire_bytes(frame.bytes.size())});
      Passage& passage = passages[frame.id];
      passage.ingress  = port;
      passage.rx_first = frame.first_cycle;
      passage.rx_last  = frame.last_cycle;
    };
    env.on_tx_hook = [this](const TxCollected& collected) {
      if (collected.frame.fcs_error) return;
      out[collected.port].push_back(Start{collected.frame.first_cycle, wire_bytes(collected.frame.bytes.size())});
      uint32_t id = 0;
      if (!find_id(collected.frame.bytes, id)) return;
      Passage& passage = passages[id];
      passage.tx_first = collected.frame.first_cycle;
      passage.sent     = true;
    };
  }

  bool sent(uint32_t id) const {
    auto found = passages.find(id);
    return found != passages.end() && found->second.sent;
  }

  std::array<std::vector<Start>, NUM_PORTS> in;
  std::array<std::vector<Start>, NUM_PORTS> out;
  std::map<uint32_t, Passage>               passages;
};

// ----------------------------------------------------------------------------
// Rate over a window
// ----------------------------------------------------------------------------
// The window runs from the first frame start at or after `from` to the first
// frame start at or after `to`, so it holds whole frames and its error is one
// cycle at each end.
struct Rate {
  bool     valid  = false;
  double   gbps   = 0;
  uint64_t frames = 0;
  uint64_t cycles = 0;
};

Rate window_rate(std::vector<Start> starts, uint64_t from, uint64_t to) {
  std::sort(starts.begin(), starts.end(), [](const Start& a, const Start& b) { return a.cycle < b.cycle; });
  auto before = [](const Start& start, uint64_t cycle) { return start.cycle < cycle; };
  auto first  = std::lower_bound(starts.begin(), starts.end(), from, before);
  auto last   = std::lower_bound(first, starts.end(), to, before);
  Rate rate;
  if (first == starts.end() || last == starts.end() || first == last) return rate;
  uint64_t bytes = 0;
  for (auto it = first; it != last; ++it) bytes += it->wire;
  rate.valid  = true;
  rate.frames = static_cast<uint64_t>(last - first);
  rate.cycles = last->cycle - first->cycle;
  rate.gbps   = bytes * 8.0 / (rate.cycles * NS_PER_CYCLE);
  return rate;
}

// Checks one egress port against the ingress that feeds it
void check_rate(Env& env, const Monitor& monitor, int egress, int ingress, uint64_t from, uint64_t to,
                double offered_target, std::vector<std::string>& misses) {
  Rate offered = window_rate(monitor.in[ingress], from, to);
  Rate sent    = window_rate(monitor.out[egress], from, to);
  if (!offered.valid || !sent.valid) {
    misses.push_back(format("port %d: no frame started %s after the window, rate not measured", egress,
                            offered.valid ? "out" : "in"));
    return;
  }
  double ratio = sent.gbps / offered.gbps;
  env.figure(format("offered_port%d", egress), 1000.0 * offered.gbps, "Mb/s");
  env.figure(format("egress_port%d", egress), 1000.0 * sent.gbps, "Mb/s");
  env.figure(format("egress_to_offered_port%d", egress), 100.0 * ratio, "%");
  if (std::abs(offered.gbps / offered_target - 1.0) > RATE_TOLERANCE)
    misses.push_back(format("port %d: stimulus offered %.4f Gb/s, not %.4f Gb/s", ingress, offered.gbps,
                            offered_target));
  if (std::abs(ratio - 1.0) > RATE_TOLERANCE)
    misses.push_back(format("port %d: egress %.4f Gb/s against %.4f Gb/s offered (%.2f%%, limit 0.5%%)", egress,
                            sent.gbps, offered.gbps, 100.0 * ratio));
}

// Highest CELLS_USED of each class in `classes` over the next `cycles`
std::array<uint32_t, NUM_CLASSES> peak_cells(Env& env, uint8_t classes, uint64_t cycles) {
  std::array<uint32_t, NUM_CLASSES> peak{};
  uint64_t end = env.cycle + cycles;
  while (env.cycle < end)
    for (int c = 0; c < NUM_CLASSES; c++)
      if ((classes >> c) & 1) peak[c] = std::max(peak[c], env.read_ok(RBT_BUF_CELLS_USED(c)) & 0xFFFu);
  return peak;
}

// ----------------------------------------------------------------------------
// Line rate in steady state
// ----------------------------------------------------------------------------
// Every port repeats its own pattern at line rate with minimum gaps. The
// patterns of all ports share one period, so the occupancy samples at the two
// ends of the window see the same phase of the traffic.
struct LineRatePlan {
  std::array<std::vector<FrameSpec>, NUM_PORTS> pattern;
  uint64_t settle  = 0;
  uint64_t window  = 0;
  uint64_t sample  = 0;
  uint8_t  classes = 1;
};

void run_line_rate(Env& env, const LineRatePlan& plan) {
  Monitor monitor;
  monitor.attach(env);
  env.forbid_rx_stall = true;

  // traffic for the whole run and a little past the last sample
  double span = static_cast<double>(plan.settle + plan.window + plan.sample + 1500);
  for (int p = 0; p < NUM_PORTS; p++) {
    double cycles = 0;
    for (size_t i = 0; cycles < span; i++) {
      const FrameSpec& spec = plan.pattern[p][i % plan.pattern[p].size()];
      env.send(p, spec);
      cycles += wire_cycles(p, spec.length);
    }
  }

  uint64_t begin = env.cycle;
  env.run(plan.settle);
  uint64_t from   = env.cycle;
  auto     before = peak_cells(env, plan.classes, plan.sample);
  env.run(from + plan.window - env.cycle);
  uint64_t to    = env.cycle;
  auto     after = peak_cells(env, plan.classes, plan.sample);
  env.finish();

  env.figure("settle_cycles", static_cast<double>(from - begin), "cycles");
  env.figure("window_cycles", static_cast<double>(to - from), "cycles");
  std::vector<std::string> misses;
  for (int p = 0; p < NUM_PORTS; p++)
    check_rate(env, monitor, p, partner(p), from, to, line_gbps(partner(p)), misses);
  for (int c = 0; c < NUM_CLASSES; c++) {
    if (!((plan.classes >> c) & 1)) continue;
    env.figure(format("cells_class%d_window_start", c), before[c], "cells");
    env.figure(format("cells_class%d_window_end", c), after[c], "cells");
    if (after[c] > before[c])
      misses.push_back(format("class %d holds up to %u cells at the end of the window against %u at its start", c,
                              after[c], before[c]));
  }
  report_latency(env);
  if (!misses.empty()) {
    std::string reason = misses.front();
    if (misses.size() > 1) reason += format(" (and %zu more)", misses.size() - 1);
    for (const auto& miss : misses) std::printf("miss: %s\n", miss.c_str());
    throw Failure(reason);
  }
}

FrameSpec fixed_spec(int port, size_t length, int vid, int index) {
  FrameSpec spec;
  spec.da     = port_mac(partner(port), 0x100 + index);
  spec.sa     = port_mac(port, 1);
  spec.vid    = vid;
  spec.length = length;
  return spec;
}

// A 1 Gb/s frame of 64 bytes takes 337.92 cycles on the wire, so 25 of them
// (and 250 at 10 Gb/s) repeat every 8,448 cycles.
LineRatePlan small_frame_plan() {
  LineRatePlan plan;
  for (int p = 0; p < NUM_PORTS; p++) plan.pattern[p] = {fixed_spec(p, 64, -1, 0)};
  plan.settle = 4000;
  plan.window = 3 * 8448;
  plan.sample = 8448;
  return plan;
}

}  // namespace

void test_line_rate_64(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  run_line_rate(env, small_frame_plan());
}

// Tagged 1,522-byte frames take 5,936.64 cycles at 1 Gb/s, so the traffic
// repeats within a fraction of a cycle every 5,937 cycles.
void test_line_rate_1522(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  LineRatePlan plan;
  for (int p = 0; p < NUM_PORTS; p++) plan.pattern[p] = {fixed_spec(p, 1522, 100, 0)};
  plan.settle = 12000;
  plan.window = 5 * 5937;
  plan.sample = 5937;
  run_line_rate(env, plan);
}

// Random lengths from 64 to 1,522 bytes, half of them tagged with PCP 0 to 2.
// Each port draws its own list that fills exactly 12,288 cycles of wire time
// (32,000 bytes at 10 Gb/s, 3,200 at 1 Gb/s) and repeats it.
void test_line_rate_mix(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  const uint64_t period = 12288;

  LineRatePlan plan;
  for (int p = 0; p < NUM_PORTS; p++) {
    size_t remaining = period * UNITS_PER_CYCLE / byte_units(p);
    std::vector<size_t> lengths;
    while (remaining > 2 * wire_bytes(1522)) {
      size_t length = random_length(env.rng, 64, 1522);
      lengths.push_back(length);
      remaining -= wire_bytes(length);
    }
    lengths.push_back(remaining / 2 - WIRE_OVERHEAD);
    lengths.push_back(remaining - remaining / 2 - WIRE_OVERHEAD);

    for (size_t i = 0; i < lengths.size(); i++) {
      bool tagged = lengths[i] > MAX_STORED || env.rng() % 2;
      FrameSpec spec = fixed_spec(p, lengths[i], tagged ? 100 : -1, static_cast<int>(i % 13));
      spec.pcp       = tagged ? static_cast<int>(env.rng() % 3) : 0;
      plan.pattern[p].push_back(spec);
    }
    env.figure(format("pattern_frames_port%d", p), static_cast<double>(lengths.size()), "frames");
  }
  plan.settle  = period;
  plan.window  = 2 * period;
  plan.sample  = period;
  plan.classes = 0x07;
  run_line_rate(env, plan);
}

// Every frame hits a null-stream entry, so each carries a handle through the
// event pipeline at the highest frame rate of all eight ports.
void test_line_rate_streams(Env& env) {
  start(env);
  set_default_masks(env, {0, 0, 0, 0, 0, 0, 0, 0});
  const int per_port = 4;
  LineRatePlan plan = small_frame_plan();
  for (int p = 0; p < NUM_PORTS; p++) {
    plan.pattern[p].clear();
    for (int k = 0; k < per_port; k++) {
      FrameSpec spec = fixed_spec(p, 64, -1, 0);
      spec.da        = port_mac(partner(p), 0x800 + k);
      table_insert(env, spec.da, 1, per_port * p + k, static_cast<uint8_t>(1u << partner(p)));
      plan.pattern[p].push_back(spec);
    }
  }
  table_flip(env);
  run_line_rate(env, plan);
}

// ----------------------------------------------------------------------------
// Express throughput after cut-through
// ----------------------------------------------------------------------------
namespace {

// A store-and-forward copy cannot leave before its frame has ended and passed
// the event pipeline. The smallest such lead on the idle bridge is the
// reference: a copy that leaves earlier relative to its last beat in was cut
// through. The isolated cut-through copies must beat it, or the distinction
// cannot be made and the test fails.
struct Lead {
  int64_t min = INT64_MAX;
  int64_t max = INT64_MIN;
};

Lead isolated_leads(Env& env, Monitor& monitor, int egress, int count, uint64_t spacing) {
  Lead lead;
  for (int i = 0; i < count; i++) {
    FrameSpec spec = fixed_spec(0, 64, -1, 0);
    spec.da        = port_mac(egress, 0x900 + i);
    uint32_t id    = env.send(0, spec);
    env.run_until([&] { return monitor.sent(id); }, FRAME_WAIT_LIMIT, "an isolated frame to leave");
    const Passage& passage = monitor.passages[id];
    lead.min = std::min(lead.min, passage.lead());
    lead.max = std::max(lead.max, passage.lead());
    env.run(spacing + env.rng() % 7);
  }
  return lead;
}

void run_express_stream(Env& env, int egress, uint64_t gap_bytes, uint64_t settle, uint64_t window) {
  start(env);
  set_default_masks(env, {static_cast<uint8_t>(1u << egress), 0, 0, 0, 0, 0, 0, 0});
  env.forbid_rx_stall = true;
  Monitor monitor;
  monitor.attach(env);

  // The cut-through copies are spaced by the wire time of a full-size frame on
  // the egress, so that a charge of QMAX_SDU for the previous copy has run out.
  env.write_ok(RBT_BUF_CTRL, 0);
  Lead stored = isolated_leads(env, monitor, egress, 8, 300);
  env.write_ok(RBT_BUF_CTRL, RBT_BUF_CUT_THROUGH_EN);
  Lead cut = isolated_leads(env, monitor, egress, 3, static_cast<uint64_t>(wire_cycles(egress, 1522)) + 300);
  env.figure("store_and_forward_lead_min", static_cast<double>(stored.min), "cycles");
  env.figure("cut_through_lead_max", static_cast<double>(cut.max), "cycles");
  check(cut.max < stored.min,
        format("an isolated cut-through copy leaves %lld cycles after its last beat in, a store-and-forward copy "
               "%lld, so cut-through cannot be seen",
               (long long)cut.max, (long long)stored.min));

  // the stream, 64-byte frames with a fixed gap
  env.rx[0].extra_gap_bytes = gap_bytes;
  double   period = wire_cycles(0, 64) + static_cast<double>(gap_bytes * UNITS_PER_BYTE_10) / UNITS_PER_CYCLE;
  uint64_t count  = static_cast<uint64_t>((settle + window + 2000) / period) + 1;
  std::vector<uint32_t> ids;
  for (uint64_t i = 0; i < count; i++) {
    FrameSpec spec = fixed_spec(0, 64, -1, 0);
    spec.da        = port_mac(egress, 0xA00 + i % 7);
    ids.push_back(env.send(0, spec));
  }
  env.run(settle);
  uint64_t from = env.cycle;
  env.run(window);
  uint64_t to = env.cycle;
  env.finish();

  std::vector<std::string> misses;
  double offered_gbps = wire_bytes(64) * 8.0 / (period * NS_PER_CYCLE);
  check_rate(env, monitor, egress, 0, from, to, offered_gbps, misses);

  uint64_t stored_count = 0;
  int64_t  lead_max     = INT64_MIN;
  for (size_t i = 0; i < ids.size(); i++) {
    const Passage& passage = monitor.passages[ids[i]];
    lead_max = std::max(lead_max, passage.lead());
    if (passage.lead() < stored.min) continue;
    if (!stored_count)
      misses.push_back(format("frame %zu of %zu (id %u) was not cut through: first beat out %lld cycles after its "
                              "last beat in, store-and-forward takes at least %lld",
                              i + 1, ids.size(), ids[i], (long long)passage.lead(), (long long)stored.min));
    stored_count++;
  }
  env.figure("stream_frames", static_cast<double>(ids.size()), "frames");
  env.figure("stream_frames_not_cut_through", static_cast<double>(stored_count), "frames");
  env.figure("stream_lead_max", static_cast<double>(lead_max), "cycles");
  report_latency(env);
  if (!misses.empty()) {
    for (const auto& miss : misses) std::printf("miss: %s\n", miss.c_str());
    throw Failure(misses.front() + (misses.size() > 1 ? format(" (and %zu more)", misses.size() - 1) : ""));
  }
}

}  // namespace

// One 64-byte frame every 96 cycles (162 bytes of extra gap). The previous
// copy has left well before the next header completes, so every frame finds
// the egress idle and must be cut through.
void test_cut_through_rate_10g(Env& env) { run_express_stream(env, 1, 162, 2000, 200 * 96); }

// 64-byte frames from port 0 at the line rate of port 2, one every 337.92
// cycles (792 bytes of extra gap at 10 Gb/s)
void test_cut_through_rate_1g(Env& env) { run_express_stream(env, 2, 792, 4000, 3 * 8448); }

// ----------------------------------------------------------------------------
// Cut-through first-beat latency
// ----------------------------------------------------------------------------
namespace {

// A sample that reuses an egress waits for the wire time of a full-size frame
// there first, so that a charge of QMAX_SDU left by the previous copy has run
// out. Samples to the 1 Gb/s ports take a new egress each time instead.
struct Sample {
  int    ingress;
  int    egress;
  size_t length;
};

// Random frames at line rate on every port but port 0, topped up before each
// sample so that no port runs out
void top_up_load(Env& env) {
  for (int p = 1; p < NUM_PORTS; p++) {
    size_t depth = fast_port(p) ? 24 : 4;
    for (int i = 0; env.rx[p].queued() < depth; i++) {
      FrameSpec spec;
      spec.da     = port_mac(9, 0x600 + i % 11);
      spec.sa     = port_mac(p, 0x60);
      spec.length = random_length(env.rng, 64, 1518);
      env.send(p, spec);
    }
  }
}

LatencyStats run_case(Env& env, Monitor& monitor, const std::string& name, const std::vector<Sample>& samples,
                      bool loaded) {
  LatencyStats stats;
  std::array<uint64_t, NUM_PORTS> egress_free{};
  int index = 0;
  for (const Sample& sample : samples) {
    if (env.cycle < egress_free[sample.egress]) env.run(egress_free[sample.egress] - env.cycle);
    if (loaded) top_up_load(env);
    if ((env.model.port_cfg[sample.ingress] >> 16) != (1u << sample.egress))
      env.write_ok(RBT_IN_PORT_CFG(sample.ingress), RBT_PORT_CFG(1, 0, 1u << sample.egress));

    FrameSpec spec;
    spec.da     = port_mac(9, 0x500 + index);
    spec.sa     = port_mac(sample.ingress, 0x50);
    spec.length = sample.length;
    spec.vid    = index % 2 ? 100 : -1;
    spec.pcp    = 7;
    uint32_t id = env.send(sample.ingress, spec);
    env.run_until([&] { return monitor.sent(id); }, FRAME_WAIT_LIMIT, "the measured frame to leave");
    stats.add(static_cast<uint64_t>(monitor.passages[id].latency()));
    if (loaded)
      for (int p = 1; p < NUM_PORTS; p++)
        check(!env.rx[p].idle(), format("%s: the load on port %d ran out during a sample", name.c_str(), p));

    egress_free[sample.egress] = env.cycle + static_cast<uint64_t>(wire_cycles(sample.egress, 1522));
    env.run(200 + env.rng() % 97);
    index++;
  }
  if (loaded) {
    for (int p = 1; p < NUM_PORTS; p++) env.rx[p].clear();
    wait_delivered(env, 400000);
  }
  env.figure("first_beat_" + name + "_max", static_cast<double>(stats.max), "cycles");
  env.figure("first_beat_" + name + "_min", static_cast<double>(stats.min), "cycles");
  return stats;
}

std::vector<Sample> to_port1(Env& env, int count) {
  std::vector<Sample> samples;
  for (int i = 0; i < count; i++) samples.push_back(Sample{0, 1, random_length(env.rng, 64, 1518)});
  return samples;
}

std::vector<Sample> to_slow_ports(Env& env, bool from_slow) {
  std::vector<Sample> samples;
  for (int egress = 2; egress < NUM_PORTS; egress++)
    samples.push_back(Sample{from_slow ? partner(egress) : 0, egress, random_length(env.rng, 64, 400)});
  return samples;
}

}  // namespace

void test_cut_through_latency(Env& env) {
  start(env);
  set_default_masks(env, {0, 0, 0, 0, 0, 0, 0, 0});
  Monitor monitor;
  monitor.attach(env);
  std::vector<std::pair<std::string, LatencyStats>> cases;
  auto measure = [&](const std::string& name, const std::vector<Sample>& samples, bool loaded) {
    cases.emplace_back(name, run_case(env, monitor, name, samples, loaded));
  };

  // idle bridge
  measure("10g_10g_idle", to_port1(env, 12), false);
  measure("10g_1g_idle", to_slow_ports(env, false), false);
  run_case(env, monitor, "1g_1g_idle", to_slow_ports(env, true), false);

  // The other seven ports at line rate. Port 1 sends to port 0 and the slow
  // ports to their partners, or all to port 1 while port 0 samples the slow
  // ports, so the measured egress stays idle.
  set_default_masks(env, PAIRED_MASKS);
  top_up_load(env);
  env.run(3000);
  measure("10g_10g_load", to_port1(env, 12), true);

  set_default_masks(env, {0x04, 0x01, 0x02, 0x02, 0x02, 0x02, 0x02, 0x02});
  top_up_load(env);
  env.run(6000);
  measure("10g_1g_load", to_slow_ports(env, false), true);
  env.finish();

  std::string misses;
  for (const auto& entry : cases) {
    if (!entry.second.count) misses += format(" %s has no sample;", entry.first.c_str());
    else if (entry.second.max > LATENCY_LIMIT)
      misses += format(" %s %llu;", entry.first.c_str(), (unsigned long long)entry.second.max);
  }
  check(misses.empty(),
        format("first-beat latency from a 10 Gb/s port above 48 cycles (Cut-Through), cycles:%s", misses.c_str()));
}

// ----------------------------------------------------------------------------
// Eight cut-through frames at once
// ----------------------------------------------------------------------------
// The six 1 Gb/s ports start together and the two 10 Gb/s ports follow after
// an offset, so the 10 Gb/s lines meet the 1 Gb/s lines at both buffer slots
// in different phases. Every frame goes to its idle partner port. The frames
// are long enough that a cut-through copy starts before its frame has ended.
void test_cut_through_contention(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  Monitor monitor;
  monitor.attach(env);

  // Rounds start a full-size 1 Gb/s frame time apart, so that a charge of
  // QMAX_SDU left by the previous round has run out.
  const uint64_t offsets[] = {0, 0, 23, 61, 97, 140, 201, 290};
  const uint64_t spacing   = static_cast<uint64_t>(wire_cycles(2, 1522)) + 600;
  std::vector<uint32_t> ids;
  int round = 0;
  for (uint64_t offset : offsets) {
    uint64_t round_start = env.cycle;
    for (int p = 2; p < NUM_PORTS; p++) {
      FrameSpec spec = fixed_spec(p, 512 + env.rng() % 400, round % 2 ? 100 : -1, round);
      ids.push_back(env.send(p, spec));
    }
    env.run(offset);
    for (int p = 0; p < 2; p++) {
      FrameSpec spec = fixed_spec(p, 512 + env.rng() % 1007, round % 2 ? -1 : 100, round);
      ids.push_back(env.send(p, spec));
    }
    wait_delivered(env, 100000);
    uint64_t next_round = std::max(env.cycle + 300, round_start + spacing);
    env.run(next_round - env.cycle);
    round++;
  }
  env.finish();

  LatencyStats latency[2];
  std::string  stored;
  for (uint32_t id : ids) {
    const Passage& passage = monitor.passages[id];
    if (passage.lead() >= 0 && stored.empty())
      stored = format("frame id %u from port %d was not cut through (first beat out %lld cycles after its last "
                      "beat in)",
                      id, passage.ingress, (long long)passage.lead());
    latency[fast_port(passage.ingress) ? 0 : 1].add(static_cast<uint64_t>(passage.latency()));
  }
  env.figure("rounds", static_cast<double>(round), "rounds");
  env.figure("first_beat_10g_contended_max", static_cast<double>(latency[0].max), "cycles");
  env.figure("first_beat_10g_contended_min", static_cast<double>(latency[0].min), "cycles");
  env.figure("first_beat_1g_contended_max", static_cast<double>(latency[1].max), "cycles");
  check(stored.empty(), stored);
  check(latency[0].count == 2u * round, "a 10 Gb/s frame has no latency sample");
  check(latency[0].max <= LATENCY_LIMIT,
        format("first-beat latency from a 10 Gb/s port reached %llu cycles with eight cut-through frames, target 48 "
               "(Cut-Through)",
               (unsigned long long)latency[0].max));
}

// ----------------------------------------------------------------------------
// line_rate: a short random mix at line rate without loss
// ----------------------------------------------------------------------------
void test_line_rate(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  env.forbid_rx_stall = true;

  const int frames_fast = 100;
  const int frames_slow = 10;
  for (int p = 0; p < NUM_PORTS; p++) {
    int count = fast_port(p) ? frames_fast : frames_slow;
    for (int i = 0; i < count; i++) {
      FrameSpec spec;
      spec.da = port_mac(7 - p, 0x100 + i % 13);
      spec.sa = port_mac(p, 1 + i % 5);
      if (env.rng() % 2) {
        spec.vid    = 100;
        spec.pcp    = static_cast<int>(env.rng() % 3);
        spec.length = random_length(env.rng, 64, 1522);
      } else {
        spec.length = random_length(env.rng, 64, 1518);
      }
      env.send(p, spec);
    }
  }
  env.run_until([&] { return env.traffic_idle(); }, 2000000, "receive queues to empty");
  env.finish();
  report_latency(env);
}

}  // namespace tb
