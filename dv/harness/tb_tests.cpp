// ============================================================================
// tb_tests.cpp : top-level tests
// ============================================================================
#include "tb_tests.h"

#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <map>
#include <set>

#include "rbt_regs.h"

namespace tb {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
static uint64_t port_mac(int port, int index) { return 0x020000000000ull | (uint64_t(port) << 16) | index; }

static void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

static void report_latency(Env& env) {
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

static void start(Env& env) {
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
  if (env.options.store_only) env.write_ok(RBT_BUF_CTRL, 0);
}

// Transmit MACs faster than their port shorten the forwarding tests. The
// interface does not bound the rate of tready, so this is an option.
static void unpace(Env& env) {
  if (!env.options.tx_unpaced) return;
  for (auto& mac : env.tx) mac.paced = false;
}

static void set_default_masks(Env& env, const std::array<uint8_t, NUM_PORTS>& masks) {
  for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_IN_PORT_CFG(p), RBT_PORT_CFG(1, 0, masks[p]));
}

static const std::array<uint8_t, NUM_PORTS> PAIRED_MASKS = {0x02, 0x01, 0x08, 0x04, 0x20, 0x10, 0x80, 0x40};

static size_t random_length(std::mt19937_64& rng, size_t low, size_t high) {
  switch (rng() % 4) {
    case 0:  return low;
    case 1:  return high;
    default: return low + rng() % (high - low + 1);
  }
}

// Best-effort frame of random length, tagged with VID 100 half of the time
static FrameSpec random_spec(std::mt19937_64& rng, int port, int index) {
  FrameSpec spec;
  spec.da = port_mac(7 - port, 0x100 + index % 13);
  spec.sa = port_mac(port, 1 + index % 5);
  if (rng() % 2) {
    spec.vid    = 100;
    spec.pcp    = static_cast<int>(rng() % 3);
    spec.length = random_length(rng, 64, 1522);
  } else {
    spec.length = random_length(rng, 64, 1518);
  }
  return spec;
}

static std::vector<Bytes> load_pcap(Env& env, const char* name) {
  std::vector<Bytes> frames;
  std::string        error;
  if (!read_pcap(env.options.cases_dir + "/" + name, frames, error)) throw Failure("stimulus: " + error);
  if (frames.empty()) throw Failure(format("stimulus: %s holds no frame", name));
  return frames;
}

// ----------------------------------------------------------------------------
// Stream table access
// ----------------------------------------------------------------------------
static uint32_t table_command(Env& env, const StreamKey& key, uint32_t command, uint32_t entry = 0) {
  env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(key.mac));
  env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(key.mac >> 32, key.vid, key.kind));
  if (command == RBT_ST_CMD_INSERT) env.write_ok(RBT_ST_ENTRY, entry);
  env.write_ok(RBT_ST_CMD, command);
  uint32_t result = RBT_ST_RESULT(env.read_ok(RBT_ST_CMD_STATUS));
  check(result == env.model.last_result,
        format("stream table command %u on key %012llx vid %u kind %d gave result %u, expected %u", command,
               (unsigned long long)key.mac, key.vid, key.kind, result, env.model.last_result));
  return result;
}

static void table_insert(Env& env, const StreamKey& key, int handle, uint8_t mask) {
  table_command(env, key, RBT_ST_CMD_INSERT, RBT_ST_ENTRY_VAL(handle, mask));
}

static void table_flip(Env& env) {
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  uint64_t start = env.cycle;
  while (env.read_ok(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY)
    check(env.cycle - start < 100000, "stream table copy after FLIP never finished");
  env.figure("table_copy_cycles", static_cast<double>(env.cycle - start), "cycles");
}

static void wait_delivered(Env& env, uint64_t limit) {
  env.run_until([&] { return env.traffic_idle() && env.scoreboard.pending_required() == 0; }, limit,
                "expected frames to leave");
}

// ----------------------------------------------------------------------------
// smoke
// ----------------------------------------------------------------------------
static void test_smoke(Env& env) {
  start(env);
  uint32_t id = env.read_ok(RBT_ID);
  check(id == RBT_ID_VALUE, format("ID reads 0x%08x, expected 0x%08x", id, RBT_ID_VALUE));
  uint32_t build = env.read_ok(RBT_BUILD) & 3u;
  uint32_t want  = (env.frer_en ? RBT_BUILD_FRER : 0) | (env.preempt_en ? RBT_BUILD_PREEMPT : 0);
  check(build == want, format("BUILD reads %u, expected %u for this build", build, want));

  env.write_ok(RBT_IN_PORT_CFG(0), RBT_PORT_CFG(1, 0, 0x02));
  FrameSpec spec;
  spec.da     = port_mac(1, 1);
  spec.sa     = port_mac(0, 1);
  spec.length = env.options.length ? env.options.length : 128;
  env.send(0, spec);
  env.finish();
  check(env.scoreboard.delivered == 1,
        format("%llu frames delivered, expected 1", (unsigned long long)env.scoreboard.delivered));
  report_latency(env);
}

// ----------------------------------------------------------------------------
// flood_multicast
// ----------------------------------------------------------------------------
static void test_flood_multicast(Env& env) {
  start(env);
  unpace(env);
  std::vector<Bytes> frames = load_pcap(env, "frames.pcap");

  // default masks flood every frame to the other seven ports
  for (int round = 0; round < 4; round++) {
    for (int p = 0; p < NUM_PORTS; p++) {
      Frame frame;
      frame.bytes = frames[env.rng() % frames.size()];
      put_mac(frame.bytes, 0, port_mac(9, 0x200 + round));
      put_mac(frame.bytes, 6, port_mac(p, 0x10));
      env.send(p, frame);
    }
  }
  wait_delivered(env, 600000);

  // multicast entries and narrowed default masks
  const uint64_t group_a = 0x01005E000001ull;
  const uint64_t group_b = 0x01005E000002ull;
  const uint64_t group_c = 0x01005E000003ull;
  table_insert(env, StreamKey{group_a, 1, RBT_ST_KIND_DA}, 10, 0xA6);
  table_insert(env, StreamKey{group_b, 100, RBT_ST_KIND_DA}, 11, 0xFF);
  table_insert(env, StreamKey{group_c, 1, RBT_ST_KIND_DA}, 12, 0x10);
  table_flip(env);
  env.write_ok(RBT_IN_PORT_CFG(3), RBT_PORT_CFG(1, 0, 0x0F));
  env.write_ok(RBT_IN_PORT_CFG(6), RBT_PORT_CFG(1, 0, 0x00));

  for (int round = 0; round < 4; round++) {
    for (int p = 0; p < NUM_PORTS; p++) {
      FrameSpec spec;
      spec.sa     = port_mac(p, 0x20 + round);
      spec.length = random_length(env.rng, 64, 600);
      switch ((round + p) % 5) {
        case 0: spec.da = group_a; break;
        case 1: spec.da = group_b; spec.vid = 100; spec.pcp = 5; break;
        case 2: spec.da = group_c; break;
        case 3: spec.da = group_b; break;
        case 4: spec.da = 0x01005E0000FFull; break;
      }
      env.send(p, spec);
    }
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// streams
// ----------------------------------------------------------------------------
static void test_streams(Env& env) {
  start(env);
  unpace(env);
  set_default_masks(env, {0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x80, 0x40});

  const uint64_t talker   = port_mac(2, 0x55);
  const uint64_t listener = port_mac(4, 0x66);
  auto burst = [&](int port, uint64_t da, uint64_t sa, int vid) {
    for (int i = 0; i < 3; i++) {
      FrameSpec spec;
      spec.da     = da;
      spec.sa     = sa;
      spec.vid    = vid;
      spec.pcp    = 3;
      spec.length = random_length(env.rng, 64, 300);
      env.send(port, spec);
    }
  };
  auto all_cases = [&] {
    burst(0, listener, talker, 10);
    burst(0, port_mac(5, 1), talker, 10);
    burst(1, listener, port_mac(5, 2), 10);
    burst(0, listener, talker, 11);
    burst(2, listener, talker, 0);
    burst(3, listener, talker, -1);
    burst(5, port_mac(6, 9), talker, 10);
    wait_delivered(env, 300000);
  };

  // shadow writes alone change nothing
  table_insert(env, StreamKey{listener, 10, RBT_ST_KIND_DA}, 5, 0x04);
  table_insert(env, StreamKey{talker, 10, RBT_ST_KIND_SA}, 6, 0x08);
  table_insert(env, StreamKey{listener, 1, RBT_ST_KIND_DA}, 7, 0x30);
  table_insert(env, StreamKey{port_mac(6, 9), 10, RBT_ST_KIND_DA}, 8, 0x20);
  uint32_t count = env.read_ok(RBT_ST_COUNT);
  check(count == (4u << 16), format("COUNT reads 0x%08x before the flip, expected 0x00040000", count));
  all_cases();

  // after the flip: null stream wins, source keys, default VID keys, ingress removal
  table_flip(env);
  count = env.read_ok(RBT_ST_COUNT);
  check(count == ((4u << 16) | 4u), format("COUNT reads 0x%08x after the flip, expected 0x00040004", count));
  table_command(env, StreamKey{listener, 10, RBT_ST_KIND_DA}, RBT_ST_CMD_READ_ACTIVE);
  uint32_t entry = env.read_ok(RBT_ST_ENTRY);
  check(entry == env.model.entry, format("ENTRY reads 0x%08x, expected 0x%08x", entry, env.model.entry));
  table_command(env, StreamKey{listener, 12, RBT_ST_KIND_DA}, RBT_ST_CMD_READ_ACTIVE);
  all_cases();

  // replace, delete and flip back
  table_insert(env, StreamKey{listener, 10, RBT_ST_KIND_DA}, 5, 0x0C);
  table_command(env, StreamKey{talker, 10, RBT_ST_KIND_SA}, RBT_ST_CMD_DELETE);
  table_command(env, StreamKey{talker, 10, RBT_ST_KIND_SA}, RBT_ST_CMD_READ_SHADOW);
  table_command(env, StreamKey{talker, 10, RBT_ST_KIND_SA}, RBT_ST_CMD_READ_ACTIVE);
  table_flip(env);
  all_cases();

  // random streams on fixed seeds
  std::vector<StreamKey> keys;
  for (int i = 0; i < 48; i++) {
    StreamKey key{port_mac(i % 8, 0x1000 + i), static_cast<uint16_t>(1 + env.rng() % 4000),
                  static_cast<int>(env.rng() % 2)};
    keys.push_back(key);
    table_insert(env, key, 100 + i, static_cast<uint8_t>(env.rng()));
  }
  table_flip(env);
  for (int i = 0; i < 96; i++) {
    const StreamKey& key  = keys[env.rng() % keys.size()];
    int              port = static_cast<int>(env.rng() % NUM_PORTS);
    FrameSpec        spec;
    spec.vid    = key.vid;
    spec.pcp    = static_cast<int>(env.rng() % 8);
    spec.length = random_length(env.rng, 64, 200);
    spec.da     = key.kind == RBT_ST_KIND_DA ? key.mac : port_mac(9, i);
    spec.sa     = key.kind == RBT_ST_KIND_SA ? key.mac : port_mac(port, i);
    env.send(port, spec);
    if (i % 16 == 15) wait_delivered(env, 300000);
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// table_1024
// ----------------------------------------------------------------------------
static void test_table_1024(Env& env) {
  start(env);
  unpace(env);
  std::vector<StreamKey> keys;
  std::set<StreamKey>    seen;
  while (keys.size() < 1025) {
    StreamKey key{env.rng() & 0xFEFFFFFFFFFFull, static_cast<uint16_t>(env.rng() % 4096),
                  static_cast<int>(env.rng() % 2)};
    if (seen.insert(key).second) keys.push_back(key);
  }

  uint64_t begin = env.cycle;
  for (size_t i = 0; i < 1024; i++) {
    uint32_t result = table_command(env, keys[i], RBT_ST_CMD_INSERT,
                                    RBT_ST_ENTRY_VAL(i, static_cast<uint8_t>(i * 37)));
    check(result == RBT_ST_OK, format("insert %zu answered result %u", i + 1, result));
  }
  env.figure("insert_cycles_per_key", (env.cycle - begin) / 1024.0, "cycles");
  uint32_t result = table_command(env, keys[1024], RBT_ST_CMD_INSERT, RBT_ST_ENTRY_VAL(1, 1));
  check(result == RBT_ST_FULL, format("insert 1,025 answered result %u, expected FULL", result));

  table_flip(env);
  uint32_t count = env.read_ok(RBT_ST_COUNT);
  check(count == ((1024u << 16) | 1024u), format("COUNT reads 0x%08x, expected 1,024 in both banks", count));

  size_t missing = 0;
  for (size_t i = 0; i < 1024; i++) {
    uint32_t found = table_command(env, keys[i], RBT_ST_CMD_READ_ACTIVE);
    if (found != RBT_ST_OK) {
      missing++;
      continue;
    }
    uint32_t entry = env.read_ok(RBT_ST_ENTRY);
    check(entry == RBT_ST_ENTRY_VAL(i, static_cast<uint8_t>(i * 37)),
          format("key %zu reads ENTRY 0x%08x", i, entry));
  }
  check(missing == 0, format("%zu of 1,024 keys not found in the active bank", missing));
  check(table_command(env, keys[1024], RBT_ST_CMD_READ_ACTIVE) == RBT_ST_NOT_FOUND,
        "refused key 1,025 found in the active bank");

  // a sample of the keys forwards frames
  for (int i = 0; i < 32; i++) {
    size_t    index = env.rng() % 1024;
    int       port  = static_cast<int>(env.rng() % NUM_PORTS);
    FrameSpec spec;
    spec.vid    = keys[index].vid == 0 ? -1 : keys[index].vid;
    spec.da     = keys[index].kind == RBT_ST_KIND_DA ? keys[index].mac : port_mac(9, i);
    spec.sa     = keys[index].kind == RBT_ST_KIND_SA ? keys[index].mac : port_mac(port, i);
    spec.length = 80;
    env.send(port, spec);
    if (i % 8 == 7) wait_delivered(env, 300000);
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// bad_frames
// ----------------------------------------------------------------------------
static bool load_kinds(Env& env, std::vector<std::string>& kinds) {
  std::FILE* file = std::fopen((env.options.cases_dir + "/bad_frames.txt").c_str(), "r");
  if (!file) return false;
  char line[256];
  while (std::fgets(line, sizeof line, file)) {
    unsigned index = 0;
    char     kind[64];
    if (line[0] == '#' || std::sscanf(line, "%u %63s", &index, kind) != 2) continue;
    if (index != kinds.size()) {
      std::fclose(file);
      return false;
    }
    kinds.push_back(kind);
  }
  std::fclose(file);
  return true;
}

static void test_bad_frames(Env& env) {
  start(env);
  env.forbid_rx_stall = true;
  std::vector<Bytes>       frames = load_pcap(env, "bad_frames.pcap");
  std::vector<std::string> kinds;
  check(load_kinds(env, kinds) && kinds.size() == frames.size(), "stimulus: bad_frames.txt does not match");

  // 10 to 10, 10 to 1 and 1 to 1 Gb/s, so cut-through copies are aborted too
  set_default_masks(env, {0x02, 0x10, 0x08, 0x00, 0x00, 0x00, 0x00, 0x00});
  const int ports[3] = {0, 1, 2};
  for (int round = 0; round < 3; round++) {
    for (int port : ports) {
      if (!fast_port(port) && round > 0) continue;
      for (size_t i = 0; i < frames.size(); i++) {
        Frame frame;
        frame.bytes = frames[i];
        const std::string& kind = kinds[i];
        if (kind == "fcs") frame.fcs_error = true;
        else if (kind == "keep_short_middle") frame.keep_fault = KeepFault::short_middle;
        else if (kind == "keep_gap_last") frame.keep_fault = KeepFault::gap_last;
        else if (kind == "keep_zero_last") frame.keep_fault = KeepFault::zero_last;
        env.send(port, frame);
        if (fast_port(port) && env.rng() % 3 == 0) env.send(port, random_spec(env.rng, port, static_cast<int>(i)));
      }
    }
  }
  env.finish();

  for (int port : ports) {
    const PortCounters& count = env.model.counters[port];
    env.figure(format("rx_errors_port%d", port),
               static_cast<double>(count.rx_fcs + count.rx_runt + count.rx_oversize + count.rx_keep), "frames");
  }
}

// ----------------------------------------------------------------------------
// overload
// ----------------------------------------------------------------------------
// Class 0 is brought to its node limit of every shared node with few copies
// queued on the 1 Gb/s ports, because those drain 64-byte frames at only one
// per 338 cycles. The 10 Gb/s transmit MACs stop while the buffer fills, so
// frames of one or two copies hold their nodes, and the flood to every port
// comes last.
static void test_overload(Env& env) {
  auto started = std::chrono::steady_clock::now();
  start(env);
  const int reserved_cells = 96;
  const int reserved_nodes = 96;
  const uint32_t node_limit = 4096 - reserved_nodes;
  const uint32_t cell_limit = 2048 - reserved_cells;
  env.write_ok(RBT_BUF_CELL_RESERVED(7), reserved_cells);
  env.write_ok(RBT_BUF_NODE_RESERVED(7), reserved_nodes);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(0), cell_limit);
  env.write_ok(RBT_BUF_NODE_SHARED_MAX(0), node_limit);
  env.droppable_classes = 0x7F;

  // Unknown DAs go to the other 10 Gb/s port, or from a 1 Gb/s port to both.
  // The flood DA reaches every port.
  set_default_masks(env, {0x02, 0x01, 0x03, 0x03, 0x03, 0x03, 0x03, 0x03});
  const uint64_t flood_da = port_mac(9, 0x300);
  table_insert(env, StreamKey{flood_da, 1, RBT_ST_KIND_DA}, 9, 0xFF);
  table_insert(env, StreamKey{port_mac(3, 0x77), 20, RBT_ST_KIND_DA}, 77, 0x08);
  table_flip(env);

  // copies expected and seen for every best-effort frame
  std::map<uint32_t, int> copies_of;
  std::map<uint32_t, int> copies_seen;
  env.on_tx_hook = [&](const TxCollected& collected) {
    uint32_t id = 0;
    if (find_id(collected.frame.bytes, id) && copies_of.count(id)) copies_seen[id]++;
  };
  auto flood = [&](int port, uint64_t da, int copies, int count) {
    for (int i = 0; i < count; i++) {
      FrameSpec spec;
      spec.da     = da;
      spec.sa     = port_mac(port, 0x30);
      spec.length = 64;
      copies_of[env.send(port, spec)] = copies;
    }
  };

  // class 7 command stream, port 2 to port 3, beside the flood
  int  commands = 0;
  auto command  = [&] {
    if (!env.rx[2].idle()) return;
    FrameSpec spec;
    spec.da     = port_mac(3, 0x77);
    spec.sa     = port_mac(2, 0x77);
    spec.vid    = 20;
    spec.pcp    = 7;
    spec.length = random_length(env.rng, 64, 1518);
    env.send(2, spec);
    commands++;
  };
  auto run_commands = [&](uint64_t cycles) {
    uint64_t stop = env.cycle + cycles;
    while (env.cycle < stop) {
      command();
      env.run(500);
    }
  };

  // fill: two-copy frames from five 1 Gb/s ports and one-copy frames
  // between the 10 Gb/s ports, held by their stopped MACs
  env.tx[0].stopped = true;
  env.tx[1].stopped = true;
  for (int p = 3; p < NUM_PORTS; p++) flood(p, port_mac(0, 0x300 + p), 2, 80);
  for (int p = 0; p < 2; p++) flood(p, port_mac(1 - p, 0x300), 1, 600);
  auto flooding = [&] {
    for (int p = 0; p < NUM_PORTS; p++)
      if (p != 2 && !env.rx[p].idle()) return true;
    return false;
  };
  while (flooding()) {
    command();
    env.run(500);
  }

  // The flood to every port takes the rest of the nodes, and more of it
  // keeps class 0 at its limit while the command stream runs.
  for (int p = 0; p < 2; p++) flood(p, flood_da, 7, 200);
  run_commands(7000);
  for (int p = 0; p < 2; p++) flood(p, flood_da, 7, 150);
  run_commands(2500);
  uint32_t nodes_used = env.read_ok(RBT_BUF_NODES_USED(0));
  uint32_t cells_used = env.read_ok(RBT_BUF_CELLS_USED(0));
  uint32_t free_nodes = env.read_ok(RBT_BUF_FREE_NODES) & 0x1FFFu;
  uint32_t free_cells = env.read_ok(RBT_BUF_FREE_CELLS) & 0xFFFu;
  run_commands(3500);
  env.figure("class0_nodes_under_flood", nodes_used, "nodes");
  env.figure("class0_cells_under_flood", cells_used, "cells");
  env.figure("free_nodes_under_flood", free_nodes, "nodes");
  env.figure("free_cells_under_flood", free_cells, "cells");

  env.tx[0].stopped = false;
  env.tx[1].stopped = false;
  unpace(env);
  env.finish();
  env.on_tx_hook = nullptr;

  uint32_t drops_best_effort = env.read_ok(RBT_BUF_CLASS_DROPS(0));
  uint32_t drops_command     = env.read_ok(RBT_BUF_CLASS_DROPS(7));
  uint64_t frames_dropped    = 0;
  for (const auto& [id, copies] : copies_of) {
    int seen = copies_seen.count(id) ? copies_seen[id] : 0;
    check(seen == 0 || seen == copies,
          format("best-effort frame id %u left on %d of its %d ports (a frame is admitted or refused whole)", id,
                 seen, copies));
    frames_dropped += seen == 0;
  }
  env.figure("class0_drops", drops_best_effort, "frames");
  env.figure("class0_frames_missing", static_cast<double>(frames_dropped), "frames");
  env.figure("class7_drops", drops_command, "frames");
  env.figure("class7_frames", commands, "frames");
  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  env.figure("wall_time", wall.count(), "s");
  check(drops_command == 0, format("CLASS_DROPS[7] reads %u, expected 0", drops_command));
  check(drops_best_effort > 0, "the flood never reached the best-effort limit (no class 0 drop)");
  check(frames_dropped == drops_best_effort,
        format("%llu best-effort frames missing on the wire, but CLASS_DROPS[0] counts %u",
               (unsigned long long)frames_dropped, drops_best_effort));
  check(nodes_used + 7 > node_limit,
        format("class 0 held %u nodes under the flood, below its limit of %u less one frame of 7 copies",
               nodes_used, node_limit));
  check(cells_used + 12 <= cell_limit,
        format("class 0 held %u cells under the flood, so its cell limit of %u could have refused frames first",
               cells_used, cell_limit));
}

// ----------------------------------------------------------------------------
// tx_backpressure
// ----------------------------------------------------------------------------
static void test_tx_backpressure(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);
  if (env.preempt_en)
    for (int p = 0; p < NUM_PORTS; p++) env.write_ok(RBT_SCH_EXPRESS_MAP(p), p % 2 ? 0xC0 : 0xF0);

  for (int p = 0; p < NUM_PORTS; p++) {
    env.tx[p].backpressure_percent = 40 + static_cast<int>(env.rng() % 40);
    env.rx[p].frame_gap_percent    = 50;
    env.rx[p].beat_gap_percent     = 10;
    env.rx[p].extra_gap_bytes      = 1500;
    int count = fast_port(p) ? 40 : 4;
    for (int i = 0; i < count; i++) {
      FrameSpec spec = random_spec(env.rng, p, i);
      spec.vid       = 100;
      spec.pcp       = static_cast<int>(env.rng() % 8);
      env.send(p, spec);
    }
  }

  // stop every transmit MAC for a while
  for (int phase = 0; phase < 6; phase++) {
    env.run(4000);
    for (auto& mac : env.tx) mac.stopped = phase % 2 == 0;
  }
  for (auto& mac : env.tx) mac.stopped = false;
  env.finish();
}

// ----------------------------------------------------------------------------
// reset_midtraffic
// ----------------------------------------------------------------------------
static void queue_traffic(Env& env, int fast_count, int slow_count) {
  for (int p = 0; p < NUM_PORTS; p++) {
    int count = fast_port(p) ? fast_count : slow_count;
    for (int i = 0; i < count; i++) env.send(p, random_spec(env.rng, p, i));
  }
}

static void test_reset_midtraffic(Env& env) {
  start(env);
  for (int round = 0; round < 4; round++) {
    set_default_masks(env, PAIRED_MASKS);
    queue_traffic(env, 30, 3);
    env.run(1000 + env.rng() % 12000);

    // reset wherever the traffic is
    env.set_reset(true);
    for (auto& mac : env.rx) mac.clear();
    env.run(1 + env.rng() % 24);
    env.set_reset(false);

    // receive beats and register accesses wait through initialization
    for (int p = 0; p < NUM_PORTS; p++) {
      FrameSpec spec;
      spec.da     = port_mac(9, 0x400 + round);
      spec.sa     = port_mac(p, 0x40);
      spec.length = random_length(env.rng, 64, 256);
      env.send(p, spec);
    }
    uint32_t marker = 0xA5A50000u | static_cast<uint32_t>(round);
    env.start_write(RBT_SCRATCH, marker);
    env.start_read(RBT_STATUS);
    env.wait_init();
    int      write_resp = env.finish_write();
    int      read_resp  = 0;
    uint32_t status     = env.finish_read(&read_resp);
    check(write_resp == RESP_OKAY, format("write presented at the end of initialization answered %d", write_resp));
    check(read_resp == RESP_OKAY && (status & RBT_STATUS_INIT_DONE),
          format("STATUS read at the end of initialization answered %d with 0x%08x", read_resp, status));
    uint32_t scratch = env.read_ok(RBT_SCRATCH);
    check(scratch == marker, format("SCRATCH reads 0x%08x after the first write, expected 0x%08x", scratch, marker));
    if (env.options.store_only) env.write_ok(RBT_BUF_CTRL, 0);
    env.figure(format("init_cycles_round%d", round), static_cast<double>(env.init_cycles), "cycles");
    wait_delivered(env, 400000);
  }

  set_default_masks(env, PAIRED_MASKS);
  queue_traffic(env, 20, 2);
  env.finish();
  uint64_t cut = 0;
  for (const auto& mac : env.rx) cut += mac.frames_cut;
  env.figure("rx_frames_cut", static_cast<double>(cut), "frames");
  cut = 0;
  for (const auto& mac : env.tx) cut += mac.frames_cut;
  env.figure("tx_frames_cut", static_cast<double>(cut), "frames");
  env.figure("frames_voided", static_cast<double>(env.scoreboard.voided), "copies");
}

// ----------------------------------------------------------------------------
// regs_basic
// ----------------------------------------------------------------------------
enum class Access { ro, rw, w1c };

struct GlobalRegister {
  const char* name;
  uint32_t    address;
  uint32_t    reset;
  uint32_t    mask;
  Access      access;
};

static void test_regs_basic(Env& env) {
  start(env);
  uint32_t build = (env.frer_en ? RBT_BUILD_FRER : 0) | (env.preempt_en ? RBT_BUILD_PREEMPT : 0);
  const GlobalRegister registers[] = {
      {"ID", RBT_ID, RBT_ID_VALUE, 0xFFFFFFFFu, Access::ro},
      {"VERSION", RBT_VERSION, RBT_VERSION_VALUE, 0xFFFFFFFFu, Access::ro},
      {"BUILD", RBT_BUILD, build, 0x3u, Access::ro},
      {"STATUS", RBT_STATUS, RBT_STATUS_INIT_DONE, 0x1u, Access::ro},
      {"IRQ_STATUS", RBT_IRQ_STATUS, 0, 0x1Fu, Access::w1c},
      {"IRQ_ENABLE", RBT_IRQ_ENABLE, 0, 0x1Fu, Access::rw},
      {"SCRATCH", RBT_SCRATCH, 0, 0xFFFFFFFFu, Access::rw},
  };

  // reset values, then access types
  for (const auto& reg : registers) {
    uint32_t value = env.read_ok(reg.address);
    check(value == reg.reset, format("%s reads 0x%08x after reset, expected 0x%08x", reg.name, value, reg.reset));
  }
  for (const auto& reg : registers) {
    switch (reg.access) {
      case Access::ro: {
        int resp = env.write(reg.address, ~reg.reset);
        check(resp == RESP_SLVERR, format("write to read-only %s answered %d", reg.name, resp));
        uint32_t value = env.read_ok(reg.address);
        check(value == reg.reset, format("%s changed to 0x%08x by a refused write", reg.name, value));
        break;
      }
      case Access::rw:
        for (uint32_t pattern : {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au}) {
          env.write_ok(reg.address, pattern);
          uint32_t value = env.read_ok(reg.address);
          check(value == (pattern & reg.mask),
                format("%s reads 0x%08x after writing 0x%08x", reg.name, value, pattern));
        }
        env.write_ok(reg.address, 0);
        break;
      case Access::w1c: {
        env.write_ok(reg.address, 0xFFFFFFFFu);
        uint32_t value = env.read_ok(reg.address);
        check(value == 0, format("%s reads 0x%08x after writing ones while clear", reg.name, value));
        break;
      }
    }
  }

  // SLVERR paths
  env.write_ok(RBT_SCRATCH, 0x11223344u);
  int resp = env.write(RBT_SCRATCH, 0xFFFFFFFFu, 0x3);
  check(resp == RESP_SLVERR, format("write with partial strobes answered %d", resp));
  check(env.read_ok(RBT_SCRATCH) == 0x11223344u, "a write with partial strobes changed SCRATCH");
  for (uint32_t address : {0x0001Cu, 0x00020u, 0x00100u, 0x0FFFCu, 0x80000u, 0xF0000u, 0xFFFFCu}) {
    env.read(address, &resp);
    check(resp == RESP_SLVERR, format("read of unmapped 0x%05x answered %d", address, resp));
    resp = env.write(address, 0);
    check(resp == RESP_SLVERR, format("write to unmapped 0x%05x answered %d", address, resp));
  }

  // a waiting write is served before a waiting read
  env.start_write(RBT_SCRATCH, 0x5EED0001u);
  env.start_read(RBT_SCRATCH);
  env.finish_write();
  uint32_t value = env.finish_read();
  check(value == 0x5EED0001u, format("read waiting beside a write returned 0x%08x, the write comes first", value));

  // interrupt from a stream table command
  env.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_TABLE);
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  env.run_until([&] { return env.top_irq(); }, 20000, "o_irq after a stream table command");
  value = env.read_ok(RBT_IRQ_STATUS);
  check(value & RBT_IRQ_TABLE, format("IRQ_STATUS reads 0x%08x after a command", value));
  env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_TABLE);
  env.run(4);
  check(!env.top_irq(), "o_irq still high after IRQ_STATUS was cleared");
  check((env.read_ok(RBT_IRQ_STATUS) & RBT_IRQ_TABLE) == 0, "IRQ_STATUS.TABLE not cleared by writing one");
  env.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_ADMIT);
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  env.run(2000);
  check(env.read_ok(RBT_IRQ_STATUS) & RBT_IRQ_TABLE, "IRQ_STATUS.TABLE not set by the second command");
  check(!env.top_irq(), "o_irq high although IRQ_ENABLE masks the set bit");
  env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_TABLE);
  env.write_ok(RBT_IRQ_ENABLE, 0);

  // unit windows last, because an unserved access stops the test
  for (uint32_t address : {RBT_ST_CMD, RBT_AD_REQ_PUSH, RBT_AD_RES_POP}) {
    uint32_t word = env.read(address, &resp);
    check(resp == RESP_OKAY && word == 0,
          format("read of write-only 0x%05x answered %d with 0x%08x, expected 0", address, resp, word));
  }
  resp = env.write(RBT_ST_CMD, 9);
  check(resp == RESP_SLVERR, format("stream table command 9 answered %d", resp));
  env.read(RBT_FRER_RCV_CFG(0), &resp);
  check(resp == (env.frer_en ? RESP_OKAY : RESP_SLVERR),
        format("read in the FRER window answered %d in this build", resp));
  env.figure("register_accesses", static_cast<double>(env.axil.accesses), "accesses");
  env.finish();
}

// ----------------------------------------------------------------------------
// edit_rewrite
// ----------------------------------------------------------------------------
static uint32_t map_value(const std::array<int, 8>& map) {
  uint32_t value = 0;
  for (int i = 0; i < 8; i++) value |= static_cast<uint32_t>(map[i] & 7) << (3 * i);
  return value;
}

static void test_edit_rewrite(Env& env) {
  start(env);
  unpace(env);
  set_default_masks(env, PAIRED_MASKS);
  env.write_ok(RBT_BUF_CTRL, 0);

  // ingress defaults and priority maps
  env.write_ok(RBT_IN_PORT_CFG(0), RBT_PORT_CFG(300, 5, 0x02));
  env.write_ok(RBT_IN_PCP_MAP(0), map_value({7, 6, 5, 4, 3, 2, 1, 0}));
  env.write_ok(RBT_IN_PORT_CFG(2), RBT_PORT_CFG(1, 2, 0x08));
  env.write_ok(RBT_IN_PCP_MAP(2), map_value({1, 1, 3, 3, 5, 5, 7, 7}));
  env.write_ok(RBT_IN_PORT_CFG(4), RBT_PORT_CFG(77, 6, 0x20));

  // egress tagging
  env.write_ok(RBT_ED_UNTAG(1), RBT_ED_UNTAG_VAL(300, 1));
  env.write_ok(RBT_ED_CLASS_PCP_MAP(1), map_value({3, 4, 5, 6, 7, 0, 1, 2}));
  env.write_ok(RBT_ED_UNTAG(3), RBT_ED_UNTAG_VAL(1, 0));
  env.write_ok(RBT_ED_CLASS_PCP_MAP(3), map_value({0, 0, 2, 2, 4, 4, 6, 6}));
  env.write_ok(RBT_ED_UNTAG(5), RBT_ED_UNTAG_VAL(77, 1));

  // copies to port 5 in classes 6 and 7 are demoted to class 1
  env.write_ok(RBT_BUF_PORT_BE_CLASS(5), 1);
  env.write_ok(RBT_BUF_RESERVED_CLASSES(5), 0xC0);

  const int vids[] = {-1, 0, 1, 77, 300, 4094};
  for (int port : {0, 2, 4}) {
    int index = 0;
    for (int vid : vids) {
      for (int pcp = 0; pcp < 8; pcp++) {
        FrameSpec spec;
        spec.da     = port_mac(port + 1, 0x700 + index);
        spec.sa     = port_mac(port, 0x70);
        spec.vid    = vid;
        spec.pcp    = pcp;
        spec.dei    = (index % 3) == 1;
        spec.seq    = (index % 5) == 2 ? 0xFFF0 + index % 16 : -1;
        spec.length = 60 + env.rng() % 80;
        env.send(port, spec);
        index++;
      }
    }
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// frer_generation
// ----------------------------------------------------------------------------
static void test_frer_generation(Env& env) {
  start(env);
  if (!env.frer_en) {
    int resp = env.write(RBT_FRER_SEL(50), RBT_FRER_SEL_VAL(1, 3, 0, 0));
    check(resp == RESP_SLVERR, format("FRER_SEL write answered %d in the build without FRER", resp));
    env.finish();
    return;
  }

  const uint64_t command   = port_mac(1, 0xC0);
  const uint64_t telemetry = port_mac(2, 0xC1);
  table_insert(env, StreamKey{command, 10, RBT_ST_KIND_DA}, 50, 0x06);
  table_insert(env, StreamKey{telemetry, 10, RBT_ST_KIND_DA}, 51, 0x02);
  table_flip(env);
  env.write_ok(RBT_FRER_SEL(50), RBT_FRER_SEL_VAL(1, 3, 0, 0));
  env.write_ok(RBT_FRER_GEN_SEQ(3), 65530);

  // numbers wrap past 65,535, an incoming R-TAG is renumbered
  for (int i = 0; i < 24; i++) {
    FrameSpec spec;
    spec.da     = i % 4 == 3 ? telemetry : command;
    spec.sa     = port_mac(0, 0xC2);
    spec.vid    = 10;
    spec.pcp    = 6;
    spec.seq    = i % 3 == 0 ? 1000 + i : -1;
    spec.length = 64 + env.rng() % 300;
    env.send(0, spec);
  }
  env.finish();

  uint32_t next = env.read_ok(RBT_FRER_GEN_SEQ(3)) & 0xFFFFu;
  env.figure("generation_next", next, "");
  check(next == env.model.gen_next[3], format("GEN_SEQ reads %u, expected %u", next, env.model.gen_next[3]));
}

// ----------------------------------------------------------------------------
// time_step
// ----------------------------------------------------------------------------
static void test_time_step(Env& env) {
  start(env);
  set_default_masks(env, PAIRED_MASKS);

  // sampled time, high word latched by the low word
  uint64_t before = env.time.ns();
  uint32_t low    = env.read_ok(RBT_SCH_TIME_LO);
  uint32_t high   = env.read_ok(RBT_SCH_TIME_HI);
  uint64_t after  = env.time.ns();
  uint64_t seen   = (uint64_t(high) << 32) | low;
  env.figure("time_read_offset", static_cast<double>(seen) - static_cast<double>(before), "ns");
  check(seen >= before && seen <= after,
        format("TIME reads %llu ns, outside the %llu to %llu ns of the access", (unsigned long long)seen,
               (unsigned long long)before, (unsigned long long)after));

  // Steps and moves under traffic, the threshold decides. The advance is
  // that of the sample, so the moves meet the threshold exactly.
  struct Step {
    int64_t  advance;
    uint32_t threshold;
    bool     declared;
  };
  const Step steps[] = {
      {-5000, 16, true}, {2000, 16, true}, {16, 16, false}, {17, 16, true},
      {9, 8, true},      {8, 8, false},    {4, 3, true},    {14, 16, false},
  };
  uint32_t expected = 0;
  for (const Step& step : steps) {
    env.write_ok(RBT_SCH_TIME_STEP_THRESH, step.threshold);
    for (int i = 0; i < 4; i++) env.send(i % 2, random_spec(env.rng, i % 2, i));
    env.run(300 + env.rng() % 500);
    env.move_time(step.advance);
    env.run(50);
    if (step.declared) expected++;
    uint32_t count = env.read_ok(RBT_SCH_STEP_COUNT);
    check(count == expected, format("STEP_COUNT reads %u after an advance of %lld ns with threshold %u, expected %u",
                                    count, (long long)step.advance, step.threshold, expected));
  }
  env.finish();
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
void test_admission_random(Env& env);
void test_admission_directed(Env& env);
void test_admission_latency(Env& env);
void test_regs_map(Env& env);
void test_line_rate(Env& env);
void test_line_rate_64(Env& env);
void test_line_rate_1522(Env& env);
void test_line_rate_mix(Env& env);
void test_line_rate_streams(Env& env);
void test_cut_through_rate_10g(Env& env);
void test_cut_through_rate_1g(Env& env);
void test_cut_through_latency(Env& env);
void test_cut_through_contention(Env& env);
void test_psfp_meter(Env& env);
void test_psfp_meter_change(Env& env);
void test_psfp_gates(Env& env);
void test_psfp_oversize(Env& env);
void test_psfp_gate_edges(Env& env);
void test_corner_sgate_restart(Env& env);
void test_corner_swap_guard(Env& env);
void test_corner_table_race(Env& env);
void test_frer_radio(Env& env);
void test_frer_recovery(Env& env);
void test_frer_buffer_refusal(Env& env);
void test_gate_schedule_random(Env& env);
void test_gate_swap_directed(Env& env);
void test_gate_guard_band(Env& env);
void test_gate_time_step(Env& env);
void test_cbs_shaping(Env& env);
void test_cbs_gate_frozen(Env& env);
void test_preempt_hold(Env& env);
void test_uc1_live(Env& env);
void test_stats_drops(Env& env);
void test_stats_psfp(Env& env);
void test_stats_frer(Env& env);
void test_stats_admission(Env& env);
void test_uc1_sgate_edges(Env& env);
void test_psfp_gate_change(Env& env);
void test_gate_min_interval(Env& env);
void test_sgate_edges_busy(Env& env);
void test_sgate_edges_restart(Env& env);
void test_cut_through_abort(Env& env);
void test_gate_change_lead(Env& env);
void test_read_wait(Env& env);
void test_read_wait_fanout(Env& env);
void test_guard_pending_change(Env& env);
void test_cut_through_window(Env& env);
void test_sdu_discard(Env& env);
void test_admission_gate_off(Env& env);
void test_admission_wide_bound(Env& env);
void test_gate_enable_lock(Env& env);
void test_list_bank_read(Env& env);
void test_gate_edges_change_a(Env& env);
void test_gate_edges_change_b(Env& env);
void test_gate_edges_change_c(Env& env);
void test_hold_cut_entry_a(Env& env);
void test_hold_cut_entry_b(Env& env);
void test_gate_jump(Env& env);
void test_cut_through_stop_10g(Env& env);
void test_cut_through_stop_1g_a(Env& env);
void test_cut_through_stop_1g_b(Env& env);
void test_admission_lock_race(Env& env);
void test_cut_through_idle_after_drop(Env& env);
void test_gate_move(Env& env);
void test_gate_step_change(Env& env);
void test_guard_change_lead(Env& env);
void test_gate_short(Env& env);

const std::vector<TestInfo>& test_list() {
  static const std::vector<TestInfo> tests = {
      {"smoke", 200000, test_smoke},
      {"line_rate", 3000000, test_line_rate},
      {"flood_multicast", 2000000, test_flood_multicast},
      {"streams", 3000000, test_streams},
      {"table_1024", 3000000, test_table_1024},
      {"bad_frames", 2000000, test_bad_frames},
      {"overload", 2000000, test_overload},
      {"tx_backpressure", 2000000, test_tx_backpressure},
      {"reset_midtraffic", 3000000, test_reset_midtraffic},
      {"regs_basic", 500000, test_regs_basic},
      {"cut_through_latency", 3000000, test_cut_through_latency},
      {"edit_rewrite", 1000000, test_edit_rewrite},
      {"frer_generation", 1000000, test_frer_generation},
      {"time_step", 1000000, test_time_step},
      {"admission_random_0", 400000, test_admission_random},
      {"admission_random_1", 400000, test_admission_random},
      {"admission_random_2", 400000, test_admission_random},
      {"admission_random_3", 400000, test_admission_random},
      {"admission_random_4", 400000, test_admission_random},
      {"admission_random_5", 400000, test_admission_random},
      {"admission_random_6", 400000, test_admission_random},
      {"admission_random_7", 400000, test_admission_random},
      {"admission_random_8", 400000, test_admission_random},
      {"admission_random_9", 400000, test_admission_random},
      {"admission_random_10", 400000, test_admission_random},
      {"admission_random_11", 400000, test_admission_random},
      {"admission_random_12", 400000, test_admission_random},
      {"admission_random_13", 400000, test_admission_random},
      {"admission_random_14", 400000, test_admission_random},
      {"admission_random_15", 400000, test_admission_random},
      {"admission_random_16", 400000, test_admission_random},
      {"admission_random_17", 400000, test_admission_random},
      {"admission_random_18", 400000, test_admission_random},
      {"admission_random_19", 400000, test_admission_random},
      {"admission_directed", 1000000, test_admission_directed},
      {"admission_latency_0", 1000000, test_admission_latency},
      {"admission_latency_1", 1000000, test_admission_latency},
      {"admission_latency_2", 1000000, test_admission_latency},
      {"regs_map", 1000000, test_regs_map},
      {"line_rate_64", 400000, test_line_rate_64},
      {"line_rate_1522", 400000, test_line_rate_1522},
      {"line_rate_mix", 400000, test_line_rate_mix},
      {"line_rate_streams", 400000, test_line_rate_streams},
      {"cut_through_rate_10g", 400000, test_cut_through_rate_10g},
      {"cut_through_rate_1g", 400000, test_cut_through_rate_1g},
      {"cut_through_contention", 400000, test_cut_through_contention},
      {"psfp_meter", 600000, test_psfp_meter},
      {"psfp_meter_change", 600000, test_psfp_meter_change},
      {"psfp_gates", 400000, test_psfp_gates},
      {"psfp_oversize", 300000, test_psfp_oversize},
      {"psfp_gate_edges", 400000, test_psfp_gate_edges},
      {"corner_sgate_restart", 600000, test_corner_sgate_restart},
      {"corner_swap_guard", 600000, test_corner_swap_guard},
      {"corner_table_race", 400000, test_corner_table_race},
      {"frer_radio", 800000, test_frer_radio},
      {"frer_recovery", 600000, test_frer_recovery},
      {"frer_buffer_refusal", 400000, test_frer_buffer_refusal},
      {"gate_schedule_random", 400000, test_gate_schedule_random},
      {"gate_swap_directed", 400000, test_gate_swap_directed},
      {"gate_guard_band", 400000, test_gate_guard_band},
      {"gate_time_step", 400000, test_gate_time_step},
      {"cbs_shaping", 400000, test_cbs_shaping},
      {"cbs_gate_frozen", 400000, test_cbs_gate_frozen},
      {"preempt_hold", 400000, test_preempt_hold},
      {"uc1_live_0", 600000, test_uc1_live},
      {"uc1_live_1", 600000, test_uc1_live},
      {"uc1_live_2", 600000, test_uc1_live},
      {"uc1_live_3", 600000, test_uc1_live},
      {"uc1_live_4", 600000, test_uc1_live},
      {"uc1_live_5", 600000, test_uc1_live},
      {"uc1_live_6", 600000, test_uc1_live},
      {"uc1_live_7", 600000, test_uc1_live},
      {"uc1_live_8", 600000, test_uc1_live},
      {"uc1_live_9", 600000, test_uc1_live},
      {"stats_drops", 400000, test_stats_drops},
      {"stats_psfp", 300000, test_stats_psfp},
      {"stats_frer", 300000, test_stats_frer},
      {"stats_admission", 300000, test_stats_admission},
      {"uc1_live_10", 600000, test_uc1_live},
      {"uc1_live_11", 600000, test_uc1_live},
      {"uc1_live_12", 600000, test_uc1_live},
      {"uc1_live_13", 600000, test_uc1_live},
      {"uc1_live_14", 600000, test_uc1_live},
      {"uc1_live_15", 600000, test_uc1_live},
      {"uc1_live_16", 600000, test_uc1_live},
      {"uc1_live_17", 600000, test_uc1_live},
      {"uc1_live_18", 600000, test_uc1_live},
      {"uc1_live_19", 600000, test_uc1_live},
      {"uc1_sgate_edges", 400000, test_uc1_sgate_edges},
      {"psfp_gate_change", 200000, test_psfp_gate_change},
      {"gate_min_interval", 100000, test_gate_min_interval},
      {"sgate_edges_busy", 400000, test_sgate_edges_busy},
      {"sgate_edges_restart", 400000, test_sgate_edges_restart},
      {"cut_through_abort", 400000, test_cut_through_abort},
      {"gate_change_lead", 600000, test_gate_change_lead},
      {"read_wait", 400000, test_read_wait},
      {"read_wait_fanout", 400000, test_read_wait_fanout},
      {"guard_pending_change", 200000, test_guard_pending_change},
      {"cut_through_window", 100000, test_cut_through_window},
      {"sdu_discard", 200000, test_sdu_discard},
      {"admission_gate_off", 200000, test_admission_gate_off},
      {"admission_wide_bound", 100000, test_admission_wide_bound},
      {"gate_enable_lock", 200000, test_gate_enable_lock},
      {"list_bank_read", 200000, test_list_bank_read},
      {"gate_edges_change_a", 400000, test_gate_edges_change_a},
      {"gate_edges_change_b", 400000, test_gate_edges_change_b},
      {"gate_edges_change_c", 400000, test_gate_edges_change_c},
      {"hold_cut_entry_a", 400000, test_hold_cut_entry_a},
      {"hold_cut_entry_b", 200000, test_hold_cut_entry_b},
      {"gate_jump", 200000, test_gate_jump},
      {"cut_through_stop_10g", 200000, test_cut_through_stop_10g},
      {"cut_through_stop_1g_a", 200000, test_cut_through_stop_1g_a},
      {"cut_through_stop_1g_b", 200000, test_cut_through_stop_1g_b},
      {"admission_lock_race", 200000, test_admission_lock_race},
      {"cut_through_idle_after_drop", 200000, test_cut_through_idle_after_drop},
      {"gate_move_a", 400000, test_gate_move},
      {"gate_move_b", 400000, test_gate_move},
      {"gate_move_c", 400000, test_gate_move},
      {"gate_move_d", 400000, test_gate_move},
      {"gate_move_e", 400000, test_gate_move},
      {"gate_step_change_a", 400000, test_gate_step_change},
      {"gate_step_change_b", 400000, test_gate_step_change},
      {"guard_change_lead", 400000, test_guard_change_lead},
      {"gate_short_a", 200000, test_gate_short},
      {"gate_short_b", 200000, test_gate_short},
      {"gate_short_c", 200000, test_gate_short},
      {"gate_short_d", 200000, test_gate_short},
      {"gate_short_e", 200000, test_gate_short},
  };
  return tests;
}

}  // namespace tb
