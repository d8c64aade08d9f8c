// ============================================================================
// test_closure.cpp : stream gate edge tests
// ============================================================================
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <deque>
#include <map>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"


namespace tb {

void test_psfp_gate_edges(Env& env);
void test_sgate_edges_busy(Env& env);

namespace {

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

double wall_seconds(std::chrono::steady_clock::time_point started) {
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  return wall.count();
}

// ----------------------------------------------------------------------------
// Stream gate edge probes
// ----------------------------------------------------------------------------
constexpr int      SG_GATES        = 64;
constexpr int      SG_PLAIN_HANDLE = 300;
constexpr int      SG_PROBE_HANDLE = 600;
constexpr int      SG_VID          = 10;
constexpr uint64_t SG_BASE_LEAD_NS = 8000;

// Shortest entry interval of a stream gate list (Limits), and the spacing at
// which model-checked frames still fit between the edges
constexpr uint32_t SG_INTERVAL_MIN_NS = 500;
constexpr uint32_t SG_PLAIN_NS        = 1650;

// Frames see the new state from the cycle after E1, the first cycle whose
// sampled time is at or after the edge.
constexpr int64_t SG_CHANGE_FIRST = 1;
constexpr int64_t SG_CHANGE_LAST  = 1;

// No other frame is received from 400 ns before an edge to 200 ns after it,
// so the START of a probe waits for nothing and its gate read falls exactly
// on the fixed part after its header beat.
constexpr uint64_t SG_QUIET_BEFORE_NS = 400;
constexpr uint64_t SG_QUIET_AFTER_NS  = 200;

// A probe counts when its read lands within three cycles of the edge on the
// side it aimed at, and is placed again at a later edge otherwise.
constexpr int64_t SG_PROBE_REACH = 3;

constexpr uint64_t SG_ACCESS_LIMIT = 20000;

int64_t start_fixed(bool tagged, int64_t beat1_to_header) {
  return tagged ? std::max<int64_t>(6, 11 - beat1_to_header) : 11;
}

uint64_t probe_mac(int gate) { return stream_mac(SG_PROBE_HANDLE + gate); }
uint64_t plain_mac(int gate) { return stream_mac(SG_PLAIN_HANDLE + gate); }

// Gate g is open with IPV g mod 8 in entry 0 and closed in entry 1.
uint32_t open_entry(int gate, uint32_t interval) { return RBT_SG_ENTRY(1, 1, gate % 8, interval); }
uint32_t closed_entry(uint32_t interval) { return RBT_SG_ENTRY(0, 0, 0, interval); }

struct ProbeTask {
  int  gate    = 0;
  bool opening = false;
  int  side    = 1;
};

struct Probe {
  ProbeTask task;
  int       edge    = 0;
  int       port    = 0;
  uint64_t  sent    = 0;
  int64_t   read    = 0;
  int64_t   offset  = 0;
  bool      entered = false;
  bool      arrived = false;
};

// One register access at a time beside the traffic. A read of SG_STATUS
// that finds a change pending skips the rest of the script of that gate.
struct RegisterOp {
  bool     write   = false;
  uint32_t address = 0;
  uint32_t data    = 0;
  int      gate    = -1;
};

class RegisterAgent {
 public:
  explicit RegisterAgent(Env& environment) : env_(environment) {}

  std::deque<RegisterOp> ops;
  uint64_t               accesses = 0;
  uint64_t               changes  = 0;
  uint64_t               skipped  = 0;

  void poll() {
    if (busy_ && !(write_ ? env_.axil.write_done : env_.axil.read_done)) {
      check(env_.cycle - started_ < SG_ACCESS_LIMIT,
            format("%s of 0x%05x not answered after %llu cycles beside the gate edges", write_ ? "write" : "read",
                   current_.address, (unsigned long long)SG_ACCESS_LIMIT));
      return;
    }
    if (busy_) {
      busy_ = false;
      accesses++;
      int resp = write_ ? env_.axil.write_resp : env_.axil.read_resp;
      check(resp == RESP_OKAY, format("%s of 0x%05x answered %d beside the gate edges", write_ ? "write" : "read",
                                      current_.address, resp));
      if (!write_ && current_.gate >= 0 && (env_.axil.read_data & 1u)) {
        skipped++;
        while (!ops.empty() && ops.front().gate == current_.gate) ops.pop_front();
      }
      if (write_ && (current_.address & 0xFFu) == 0 && (current_.data & RBT_SG_CTRL_CHANGE)) changes++;
    }
    if (ops.empty()) return;
    current_ = ops.front();
    ops.pop_front();
    write_   = current_.write;
    busy_    = true;
    started_ = env_.cycle;
    if (write_) env_.start_write(current_.address, current_.data);
    else env_.start_read(current_.address);
  }

  bool idle() const { return !busy_ && ops.empty(); }

 private:
  Env&       env_;
  RegisterOp current_;
  bool       busy_    = false;
  bool       write_   = false;
  uint64_t   started_ = 0;
};

struct EdgeRun {
  uint32_t interval_ns = SG_INTERVAL_MIN_NS;
  int      edge_limit  = 0;
  int      group       = 0;
  bool     both_sides  = false;
  bool     plain       = false;
  bool     software    = false;
};

void run_sgate_edges(Env& env, const EdgeRun& run) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  const uint32_t interval = run.interval_ns;

  // Plain frames are checked by the model, so their gates and filters are
  // written through it. The probe filters are not, and the model forwards
  // every probe as if it had no filter. Each probe takes the class that its
  // open gate gives it, so a probe that passes leaves unchanged.
  auto quiet_write = [&](uint32_t address, uint32_t data) {
    env.start_write(address, data);
    env.run_until([&] { return env.axil.write_done; }, 100000, format("write to 0x%05x", address).c_str());
    check(env.axil.write_resp == RESP_OKAY,
          format("write of 0x%08x to 0x%05x answered %d", data, address, env.axil.write_resp));
  };
  auto gate_write = [&](uint32_t address, uint32_t data) {
    if (run.plain) env.write_ok(address, data);
    else quiet_write(address, data);
  };

  for (int g = 0; g < SG_GATES; g++) {
    uint8_t mask = g % 2 == 0 ? 0x02 : 0x01;
    stream_insert(env, probe_mac(g), SG_VID, SG_PROBE_HANDLE + g, mask);
    if (run.plain) stream_insert(env, plain_mac(g), SG_VID, SG_PLAIN_HANDLE + g, mask);
  }
  stream_flip(env);
  for (int g = 0; g < SG_GATES; g++) {
    gate_write(RBT_SG_CYCLE(g), 2 * interval);
    gate_write(RBT_SG_LEN(g), 2);
    gate_write(RBT_SG_ADMIN(g, 0), open_entry(g, interval));
    gate_write(RBT_SG_ADMIN(g, 1), closed_entry(interval));
    quiet_write(RBT_PSFP_FILTER_CFG(SG_PROBE_HANDLE + g), RBT_FILTER_ENABLE | RBT_FILTER_GATE(g));
    if (run.plain) env.write_ok(RBT_PSFP_FILTER_CFG(SG_PLAIN_HANDLE + g), RBT_FILTER_ENABLE | RBT_FILTER_GATE(g));
  }
  const uint64_t base = env.time.ns() + SG_BASE_LEAD_NS;
  for (int g = 0; g < SG_GATES; g++) {
    gate_write(RBT_SG_BASE_LO(g), static_cast<uint32_t>(base));
    gate_write(RBT_SG_BASE_HI(g), static_cast<uint32_t>(base >> 32));
  }
  for (int g = 0; g < SG_GATES; g++) gate_write(RBT_SG_CTRL(g), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE);
  check(env.time.ns() + 3000 < base, "testbench: the stream gate lists were set up after their base time");
  env.droppable_classes = 0xFF;

  // probes
  // Every gate is probed in the last cycle before the change and in the
  // first cycle after it, on edges of opposite kinds, or on one side only,
  // half of the gates before and half after.
  std::deque<ProbeTask> pending;
  for (int g = 0; g < SG_GATES; g++) {
    bool opening = (g % 2) != run.group;
    bool early   = (g / 2) % 2 != run.group;
    pending.push_back(ProbeTask{g, opening, early ? -1 : 1});
    if (run.both_sides) pending.push_back(ProbeTask{g, !opening, early ? 1 : -1});
  }
  std::vector<Probe>         probes;
  std::map<uint32_t, size_t> probe_of_id;
  std::vector<int64_t>       first_sample(1, 0);
  std::array<int64_t, 2>     lead{15, 15};
  std::map<int64_t, int>     offsets;
  int                        placed_again = 0;

  env.on_rx_hook = [&](int, const Frame& frame) {
    auto found = probe_of_id.find(frame.id);
    if (found == probe_of_id.end()) return;
    Probe&  probe  = probes[found->second];
    Header  header = parse_header(frame.bytes);
    size_t  beat   = (header.ether_offset + 1) / 8;
    int64_t at     = static_cast<int64_t>(frame.beat_cycles.at(beat));
    int64_t fixed  = start_fixed(header.tagged || header.rtag, at - static_cast<int64_t>(frame.beat_cycles.at(1)));
    probe.read     = at + fixed;
    probe.offset   = probe.read - first_sample.at(probe.edge);
    probe.entered  = true;
    lead[probe.port] = probe.read - static_cast<int64_t>(probe.sent);
    offsets[probe.offset]++;
    bool early = probe.offset < SG_CHANGE_FIRST && probe.offset >= SG_CHANGE_FIRST - SG_PROBE_REACH;
    bool late  = probe.offset >= SG_CHANGE_LAST && probe.offset < SG_CHANGE_LAST + SG_PROBE_REACH;
    if ((probe.task.side < 0 && !early) || (probe.task.side > 0 && !late)) {
      pending.push_back(probe.task);
      placed_again++;
    }
  };
  env.on_tx_hook = [&](const TxCollected& collected) {
    uint32_t id = 0;
    if (!find_id(collected.frame.bytes, id)) return;
    auto found = probe_of_id.find(id);
    if (found != probe_of_id.end() && !collected.frame.fcs_error) probes[found->second].arrived = true;
  };

  // register traffic
  RegisterAgent agent(env);
  int           agent_gate = 0;
  auto refill = [&] {
    uint64_t now = env.time.ns();
    if (now < base) return;
    int      g     = agent_gate++ % SG_GATES;
    uint64_t cycle = 2ull * interval;
    uint64_t ahead = base + ((now + 3000 - base) / cycle + 1) * cycle;
    uint64_t again = (agent_gate / SG_GATES) % 2 ? base : ahead;
    agent.ops.push_back({false, RBT_SG_STATUS(g), 0, g});
    agent.ops.push_back({true, RBT_SG_ADMIN(g, 0), open_entry(g, interval), g});
    agent.ops.push_back({true, RBT_SG_ADMIN(g, 1), closed_entry(interval), g});
    agent.ops.push_back({true, RBT_SG_CYCLE(g), static_cast<uint32_t>(cycle), g});
    agent.ops.push_back({true, RBT_SG_LEN(g), 2, g});
    agent.ops.push_back({true, RBT_SG_BASE_LO(g), static_cast<uint32_t>(again), g});
    agent.ops.push_back({true, RBT_SG_BASE_HI(g), static_cast<uint32_t>(again >> 32), g});
    agent.ops.push_back({false, RBT_SG_OPER(g, 0), 0, -1});
    agent.ops.push_back({true, RBT_SG_CTRL(g), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE, g});
  };

  // plain frames between the quiet windows
  PacedSender                   pacer(env);
  std::array<uint64_t, SG_GATES> plain_checked{};
  uint64_t                      plain_frames = 0;

  int edge = 0;
  for (edge = 1; edge <= run.edge_limit && !pending.empty(); edge++) {
    const uint64_t edge_ns = base + uint64_t(edge) * interval;
    const uint64_t next_ns = edge_ns + interval;
    const bool     opening = edge % 2 == 0;
    first_sample.push_back(0);
    if (edge % 32 == 0) {
      std::printf("edge %d: cycle %llu, %zu probes placed, %zu waiting\n", edge, (unsigned long long)env.cycle,
                  probes.size(), pending.size());
      std::fflush(stdout);
    }

    // the probe of this edge, if one is pending for its kind
    int task_index = -1;
    for (size_t i = 0; i < pending.size() && task_index < 0; i++)
      if (pending[i].opening == opening) task_index = static_cast<int>(i);
    ProbeTask task;
    if (task_index >= 0) {
      task = pending[static_cast<size_t>(task_index)];
      pending.erase(pending.begin() + task_index);
    }
    bool    probe_sent = task_index < 0;
    int     port       = task.gate % 2;
    int64_t target     = task.side < 0 ? SG_CHANGE_FIRST - 1 : SG_CHANGE_LAST;

    while (env.time.ns() < next_ns - SG_QUIET_BEFORE_NS) {
      uint64_t units = env.time.units();
      uint64_t now   = env.time.ns();
      if (!first_sample[edge] && now >= edge_ns) first_sample[edge] = static_cast<int64_t>(env.cycle);

      // E1 ahead of time, from the time unit's own step
      int64_t e1 = first_sample[edge];
      if (!e1) e1 = static_cast<int64_t>(env.cycle + (edge_ns * 3000 - units + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE);
      if (!probe_sent && static_cast<int64_t>(env.cycle) + lead[port] >= e1 + target) {
        check(env.rx[port].idle(), format("testbench: port %d busy when the probe of edge %d was due", port, edge));
        FrameSpec spec;
        spec.da     = probe_mac(task.gate);
        spec.sa     = 0x020000000000ull | (uint64_t(port) << 16) | 0x66;
        spec.vid    = SG_VID;
        spec.pcp    = task.gate % 8;
        spec.length = 64;
        Probe probe;
        probe.task = task;
        probe.edge = edge;
        probe.port = port;
        probe.sent = env.cycle;
        probe_of_id[pacer.send(port, spec)] = probes.size();
        probes.push_back(probe);
        probe_sent = true;
      }

      bool between = now >= edge_ns + SG_QUIET_AFTER_NS && now + SG_QUIET_BEFORE_NS + 200 < next_ns;
      if (run.plain && between) {
        for (int p = 0; p < 2; p++) {
          if (!pacer.ready(p)) continue;
          int gate = -1;
          for (int g = p; g < SG_GATES; g += 2)
            if (gate < 0 || plain_checked[g] < plain_checked[gate]) gate = g;
          if (!env.model.sgate_settled(gate, now - 200, now + 600)) continue;
          FrameSpec spec;
          spec.da     = plain_mac(gate);
          spec.sa     = 0x020000000000ull | (uint64_t(p) << 16) | 0x55;
          spec.vid    = SG_VID;
          spec.pcp    = 3;
          spec.length = 64;
          pacer.send(p, spec);
          plain_checked[gate] = env.cycle;
          plain_frames++;
        }
      }

      if (run.software) {
        if (agent.idle()) refill();
        agent.poll();
      }
      env.tick();
    }
  }
  while (!agent.idle()) {
    agent.poll();
    env.tick();
  }
  env.run(2000);
  env.finish();
  env.on_rx_hook = nullptr;
  env.on_tx_hook = nullptr;

  // verdicts
  std::array<int, 2> judged{};
  int                wrong = 0;
  std::string        first_wrong;
  std::array<int, SG_GATES> probe_count{};
  std::array<int, SG_GATES> arrived_count{};
  for (const Probe& probe : probes) {
    check(probe.entered, format("probe of gate %d at edge %d never entered", probe.task.gate, probe.edge));
    probe_count[probe.task.gate]++;
    arrived_count[probe.task.gate] += probe.arrived;
    bool opening  = probe.edge % 2 == 0;
    bool old_side = probe.offset < SG_CHANGE_FIRST;
    bool new_side = probe.offset >= SG_CHANGE_LAST;
    if (!old_side && !new_side) continue;
    judged[new_side]++;
    bool open = new_side ? opening : !opening;
    if (probe.arrived == open) continue;
    std::string text =
        format("gate %d edge %d (%s at %llu ns): gate read %lld cycles after the first sample at or after the "
               "edge, frame %s, expected %s (Interface Specification, Stream Gates)",
               probe.task.gate, probe.edge, opening ? "opens" : "closes",
               (unsigned long long)(base + uint64_t(probe.edge) * interval), (long long)probe.offset,
               probe.arrived ? "passed" : "dropped", open ? "passed" : "dropped");
    if (wrong++ < 8) std::printf("wrong: %s\n", text.c_str());
    if (first_wrong.empty()) first_wrong = text;
  }
  for (int g = 0; g < SG_GATES; g++) {
    int      filter    = SG_PROBE_HANDLE + g;
    uint32_t matching  = env.read_ok(RBT_PSFP_MATCHING(filter));
    uint32_t passing   = env.read_ok(RBT_PSFP_PASSING(filter));
    uint32_t gate_drop = env.read_ok(RBT_PSFP_GATE_DROP(filter));
    uint32_t sent      = static_cast<uint32_t>(probe_count[g]);
    uint32_t passed    = static_cast<uint32_t>(arrived_count[g]);
    check(matching == sent && passing == passed && gate_drop == sent - passed,
          format("probe filter %d MATCHING %u PASSING %u GATE_DROP %u, expected %u %u %u from the frames that left",
                 filter, matching, passing, gate_drop, sent, passed, sent - passed));
    if (run.plain) {
      const FilterModel& want = env.model.filters[SG_PLAIN_HANDLE + g];
      uint32_t plain_matching = env.read_ok(RBT_PSFP_MATCHING(SG_PLAIN_HANDLE + g));
      uint32_t plain_passing  = env.read_ok(RBT_PSFP_PASSING(SG_PLAIN_HANDLE + g));
      uint32_t plain_dropped  = env.read_ok(RBT_PSFP_GATE_DROP(SG_PLAIN_HANDLE + g));
      check(plain_matching == want.matching && plain_passing == want.passing && plain_dropped == want.gate_drop,
            format("filter %d MATCHING %u PASSING %u GATE_DROP %u, expected %u %u %u", SG_PLAIN_HANDLE + g,
                   plain_matching, plain_passing, plain_dropped, want.matching, want.passing, want.gate_drop));
    }
  }

  // figures
  env.figure("edges", edge - 1, "edges");
  env.figure("edge_interval", interval, "ns");
  env.figure("probes", static_cast<double>(probes.size()), "frames");
  env.figure("probes_placed_again", placed_again, "frames");
  env.figure("probes_judged_old_state", judged[0], "frames");
  env.figure("probes_judged_new_state", judged[1], "frames");
  for (const auto& [offset, count] : offsets)
    if (offset >= -6 && offset <= 6) env.figure(format("probe_read_at_e1_%+lld", (long long)offset), count, "frames");
  if (run.plain) env.figure("plain_frames", static_cast<double>(plain_frames), "frames");
  if (run.software) {
    env.figure("register_accesses_beside", static_cast<double>(agent.accesses), "accesses");
    env.figure("list_changes_beside", static_cast<double>(agent.changes), "changes");
    env.figure("gates_skipped_pending", static_cast<double>(agent.skipped), "gates");
  }
  env.figure("wrong_verdicts", wrong, "frames");
  env.figure("wall_time", wall_seconds(started), "s");

  check(pending.empty(), format("testbench: %zu probes still unplaced after %d edges", pending.size(), edge - 1));
  if (wrong)
    throw Failure(format("%d probes saw the wrong stream gate state, first: %s", wrong, first_wrong.c_str()));
}

}  // namespace

// ----------------------------------------------------------------------------
// psfp_gate_edges
// ----------------------------------------------------------------------------
// All 64 stream gates switch together every 1,650 ns, open with an IPV and
// closed. One probe frame meets every edge alone, in the last cycle before
// the change or the first after it, and both 10 Gb/s ports send
// model-checked frames in between.
void test_psfp_gate_edges(Env& env) {
  EdgeRun run;
  run.interval_ns = SG_PLAIN_NS;
  run.edge_limit  = 2 * SG_GATES;
  run.group       = 0;
  run.plain       = true;
  run_sgate_edges(env, run);
}

// ----------------------------------------------------------------------------
// sgate_edges_busy
// ----------------------------------------------------------------------------
// The gates switch together at the shortest entry interval, 500 ns, while
// software rewrites the stream gate lists and changes them onto their own
// schedule without a pause, so that a register access and a list change are
// in progress before every edge. Every gate is probed on both sides.
void test_sgate_edges_busy(Env& env) {
  EdgeRun run;
  run.edge_limit  = 3 * SG_GATES;
  run.group       = 1;
  run.both_sides  = true;
  run.software    = true;
  run_sgate_edges(env, run);
}

}  // namespace tb
