// ============================================================================
// admit_traffic.h : admitted stream bursts beside best-effort overload
// ============================================================================
#pragma once

#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

constexpr uint16_t TRAFFIC_STREAM_VID = 10;

struct TrafficStream {
  int      handle    = 0;
  int      ingress   = 0;
  uint8_t  mask      = 0;
  int      cls       = 7;
  uint32_t max_frame = 64;
  uint32_t fpi       = 1;
  int      meter     = -1;
  bool     live      = true;
  bool     paused    = false;
  uint32_t in_flight = 0;
  uint64_t sent      = 0;
};

struct TimedCopy {
  uint64_t rx_last = 0;
  uint32_t bound   = 0;
  int      cls     = 0;
};

struct CopyFigures {
  uint64_t frames      = 0;
  uint64_t worst       = 0;
  uint32_t bound       = 0;
  double   worst_ratio = 0;
};

// Line time of a burst at the ingress, in ns
inline uint64_t burst_ns(const TrafficStream& stream) {
  uint64_t byte_ns = fast_port(stream.ingress) ? 1 : 8;
  return uint64_t(stream.fpi) * (stream.max_frame + 24) * byte_ns;
}

// ----------------------------------------------------------------------------
// Stream source, best-effort filler and latency of admitted copies
// ----------------------------------------------------------------------------
// Each live stream sends its FPI frames back to back once in every list
// cycle. The bursts of one ingress port never overlap and all end
// end_slack_ns before the cycle does, so every stream keeps to FPI frames
// per cycle at the ingress even when a port carries several streams.
class AdmitTraffic {
 public:
  explicit AdmitTraffic(Env& environment) : env(environment) {
    for (auto& row : bound_now) row.fill(~0u);
  }

  Env& env;

  // settings
  uint64_t stream_mac_base = 0x02000000C000ull;
  uint32_t cycle_ns        = 25000;
  uint64_t grid_ns         = 0;
  uint64_t plan_lead_ns    = 25000;
  uint64_t end_slack_ns    = 1000;
  // Fills the header of a best-effort frame of the port, or returns false
  // when the port sends none.
  std::function<bool(int, FrameSpec&)> best_effort;

  // state
  bool     streams_on = false;
  bool     be_on      = true;
  uint64_t next_cycle = 0;

  std::vector<TrafficStream>                                  streams;
  std::array<std::deque<std::pair<uint64_t, int>>, NUM_PORTS> due;
  std::map<uint32_t, int>                                     stream_of_id;
  std::map<std::pair<uint32_t, int>, TimedCopy>               waiting;
  std::array<std::array<uint32_t, NUM_CLASSES>, NUM_PORTS>    bound_now{};

  // results
  std::map<std::pair<int, int>, CopyFigures> figures;
  std::array<uint64_t, NUM_PORTS>            be_frames{};
  uint64_t    stream_frames = 0;
  uint64_t    late          = 0;
  std::string first_late;

  uint64_t stream_mac(int handle) const { return stream_mac_base | static_cast<uint64_t>(handle); }

  void hook(bool every_cycle) {
    if (every_cycle) env.on_cycle_hook = [this] { poll(); };
    env.on_rx_hook = [this](int port, const Frame& frame) { on_rx(port, frame); };
    env.on_tx_hook = [this](const TxCollected& collected) { on_tx(collected); };
  }

  void unhook() {
    env.on_cycle_hook = nullptr;
    env.on_rx_hook    = nullptr;
    env.on_tx_hook    = nullptr;
  }

  // Ingress time that the live bursts of a port take in each cycle
  uint64_t port_load_ns(int port) const {
    uint64_t sum = 0;
    for (const TrafficStream& stream : streams)
      if (stream.live && stream.ingress == port) sum += burst_ns(stream);
    return sum;
  }

  // --------------------------------------------------------------------------
  // Planning and sending
  // --------------------------------------------------------------------------
  // The free time of the port is cut at random points between the bursts,
  // which take their turns in a random order.
  void plan(uint64_t start_ns) {
    for (int port = 0; port < NUM_PORTS; port++) {
      std::vector<int> order;
      uint64_t         busy = 0;
      for (int s = 0; s < int(streams.size()); s++) {
        if (!streams[s].live || streams[s].ingress != port) continue;
        order.push_back(s);
        busy += burst_ns(streams[s]);
      }
      if (order.empty()) continue;
      if (busy + end_slack_ns >= cycle_ns)
        throw Failure(format("testbench: the bursts of port %d take %llu of a %u ns list cycle", port,
                             (unsigned long long)busy, cycle_ns));
      uint64_t              spare = cycle_ns - end_slack_ns - busy;
      std::vector<uint64_t> cuts;
      for (size_t i = 0; i < order.size(); i++) cuts.push_back(env.rng() % spare);
      std::sort(cuts.begin(), cuts.end());
      std::shuffle(order.begin(), order.end(), env.rng);

      uint64_t used = 0;
      for (size_t i = 0; i < order.size(); i++) {
        const TrafficStream& stream = streams[order[i]];
        for (uint32_t f = 0; f < stream.fpi; f++) due[port].push_back({start_ns + cuts[i] + used, order[i]});
        used += burst_ns(stream);
      }
      std::stable_sort(due[port].begin(), due[port].end(),
                       [](const auto& left, const auto& right) { return left.first < right.first; });
    }
  }

  Frame stream_frame(const TrafficStream& stream) {
    FrameSpec spec;
    spec.da     = stream_mac(stream.handle);
    spec.sa     = 0x020000000100ull | static_cast<uint64_t>(stream.ingress);
    spec.vid    = TRAFFIC_STREAM_VID;
    spec.pcp    = stream.cls;
    spec.length = env.rng() % 3 == 0 ? stream.max_frame : 64 + env.rng() % (stream.max_frame - 63);
    Frame frame;
    frame.bytes = build_frame(spec);
    return frame;
  }

  // Best-effort frames keep every source busy, but end before the next
  // stream frame of their port is due, so that stream frames enter on time.
  void top_up(int port, uint64_t now_ns) {
    if (!be_on || !best_effort || !env.rx[port].idle()) return;
    uint64_t byte_ns = fast_port(port) ? 1 : 8;
    uint64_t room    = ~0ull;
    if (!due[port].empty()) room = due[port].front().first > now_ns ? due[port].front().first - now_ns : 0;
    uint64_t fits = room / byte_ns;
    if (fits < 64 + 24 + 48) return;
    FrameSpec spec;
    spec.sa = 0x020000000200ull | static_cast<uint64_t>(port);
    if (!best_effort(port, spec)) return;
    spec.length = env.rng() % 2 ? MAX_STORED : 64 + env.rng() % (MAX_STORED - 63);
    spec.length = std::min<size_t>(spec.length, fits - 24 - 48);
    env.send(port, spec);
    be_frames[port]++;
  }

  // Plans the next list cycle plan_lead_ns ahead of it, sends the stream
  // frames that are due and tops every idle source up.
  void poll() {
    uint64_t now = env.time.ns();
    if (streams_on && now + plan_lead_ns >= grid_ns + next_cycle * cycle_ns) {
      plan(grid_ns + next_cycle * cycle_ns);
      next_cycle++;
    }
    for (int port = 0; port < NUM_PORTS; port++) {
      while (!due[port].empty() && due[port].front().first <= now) {
        int s = due[port].front().second;
        due[port].pop_front();
        TrafficStream& stream = streams[s];
        if (!stream.live || stream.paused) continue;
        uint32_t id      = env.send(port, stream_frame(stream));
        stream_of_id[id] = s;
        stream.in_flight++;
        stream.sent++;
        stream_frames++;
      }
      top_up(port, now);
    }
  }

  bool busy() const {
    for (const auto& queue : due)
      if (!queue.empty()) return true;
    return !waiting.empty();
  }

  // --------------------------------------------------------------------------
  // Latency of admitted copies
  // --------------------------------------------------------------------------
  // A copy on a port where its stream is admitted when its last beat arrives
  // is measured against the bound of its class in force at that time.
  void on_rx(int, const Frame& frame) {
    auto found = stream_of_id.find(frame.id);
    if (found == stream_of_id.end()) return;
    TrafficStream& stream = streams[found->second];
    stream.in_flight--;
    uint8_t admitted = env.model.admitted_ports[stream.handle] & stream.mask;
    for (int port = 0; port < NUM_PORTS; port++) {
      if (!((admitted >> port) & 1)) continue;
      TimedCopy copy;
      copy.rx_last = frame.last_cycle;
      copy.bound   = bound_now[port][stream.cls];
      copy.cls     = stream.cls;
      waiting[{frame.id, port}] = copy;
    }
  }

  // A cycle is 125/6 units of 0.1 ns, so the compare is done in sixths.
  void on_tx(const TxCollected& collected) {
    uint32_t id = 0;
    if (!find_id(collected.frame.bytes, id)) return;
    auto found = waiting.find({id, collected.port});
    if (found == waiting.end()) return;
    const TimedCopy& copy    = found->second;
    uint64_t         latency = collected.frame.last_cycle - copy.rx_last;
    double           units   = static_cast<double>(latency) * 125.0 / 6.0;
    double           ratio   = copy.bound ? units / copy.bound : 1e9;

    CopyFigures& figure = figures[{collected.port, copy.cls}];
    figure.frames++;
    if (ratio > figure.worst_ratio) {
      figure.worst_ratio = ratio;
      figure.worst       = latency;
      figure.bound       = copy.bound;
    }
    if (latency * 125 > uint64_t(copy.bound) * 6) {
      std::string text = format("port %d class %d frame id %u: latency %llu cycles (%.0f x 0.1 ns) above the "
                                "bound %u in force when it arrived (Admission Arithmetic, Units and Rates)",
                                collected.port, copy.cls, id, (unsigned long long)latency, units, copy.bound);
      if (late++ < 6) std::printf("late: %s\n", text.c_str());
      if (first_late.empty()) first_late = text;
    }
    waiting.erase(found);
  }

  // A copy that waits while the bound of its port and class rises is
  // measured against the larger bound.
  void set_bound(int port, int cls, uint32_t bound) {
    bound_now[port][cls] = bound;
    for (auto& [key, copy] : waiting)
      if (key.second == port && copy.cls == cls) copy.bound = std::max(copy.bound, bound);
  }

  uint64_t copies() const {
    uint64_t sum = 0;
    for (const auto& item : figures) sum += item.second.frames;
    return sum;
  }

  const CopyFigures* worst() const {
    const CopyFigures* found = nullptr;
    for (const auto& item : figures)
      if (!found || item.second.worst_ratio > found->worst_ratio) found = &item.second;
    return found;
  }

  double worst_ratio() const {
    const CopyFigures* found = worst();
    return found ? found->worst_ratio : 0.0;
  }
};

}  // namespace tb
