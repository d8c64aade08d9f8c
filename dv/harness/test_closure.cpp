// ============================================================================
// test_closure.cpp : gate edge, abort charge, list lead and read wait tests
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

#ifndef RBT_BUF_READ_WAIT_MAX
#define RBT_BUF_READ_WAIT_MAX (RBT_BUFFER_BASE + 0x020Cu)
#endif
#ifndef RBT_SCH_CHANGE_MIN_LO
#define RBT_SCH_CHANGE_MIN_LO(p) (RBT_SCH_PORT(p) + 0x038u)
#define RBT_SCH_CHANGE_MIN_HI(p) (RBT_SCH_PORT(p) + 0x03Cu)
#endif

namespace tb {

void test_psfp_gate_edges(Env& env);
void test_sgate_edges_busy(Env& env);
void test_sgate_edges_restart(Env& env);
void test_cut_through_abort(Env& env);
void test_gate_change_lead(Env& env);
void test_read_wait(Env& env);
void test_read_wait_fanout(Env& env);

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

// After a time step every running gate restarts, one after another. A gate
// found out of its restart by SG_STATUS while another gate is still in its
// own is probed, up to four status reads ahead of each edge.
constexpr uint32_t SG_STATUS_RESTARTING = 1u << 1;
constexpr int      SG_STATUS_READS      = 4;
constexpr int      SG_BESIDE_RESTARTS   = 8;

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
  bool     status  = false;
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
      if (current_.status && (env_.axil.read_data & 1u)) {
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
  int      step_edge   = 0;
  int64_t  step_ns     = 0;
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
    agent.ops.push_back({false, RBT_SG_STATUS(g), 0, g, true});
    agent.ops.push_back({true, RBT_SG_ADMIN(g, 0), open_entry(g, interval), g});
    agent.ops.push_back({true, RBT_SG_ADMIN(g, 1), closed_entry(interval), g});
    agent.ops.push_back({true, RBT_SG_CYCLE(g), static_cast<uint32_t>(cycle), g});
    agent.ops.push_back({true, RBT_SG_LEN(g), 2, g});
    agent.ops.push_back({true, RBT_SG_BASE_LO(g), static_cast<uint32_t>(again), g});
    agent.ops.push_back({true, RBT_SG_BASE_HI(g), static_cast<uint32_t>(again >> 32), g});
    agent.ops.push_back({false, RBT_SG_OPER(g, 0), 0, g});
    agent.ops.push_back({true, RBT_SG_CTRL(g), RBT_SG_CTRL_ENABLE | RBT_SG_CTRL_CHANGE, g});
  };

  // plain frames between the quiet windows
  PacedSender                   pacer(env);
  std::array<uint64_t, SG_GATES> plain_checked{};
  uint64_t                      plain_frames = 0;

  bool stepped         = false;
  int  beside_restarts = 0;
  int  edge            = 0;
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

    // The probe of this edge, if one is pending for its kind. After a time
    // step only a gate that has left its restart is probed, and SG_STATUS is
    // read ahead of the edge to find one.
    int  task_index = -1;
    int  reads      = 0;
    bool others     = false;
    for (size_t i = 0; i < pending.size() && task_index < 0; i++) {
      if (pending[i].opening != opening) continue;
      if (stepped) {
        if (reads++ == SG_STATUS_READS) break;
        if (env.read_ok(RBT_SG_STATUS(pending[i].gate)) & SG_STATUS_RESTARTING) {
          others = true;
          continue;
        }
      }
      task_index = static_cast<int>(i);
    }
    if (stepped && task_index >= 0) {
      int witness = (pending[static_cast<size_t>(task_index)].gate + SG_GATES / 2) % SG_GATES;
      if (!others) others = (env.read_ok(RBT_SG_STATUS(witness)) & SG_STATUS_RESTARTING) != 0;
      beside_restarts += others;
    }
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

    // time step, then on from the first edge far enough ahead
    if (run.step_ns && edge == run.step_edge) {
      env.time.step(run.step_ns);
      stepped     = true;
      uint64_t at = env.time.ns() + SG_QUIET_BEFORE_NS + SG_QUIET_AFTER_NS;
      int      resume = static_cast<int>((at - base) / interval) + 1;
      while (static_cast<int>(first_sample.size()) < resume) first_sample.push_back(0);
      edge = resume - 1;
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
  if (run.step_ns) env.figure("probes_beside_restarts", beside_restarts, "frames");
  env.figure("wrong_verdicts", wrong, "frames");
  env.figure("wall_time", wall_seconds(started), "s");

  if (wrong)
    throw Failure(format("%d probes saw the wrong stream gate state, first: %s", wrong, first_wrong.c_str()));
  check(pending.empty(), format("testbench: %zu probes still unplaced after %d edges", pending.size(), edge - 1));
  if (run.step_ns)
    check(beside_restarts >= SG_BESIDE_RESTARTS,
          format("testbench: %d probes of a restarted gate while another gate restarted, %d wanted", beside_restarts,
                 SG_BESIDE_RESTARTS));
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

// ----------------------------------------------------------------------------
// sgate_edges_restart
// ----------------------------------------------------------------------------
// The gates switch every 500 ns, and after 16 edges the time steps 10 us
// forward, so that every gate restarts. Probes then go to gates that
// SG_STATUS shows out of their restart while others are still in theirs.
void test_sgate_edges_restart(Env& env) {
  EdgeRun run;
  run.edge_limit  = 4 * SG_GATES;
  run.group       = 0;
  run.both_sides  = true;
  run.step_edge   = 16;
  run.step_ns     = 10000;
  run_sgate_edges(env, run);
}

// ----------------------------------------------------------------------------
// cut_through_abort
// ----------------------------------------------------------------------------
namespace {

constexpr int      ABORT_VID         = 10;
constexpr int      ABORT_PCP         = 5;
constexpr int      ABORT_METER       = 9;
constexpr size_t   ABORT_LENGTH      = 300;
constexpr uint32_t ABORT_MAX_SDU     = 100;
constexpr int      ABORT_ROUNDS      = 3;
constexpr uint64_t ABORT_ROUND_LIMIT = 40000;

// An aborted copy is charged as a stored frame of at most 8 bytes more than
// it sent. The transmit MAC paces on the cycle grid, one cycle either way.
constexpr size_t  ABORT_CHARGE_EXTRA = 8;
constexpr int64_t ABORT_ROUNDING     = 2;

enum class Ending { good, sdu, meter };

const char* ending_name(Ending ending) {
  switch (ending) {
    case Ending::good:  return "good";
    case Ending::sdu:   return "sdu";
    case Ending::meter: return "meter";
  }
  return "?";
}

// Port pairs: a 10 Gb/s and a 1 Gb/s egress, each fed from a port of its
// own speed, so that the first frame of every round is cut through.
struct AbortPair {
  int         ingress;
  int         egress;
  const char* name;
};
const AbortPair ABORT_PAIRS[] = {{0, 1, "10g"}, {2, 3, "1g"}};

int abort_handle(int pair, Ending ending) { return 700 + 4 * pair + static_cast<int>(ending); }

struct AbortRound {
  int      pair      = 0;
  Ending   ending    = Ending::good;
  uint32_t first_id  = 0;
  uint32_t next_id   = 0;
  uint64_t rx_first  = 0;
  uint64_t rx_last   = 0;
  uint64_t tx_first  = 0;
  uint64_t tx_last   = 0;
  size_t   tx_bytes  = 0;
  bool     tx_abort  = false;
  bool     first_out = false;
  uint64_t next_out  = 0;
  bool     next_seen = false;
};

int64_t wire_cycles(int port, size_t bytes) {
  uint64_t units = (std::max<size_t>(bytes, MIN_FRAME) + WIRE_OVERHEAD) * byte_units(port);
  return static_cast<int64_t>((units + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE);
}

}  // namespace

// A cut-through frame that fails its SDU or meter check at its end is
// followed on the same ingress port by a 64-byte frame to the same egress,
// which is stored. The stored frame must leave within the wire time of the
// aborted copy plus the gap seen after a good cut-through frame.
void test_cut_through_abort(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  env.write_ok(RBT_METER_CIR(ABORT_METER), 0);
  env.write_ok(RBT_METER_CBS(ABORT_METER), 0);
  env.write_ok(RBT_METER_EIR(ABORT_METER), 0);
  env.write_ok(RBT_METER_EBS(ABORT_METER), 0);
  for (int pair = 0; pair < 2; pair++) {
    const AbortPair& ports = ABORT_PAIRS[pair];
    env.write_ok(RBT_IN_PORT_CFG(ports.ingress), RBT_PORT_CFG(1, 0, 1u << ports.egress));
    for (Ending ending : {Ending::good, Ending::sdu, Ending::meter}) {
      int handle = abort_handle(pair, ending);
      stream_insert(env, stream_mac(handle), ABORT_VID, handle, static_cast<uint8_t>(1u << ports.egress));
      uint32_t cfg = RBT_FILTER_ENABLE;
      if (ending == Ending::meter) cfg |= RBT_FILTER_METER(ABORT_METER);
      env.write_ok(RBT_PSFP_FILTER_CFG(handle), cfg);
      if (ending == Ending::sdu) env.write_ok(RBT_PSFP_MAX_SDU(handle), ABORT_MAX_SDU);
    }
  }
  stream_flip(env);

  std::vector<AbortRound>    rounds;
  std::map<uint32_t, size_t> first_of;
  std::map<uint32_t, size_t> next_of;
  env.on_rx_hook = [&](int, const Frame& frame) {
    auto found = first_of.find(frame.id);
    if (found == first_of.end()) return;
    rounds[found->second].rx_first = frame.first_cycle;
    rounds[found->second].rx_last  = frame.last_cycle;
  };
  env.on_tx_hook = [&](const TxCollected& collected) {
    uint32_t id = 0;
    if (!find_id(collected.frame.bytes, id)) return;
    auto first = first_of.find(id);
    if (first != first_of.end()) {
      AbortRound& round = rounds[first->second];
      round.tx_first    = collected.frame.first_cycle;
      round.tx_last     = collected.frame.last_cycle;
      round.tx_bytes    = collected.frame.bytes.size();
      round.tx_abort    = collected.frame.fcs_error;
      round.first_out   = true;
    }
    auto next = next_of.find(id);
    if (next != next_of.end()) {
      rounds[next->second].next_out  = collected.frame.first_cycle;
      rounds[next->second].next_seen = true;
    }
  };

  for (int repeat = 0; repeat < ABORT_ROUNDS; repeat++) {
    for (int pair = 0; pair < 2; pair++) {
      for (Ending ending : {Ending::good, Ending::sdu, Ending::meter}) {
        const AbortPair& ports = ABORT_PAIRS[pair];
        AbortRound       round;
        round.pair   = pair;
        round.ending = ending;

        FrameSpec first;
        first.da     = stream_mac(abort_handle(pair, ending));
        first.sa     = 0x020000000000ull | (uint64_t(ports.ingress) << 16) | 0x77;
        first.vid    = ABORT_VID;
        first.pcp    = ABORT_PCP;
        first.length = ABORT_LENGTH + 32 * static_cast<size_t>(repeat);
        FrameSpec next;
        next.da      = 0x020000000000ull | (uint64_t(ports.egress) << 16) | 0x88;
        next.sa      = first.sa;
        next.length  = 64;

        size_t index       = rounds.size();
        rounds.push_back(round);
        first_of[env.send(ports.ingress, first)] = index;
        next_of[env.send(ports.ingress, next)]   = index;
        uint64_t start = env.cycle;
        while (!rounds[index].next_seen) {
          check(env.cycle - start < ABORT_ROUND_LIMIT,
                format("round %zu (%s egress, %s end): frames still not sent after %llu cycles", index, ports.name,
                       ending_name(ending), (unsigned long long)ABORT_ROUND_LIMIT));
          env.tick();
        }
        env.run(1000);
      }
    }
  }
  env.finish();
  env.on_rx_hook = nullptr;
  env.on_tx_hook = nullptr;

  // The gap after a good cut-through frame is the usual one.
  std::array<int64_t, 2> usual{};
  for (const AbortRound& round : rounds) {
    if (round.ending != Ending::good) continue;
    int     egress = ABORT_PAIRS[round.pair].egress;
    check(round.first_out && round.tx_first < round.rx_last,
          format("good frame to port %d was not cut through (first beat out at %llu, last beat in at %llu)", egress,
                 (unsigned long long)round.tx_first, (unsigned long long)round.rx_last));
    int64_t extra = static_cast<int64_t>(round.next_out - round.tx_first) - wire_cycles(egress, round.tx_bytes);
    usual[round.pair] = std::max(usual[round.pair], extra);
  }

  int         late = 0;
  std::string first_late;
  std::array<int64_t, 2> worst{};
  std::array<int, 2>     aborted{};
  for (const AbortRound& round : rounds) {
    if (round.ending == Ending::good) continue;
    int egress = ABORT_PAIRS[round.pair].egress;
    check(round.first_out && round.tx_abort,
          format("%s frame to port %d was not cut through and aborted", ending_name(round.ending), egress));
    aborted[round.pair]++;
    size_t  charged = round.tx_bytes + ABORT_CHARGE_EXTRA;
    int64_t extra   = static_cast<int64_t>(round.next_out - round.tx_first) - wire_cycles(egress, charged);
    worst[round.pair] = std::max(worst[round.pair], extra);
    if (extra <= usual[round.pair] + ABORT_ROUNDING) continue;
    std::string text = format("port %d: after a copy of %zu bytes aborted at its %s check, the next frame left "
                              "%lld cycles after the first beat, %lld cycles past the wire time of what was sent, "
                              "against %lld after a good cut-through frame (Interface Specification, Cut-Through)",
                              egress, round.tx_bytes, ending_name(round.ending),
                              (long long)(round.next_out - round.tx_first), (long long)extra,
                              (long long)usual[round.pair]);
    if (late++ < 6) std::printf("late: %s\n", text.c_str());
    if (first_late.empty()) first_late = text;
  }

  for (int pair = 0; pair < 2; pair++) {
    const char* name = ABORT_PAIRS[pair].name;
    env.figure(format("%s_aborted_copies", name), aborted[pair], "copies");
    env.figure(format("%s_gap_after_good", name), static_cast<double>(usual[pair]), "cycles past wire time");
    env.figure(format("%s_gap_after_abort_max", name), static_cast<double>(worst[pair]), "cycles past wire time");
  }
  env.figure("wall_time", wall_seconds(started), "s");
  if (late) throw Failure(format("%d frames left late after an aborted cut-through copy, first: %s", late,
                                 first_late.c_str()));
}

// ----------------------------------------------------------------------------
// gate_change_lead
// ----------------------------------------------------------------------------
namespace {

constexpr int      LEAD_PORT       = 2;
constexpr uint32_t LEAD_CYCLE_NS   = 10000;
constexpr uint32_t LEAD_EXT_NS     = 2000;
constexpr uint64_t LEAD_OFFSET_NS  = 1000;
constexpr uint64_t LEAD_EARLIEST   = 256;
constexpr uint64_t LEAD_SETUP_NS   = 12000;
constexpr int      LEAD_ATTEMPTS   = 16;
constexpr uint64_t LEAD_POLL_LIMIT = 20000;

// Entry 0 shows the state of the last entry for its first 600 ns, so that
// the extension and a cycle started at E look the same until the outcome of
// the change has been read back.
const ScheduleEntry LEAD_ENTRIES[] = {{0x0F, 0, 600}, {0xFF, 0, 5400}, {0x0F, 0, 4000}};
constexpr uint64_t  LEAD_ALIKE_NS   = 600;

void program_lead_list(Env& env, uint64_t base) {
  env.write_ok(RBT_SCH_ADMIN_BASE_LO(LEAD_PORT), static_cast<uint32_t>(base));
  env.write_ok(RBT_SCH_ADMIN_BASE_HI(LEAD_PORT), static_cast<uint32_t>(base >> 32));
  env.write_ok(RBT_SCH_ADMIN_CYCLE(LEAD_PORT), LEAD_CYCLE_NS);
  env.write_ok(RBT_SCH_ADMIN_CYCLE_EXT(LEAD_PORT), LEAD_EXT_NS);
  env.write_ok(RBT_SCH_ADMIN_LEN(LEAD_PORT), static_cast<uint32_t>(std::size(LEAD_ENTRIES)));
  for (size_t i = 0; i < std::size(LEAD_ENTRIES); i++) {
    env.write_ok(RBT_SCH_ADMIN_ENTRY(LEAD_PORT, i), RBT_SCH_ENTRY_CTRL(LEAD_ENTRIES[i].gates, LEAD_ENTRIES[i].op));
    env.write_ok(RBT_SCH_ADMIN_ENTRY(LEAD_PORT, i) + 4, LEAD_ENTRIES[i].interval);
  }
}

// Every list change leaves a result that admission approved.
void pop_list_result(Env& env) {
  uint64_t start  = env.cycle;
  uint32_t result = 0;
  do {
    check(env.cycle - start < LEAD_POLL_LIMIT, "no admission result for the list change");
    result = env.read_ok(RBT_AD_RES_STATUS);
  } while (!RBT_AD_RES_VALID(result));
  check(RBT_AD_RES_KIND(result) == 2 && RBT_AD_RES_ACCEPTED(result) && RBT_AD_RES_ID(result) == uint32_t(LEAD_PORT),
        format("RES_STATUS 0x%08x after a list change, expected an accepted list change of port %d", result,
               LEAD_PORT));
  env.write_ok(RBT_AD_RES_POP, 1);
}

}  // namespace

// The oper list has OPER_CYCLE_EXT 2,000 ns, and each change falls 1,000 ns
// after a cycle start E, so the cycle before E must be extended. CONFIG_CHANGE
// is written so that T + 256 ns lands at E or one cycle past it, from the
// delay to approval seen in the attempts before. The outcome of every
// attempt is judged from CHANGE_MIN: extended when E is at or after
// T + 256 ns, refused otherwise, and the gates are checked every cycle.
void test_gate_change_lead(Env& env) {
  auto started = std::chrono::steady_clock::now();
  env.reset();

  // first list
  program_lead_list(env, env.time.ns() + 20000);
  env.write_ok(RBT_SCH_PORT_CTRL(LEAD_PORT), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));
  env.run_until([&] { return (env.read_ok(RBT_SCH_LIST_STATUS(LEAD_PORT)) & RBT_SCH_STATUS_CHANGE_VALID) != 0; },
                LEAD_POLL_LIMIT, "the change time of the first list");
  uint64_t first = env.read64(RBT_SCH_CHANGE_LO(LEAD_PORT));
  env.model.sched.confirm_change(LEAD_PORT, first);
  pop_list_result(env);
  env.run_until([&] { return env.time.ns() > first + 100; }, 100000, "the first list");

  int64_t     delay      = 60;
  bool        limit_seen = false;
  bool        inside_seen = false;
  int         attempts   = 0;
  int         extended   = 0;
  int         refused    = 0;
  std::string outcomes;
  for (; attempts < LEAD_ATTEMPTS && !(limit_seen && inside_seen); attempts++) {
    // E is a cycle start of the running list, far enough ahead to write the
    // admin list first.
    const ScheduleList& oper  = env.model.sched.oper(LEAD_PORT);
    uint64_t            ahead = env.time.ns() + LEAD_SETUP_NS;
    uint64_t            e     = oper.base + ((ahead - oper.base) / oper.cycle + 1) * oper.cycle;
    uint64_t            c     = e + LEAD_OFFSET_NS;
    program_lead_list(env, c);
    env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_SWAP);

    // aim T + 256 ns at 1 ns before E (the limit) or 2 ns past it (inside)
    int64_t  aim   = limit_seen ? 2 : inside_seen ? -1 : (attempts % 2 ? 2 : -1);
    uint64_t write = e - LEAD_EARLIEST + static_cast<uint64_t>(aim) - static_cast<uint64_t>(delay);
    check(env.time.ns() + 200 < write, "testbench: the admin list was written too late for its change");
    while (env.time.ns() < write) env.tick();
    uint64_t written = env.time.ns();
    env.write_ok(RBT_SCH_PORT_CTRL(LEAD_PORT), RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE | RBT_SCH_ADMIN_GATES(0xFF));

    // outcome, read before the extension and a new cycle can differ
    uint32_t status = 0;
    uint64_t start  = env.cycle;
    do {
      check(env.cycle - start < LEAD_POLL_LIMIT, "the change time was never computed");
      status = env.read_ok(RBT_SCH_LIST_STATUS(LEAD_PORT));
    } while (!(status & RBT_SCH_STATUS_CHANGE_VALID) && (status & RBT_SCH_STATUS_PENDING));
    uint64_t earliest = env.read64(RBT_SCH_CHANGE_MIN_LO(LEAD_PORT));
    check(earliest >= written + LEAD_EARLIEST && earliest <= env.time.ns() + LEAD_EARLIEST,
          format("CHANGE_MIN reads %llu ns, outside T + 256 ns for a T between the write at %llu ns and the read "
                 "at %llu ns (List Change)",
                 (unsigned long long)earliest, (unsigned long long)written, (unsigned long long)env.time.ns()));
    while (env.time.ns() < earliest + 20) status = env.read_ok(RBT_SCH_LIST_STATUS(LEAD_PORT));
    check(env.time.ns() < e + LEAD_ALIKE_NS,
          "testbench: the outcome of the change was read after the extension and a new cycle differ");
    delay        = static_cast<int64_t>(earliest - LEAD_EARLIEST - written);
    int64_t lead = static_cast<int64_t>(e) - static_cast<int64_t>(earliest);
    bool    extend = lead >= 0;

    if (extend) {
      check(!(status & RBT_SCH_STATUS_REFUSED) && (status & RBT_SCH_STATUS_PENDING) &&
                (status & RBT_SCH_STATUS_CHANGE_VALID),
            format("LIST_STATUS 0x%08x with E %lld ns after T + 256 ns, expected the change pending and the cycle "
                   "before it extended (List Change)",
                   status, (long long)lead));
      uint64_t change = env.read64(RBT_SCH_CHANGE_LO(LEAD_PORT));
      check(change == c, format("CHANGE reads %llu ns, expected the admin base %llu ns", (unsigned long long)change,
                                (unsigned long long)c));
      env.model.sched.confirm_change(LEAD_PORT, c);
      pop_list_result(env);
      env.run_until([&] { return env.time.ns() > c + 100; }, 100000, "the change time");
      status = env.read_ok(RBT_SCH_LIST_STATUS(LEAD_PORT));
      check(!(status & RBT_SCH_STATUS_PENDING) && (status & RBT_SCH_STATUS_RUNNING),
            format("LIST_STATUS 0x%08x after the change time", status));
      extended++;
    } else {
      check((status & RBT_SCH_STATUS_REFUSED) && !(status & RBT_SCH_STATUS_PENDING) &&
                !(status & RBT_SCH_STATUS_CHANGE_VALID),
            format("LIST_STATUS 0x%08x with E %lld ns before T + 256 ns, expected the change refused (List Change)",
                   status, (long long)-lead));
      env.model.sched.refuse_change(LEAD_PORT);
      pop_list_result(env);
      env.run_until([&] { return env.time.ns() > e + LEAD_CYCLE_NS / 2; }, 100000, "the cycle after E");
      refused++;
    }
    uint32_t irq = env.read_ok(RBT_IRQ_STATUS);
    check(irq & RBT_IRQ_SWAP, format("IRQ_STATUS 0x%02x without SWAP after the change %s", irq,
                                     extend ? "happened" : "was refused"));
    uint32_t ext = env.read_ok(RBT_SCH_OPER_CYCLE_EXT(LEAD_PORT));
    check(ext == LEAD_EXT_NS, format("OPER_CYCLE_EXT reads %u, expected %u", ext, LEAD_EXT_NS));

    if (lead >= 0 && lead <= 2) limit_seen = true;
    if (lead < 0 && lead >= -3) inside_seen = true;
    outcomes += format(" %+lld%s", (long long)lead, extend ? "x" : "r");
  }
  env.finish();

  std::printf("E - (T + 256 ns) of each attempt, x extended, r refused:%s\n", outcomes.c_str());
  env.figure("attempts", attempts, "changes");
  env.figure("extended", extended, "changes");
  env.figure("refused", refused, "changes");
  env.figure("approval_delay", static_cast<double>(delay), "ns from the write");
  env.figure("gate_cycles_checked", static_cast<double>(env.gate_checker.checked_cycles), "cycles");
  env.figure("wall_time", wall_seconds(started), "s");
  check(limit_seen, "testbench: no change landed with E within one cycle at or after T + 256 ns");
  check(inside_seen, "testbench: no change landed with E within one cycle before T + 256 ns");
}

// ----------------------------------------------------------------------------
// read_wait
// ----------------------------------------------------------------------------
namespace {

// Largest wait of a reader at the read slot (Microarchitecture, Read Slot
// Wait), and the READ_WAIT_MAX field
constexpr uint32_t READ_WAIT_BOUND = 341;
constexpr uint32_t READ_WAIT_MASK  = 0x3FF;

constexpr std::array<uint8_t, NUM_PORTS> READ_WAIT_MASKS = {0x02, 0x01, 0x08, 0x04, 0x20, 0x10, 0x80, 0x40};
constexpr uint64_t READ_WAIT_TRAFFIC_NS = 80000;
constexpr uint64_t READ_WAIT_QUIET      = 100;
constexpr uint64_t READ_WAIT_SAMPLE     = 8000;

// Fan-out: 10 Gb/s port 0 to every 1 Gb/s port, 10 Gb/s port 1 to port 0,
// and every 1 Gb/s port to port 1
constexpr std::array<uint8_t, NUM_PORTS> FANOUT_MASKS = {0xFC, 0x01, 0x02, 0x02, 0x02, 0x02, 0x02, 0x02};
constexpr uint64_t FANOUT_TRAFFIC_NS = 120000;

// Runs traffic in the pattern of one of the two tests and reads
// READ_WAIT_MAX beside the bound. The transmit MACs fail the test on a tvalid
// gap inside a frame.
void run_read_wait(Env& env, bool fanout) {
  auto started = std::chrono::steady_clock::now();
  env.reset();
  const std::array<uint8_t, NUM_PORTS>& masks = fanout ? FANOUT_MASKS : READ_WAIT_MASKS;
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, masks[p]));
  if (!fanout)
    for (int p = 0; p < 2; p++) env.rx[p].frame_gap_percent = 25;

  struct Sent {
    uint32_t id    = 0;
    int      port  = 0;
    uint64_t first = 0;
  };
  std::map<uint32_t, uint64_t>    rx_last;
  std::vector<Sent>               tx_first;
  std::array<uint64_t, NUM_PORTS> long_frames{};
  std::array<uint64_t, NUM_PORTS> tx_end{};
  env.on_rx_hook = [&](int, const Frame& frame) { rx_last[frame.id] = frame.last_cycle; };
  env.on_tx_hook = [&](const TxCollected& collected) {
    tx_end[collected.port] = collected.frame.last_cycle;
    uint32_t id = 0;
    if (!find_id(collected.frame.bytes, id)) return;
    tx_first.push_back(Sent{id, collected.port, collected.frame.first_cycle});
    if (collected.frame.bytes.size() > 1000) long_frames[collected.port]++;
  };
  auto quiet = [&](uint8_t ports) {
    for (int q = 0; q < NUM_PORTS; q++)
      if (((ports >> q) & 1) && !(env.tx[q].idle() && env.cycle > tx_end[q] + READ_WAIT_QUIET)) return false;
    return true;
  };

  env.write_ok(RBT_BUF_READ_WAIT_MAX, 0);
  uint32_t cleared = env.read_ok(RBT_BUF_READ_WAIT_MAX) & READ_WAIT_MASK;
  check(cleared == 0, format("READ_WAIT_MAX reads %u on the idle bridge after a write", cleared));

  // Traffic comes in runs of one length, so that both lengths meet on every
  // egress. A port that should cut through waits for its egress ports to
  // fall quiet before the first long frame of some runs.
  std::array<int, NUM_PORTS>  run_left{};
  std::array<bool, NUM_PORTS> run_long{};
  std::array<bool, NUM_PORTS> run_idle{};
  uint32_t seen_max = 0;
  uint64_t stop     = env.time.ns() + (fanout ? FANOUT_TRAFFIC_NS : READ_WAIT_TRAFFIC_NS);
  int      index    = 0;
  while (env.time.ns() < stop) {
    for (int p = 0; p < NUM_PORTS; p++) {
      if (env.rx[p].queued() > 1) continue;
      bool spreading = fanout && p == 0;
      if (run_left[p] == 0) {
        run_long[p] = spreading || env.rng() % 2;
        run_left[p] = spreading ? 1 : 1 + static_cast<int>(env.rng() % (run_long[p] ? 3 : 12));
        run_idle[p] = spreading || (!fanout && fast_port(p) && run_long[p] && env.rng() % 2);
      }
      if (run_idle[p]) {
        if (!env.rx[p].idle() || !quiet(masks[p])) continue;
        run_idle[p] = false;
      }
      run_left[p]--;
      FrameSpec spec;
      spec.da     = 0x020000000000ull | (uint64_t(p ^ 1) << 16) | static_cast<uint64_t>(0x100 + index % 13);
      spec.sa     = 0x020000000000ull | (uint64_t(p) << 16) | static_cast<uint64_t>(1 + index % 5);
      spec.vid    = 100;
      spec.pcp    = static_cast<int>(env.rng() % 3);
      spec.length = run_long[p] ? 1522 : 64;
      env.send(p, spec);
      index++;
    }
    env.tick();
    if (env.cycle % READ_WAIT_SAMPLE == 0)
      seen_max = std::max(seen_max, env.read_ok(RBT_BUF_READ_WAIT_MAX) & READ_WAIT_MASK);
  }
  env.finish();
  seen_max = std::max(seen_max, env.read_ok(RBT_BUF_READ_WAIT_MAX) & READ_WAIT_MASK);
  env.on_rx_hook = nullptr;
  env.on_tx_hook = nullptr;

  // A copy whose first beat left before the last beat of its frame came in
  // was cut through.
  std::array<uint64_t, NUM_PORTS> cut{};
  std::array<uint64_t, NUM_PORTS> copies{};
  for (const Sent& sent : tx_first) {
    auto found = rx_last.find(sent.id);
    check(found != rx_last.end(), format("frame id %u left port %d but never came in", sent.id, sent.port));
    copies[sent.port]++;
    cut[sent.port] += sent.first < found->second;
  }
  for (int p = 0; p < NUM_PORTS; p++) {
    env.figure(format("port%d_copies", p), static_cast<double>(copies[p]), "copies");
    env.figure(format("port%d_long_copies", p), static_cast<double>(long_frames[p]), "copies");
    env.figure(format("port%d_cut_through_copies", p), static_cast<double>(cut[p]), "copies");
  }
  env.figure("read_wait_max", seen_max, "cycles");
  env.figure("read_wait_bound", READ_WAIT_BOUND, "cycles");
  env.figure("wall_time", wall_seconds(started), "s");
  for (int p = fanout ? 2 : 0; p < (fanout ? NUM_PORTS : 2); p++)
    check(cut[p] > 0, format("testbench: no copy was cut through to port %d", p));
  check(seen_max <= READ_WAIT_BOUND,
        format("READ_WAIT_MAX reads %u cycles, above the bound of %u cycles", seen_max, READ_WAIT_BOUND));
}

}  // namespace

// Every port sends to its partner at up to line rate, so that short and long
// frames leave side by side on every egress and their line reads meet at the
// read slot, and both 10 Gb/s ports cut some frames through.
void test_read_wait(Env& env) { run_read_wait(env, false); }

// Port 0 cuts long frames through to all six 1 Gb/s ports whenever they fall
// quiet, while port 1 sends stored frames at line rate to port 0 and the
// 1 Gb/s ports send to port 1.
void test_read_wait_fanout(Env& env) { run_read_wait(env, true); }

}  // namespace tb
