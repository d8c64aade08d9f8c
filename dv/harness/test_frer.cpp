// ============================================================================
// test_frer.cpp : replication and elimination tests at the top level
// ============================================================================
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"
#include "tb_paced.h"

namespace tb {

void test_frer_radio(Env& env);
void test_frer_recovery(Env& env);
void test_frer_buffer_refusal(Env& env);

namespace {

// ----------------------------------------------------------------------------
// Ports, streams and functions
// ----------------------------------------------------------------------------
constexpr int      GROUND         = 0;
constexpr int      PATH_A         = 2;
constexpr int      PATH_B         = 3;
constexpr int      RADIO_VID      = 20;
constexpr int      TELEMETRY_PCP  = 5;
constexpr uint64_t END_SEPARATION = 64;

void check(bool condition, const std::string& reason) {
  if (!condition) throw Failure(reason);
}

uint64_t cycles_of_us(double us) { return static_cast<uint64_t>(us * 480.0); }

void start(Env& env) {
  env.reset();
  env.figure("init_cycles", static_cast<double>(env.init_cycles), "cycles");
}

// Without FRER every write to the FRER window must answer SLVERR.
void frer_write(Env& env, uint32_t address, uint32_t data) {
  if (env.frer_en) {
    env.write_ok(address, data);
    return;
  }
  int resp = env.write(address, data);
  check(resp == RESP_SLVERR,
        format("write to FRER register 0x%05x answered %d in the build without FRER, expected SLVERR", address, resp));
}

void setup_recovery(Env& env, int handle, int function, uint32_t cfg, uint32_t reset_us, uint32_t hold_us) {
  frer_write(env, RBT_FRER_RCV_RESET(function), reset_us);
  frer_write(env, RBT_FRER_RCV_HOLD(function), hold_us);
  frer_write(env, RBT_FRER_RCV_CFG(function), cfg);
  frer_write(env, RBT_FRER_SEL(handle), RBT_FRER_SEL_VAL(0, 0, 1, function));
}

// ----------------------------------------------------------------------------
// Counter read-back
// ----------------------------------------------------------------------------
void check_recovery(Env& env, int function, bool take_any_free = false) {
  if (!env.frer_en) {
    int resp = 0;
    env.read(RBT_FRER_PASSED(function), &resp);
    check(resp == RESP_SLVERR, format("read of PASSED answered %d in the build without FRER", resp));
    return;
  }
  env.run_until([&] { return env.model.frer_settled(function, env.cycle); }, 200000, "a settled recovery timer");
  env.model.frer_advance(env.cycle);
  const RecoveryModel& want = env.model.recovery[function];
  const char* names[] = {"PASSED", "DISCARDED", "OUT_OF_ORD", "ROGUE", "LOST", "TAGLESS", "RESETS"};
  uint32_t expected[] = {want.passed, want.discarded, want.out_of_order, want.rogue,
                         want.lost,   want.tagless,   want.resets};
  std::string wrong;
  for (int i = 0; i < 7; i++) {
    uint32_t seen = env.read_ok(RBT_FRER_PASSED(function) + 4u * i);
    env.figure(format("function%d_%s", function, names[i]), seen, "frames");
    if (seen != expected[i]) wrong += format(" %s reads %u, expected %u;", names[i], seen, expected[i]);
  }
  uint32_t status = env.read_ok(RBT_FRER_RCV_STATUS(function));
  check(wrong.empty(), format("recovery function %d (RCV_STATUS 0x%08x):%s", function, status, wrong.c_str()));
  bool     take_any = (status >> 16) & 1u;
  if (take_any_free && !take_any) {
    check((status & 0xFFFFu) == want.highest,
          format("RCV_STATUS of function %d shows highest %u, expected %u", function, status & 0xFFFFu,
                 want.highest));
    return;
  }
  check(take_any == want.take_any,
        format("RCV_STATUS of function %d shows TakeAny %d, expected %d", function, take_any, want.take_any));
  if (!want.take_any)
    check((status & 0xFFFFu) == want.highest,
          format("RCV_STATUS of function %d shows highest %u, expected %u", function, status & 0xFFFFu,
                 want.highest));
  check(((status >> 24) & 0x3Fu) == want.held.size(),
        format("RCV_STATUS of function %d shows %u frames held, expected %zu", function, (status >> 24) & 0x3Fu,
               want.held.size()));
}

// Waits until the model holds no frame, so that a hold timeout has released
// everything before the end-of-test drain.
void settle_recovery(Env& env, int function) {
  if (!env.frer_en) return;
  for (int round = 0; round < 400; round++) {
    if (env.model.frer_settled(function, env.cycle)) {
      env.model.frer_advance(env.cycle);
      if (env.model.recovery[function].held.empty()) return;
    }
    env.run(500);
  }
  throw Failure(format("recovery function %d still holds frames in the model", function));
}

// ----------------------------------------------------------------------------
// Release order at the ground port
// ----------------------------------------------------------------------------
// Frames of a recovery function must leave in the order the model released
// them. Tagless frames leave at once and are not in that order.
struct ReleaseCheck {
  std::map<uint32_t, int>          function_of;
  std::map<uint32_t, int>          seq_of;
  std::vector<int>                 delivered_seqs;
  std::map<int, std::vector<int>>  delivered_by_function;
  uint64_t                         checked = 0;

  void note(uint32_t id, int seq, int function) {
    seq_of[id] = seq;
    if (seq >= 0) function_of[id] = function;
    else delivered_function_[id] = function;
  }

  void attach(Env& env) {
    env.on_tx_hook = [this, &env](const TxCollected& collected) {
      uint32_t id = 0;
      if (collected.port != GROUND || !find_id(collected.frame.bytes, id)) return;
      auto seq = seq_of.find(id);
      if (seq == seq_of.end()) return;
      auto found = function_of.find(id);
      int  owner = found != function_of.end() ? found->second : delivered_function_[id];
      delivered_seqs.push_back(seq->second);
      delivered_by_function[owner].push_back(seq->second);
      if (found == function_of.end() || !env.frer_en) return;
      std::deque<uint32_t>& order = env.model.recovery[found->second].release;
      if (order.empty() || order.front() != id) env.model.frer_hold_expired(found->second, env.cycle);
      check(!order.empty() && order.front() == id,
            format("ground port: frame id %u (number %d) of function %d left out of the release order, expected id "
                   "%u",
                   id, seq->second, found->second, order.empty() ? 0u : order.front()));
      order.pop_front();
      checked++;
    };
  }

 private:
  std::map<uint32_t, int> delivered_function_;
};

// ----------------------------------------------------------------------------
// Radio paths
// ----------------------------------------------------------------------------
struct PathFrame {
  uint64_t earliest = 0;
  int      handle   = 0;
  int      seq      = -1;
  size_t   length   = 64;
  bool     refused  = false;
};

// Two receive ports fed from their own queues. No END of one port lands
// within END_SEPARATION cycles of an END of the other, so the order in which
// recovery sees the copies is known.
class RadioPaths {
 public:
  RadioPaths(Env& env, ReleaseCheck& release) : env_(env), pacer_(env), release_(release) {}

  std::map<int, int> function_of_handle;

  void queue(int port, const PathFrame& frame) { pending_[index(port)].push_back(frame); }
  bool idle() const { return pending_[0].empty() && pending_[1].empty(); }

  void step() {
    for (int side = 0; side < 2; side++) {
      int port = side ? PATH_B : PATH_A;
      if (pending_[side].empty() || !pacer_.ready(port)) continue;
      const PathFrame& frame = pending_[side].front();
      if (env_.cycle < frame.earliest) continue;
      uint64_t end   = pacer_.end_cycle(port, frame.length);
      uint64_t other = last_end_[1 - side];
      if (other && (end > other ? end - other : other - end) < END_SEPARATION) continue;
      FrameSpec spec;
      spec.da     = stream_mac(frame.handle);
      spec.sa     = 0x020000000000ull | (uint64_t(port) << 16) | 0x77;
      spec.vid    = RADIO_VID;
      spec.pcp    = TELEMETRY_PCP;
      spec.seq    = frame.seq;
      spec.length = frame.length;
      uint32_t id = pacer_.send(port, spec);
      if (frame.refused) env_.model.refused_ids.insert(id);
      release_.note(id, frame.seq, function_of_handle[frame.handle]);
      sent.push_back({id, frame.seq});
      sent_seqs[side].push_back(frame.seq);
      last_end_[side] = end;
      pending_[side].pop_front();
    }
  }

  void run_until_idle(uint64_t limit) {
    uint64_t begin = env_.cycle;
    while (!idle() || !env_.traffic_idle()) {
      check(env_.cycle - begin < limit, "radio paths did not empty");
      step();
      env_.tick();
    }
  }

  // Sends one copy as soon as the port allows.
  void deliver(int port, int handle, int seq, size_t length = 80) {
    queue(port, PathFrame{env_.cycle, handle, seq, length});
    run_until_idle(100000);
  }

  struct Sent {
    uint32_t id;
    int      seq;
  };
  std::vector<Sent>               sent;
  std::array<std::vector<int>, 2> sent_seqs;

 private:
  static int index(int port) { return port == PATH_B ? 1 : 0; }

  Env&                            env_;
  PacedSender                     pacer_;
  ReleaseCheck&                   release_;
  std::array<std::deque<PathFrame>, 2> pending_;
  std::array<uint64_t, 2>         last_end_{};
};

// ----------------------------------------------------------------------------
// tshark decoding of the R-TAGs in the captures
// ----------------------------------------------------------------------------
// Returns the R-TAG number of every frame in the capture, -1 for a frame
// without one.
std::vector<int> tshark_numbers(Env& env, int port, bool transmit) {
  check(env.options.pcap, "tshark check: pcap captures are switched off");
  env.flush_captures();
  std::string path    = env.capture_path(port, transmit);
  std::string command = "tshark -n -r '" + path + "' -T fields -e frame.number -e rtag.seqno 2>/dev/null";
  std::FILE*  pipe    = popen(command.c_str(), "r");
  check(pipe != nullptr, "tshark check: cannot start tshark");
  std::vector<int> numbers;
  char line[256];
  while (std::fgets(line, sizeof line, pipe)) {
    char* tab = std::strchr(line, '\t');
    if (!tab) continue;
    char* value = tab + 1;
    numbers.push_back(*value >= '0' && *value <= '9' ? std::atoi(value) : -1);
  }
  int status = pclose(pipe);
  check(status == 0, format("tshark check: tshark failed on %s (status %d); it is needed to decode the R-TAGs",
                            path.c_str(), status));
  return numbers;
}

void check_numbers(const std::vector<int>& seen, const std::vector<int>& want, const char* what) {
  check(seen.size() == want.size(),
        format("tshark: %s holds %zu frames, expected %zu", what, seen.size(), want.size()));
  for (size_t i = 0; i < seen.size(); i++)
    check(seen[i] == want[i], format("tshark: %s frame %zu carries R-TAG number %d, expected %d", what, i + 1,
                                     seen[i], want[i]));
}

}  // namespace

// ----------------------------------------------------------------------------
// frer_radio
// ----------------------------------------------------------------------------
void test_frer_radio(Env& env) {
  start(env);
  const int      command_handle   = 60;
  const int      telemetry_handle = 61;
  const int      generation       = 5;
  const int      function         = 7;
  const int      commands         = 120;
  const uint16_t command_first    = 65480;
  const int      numbers          = 120;
  const int      telemetry_first  = 65440;

  stream_insert(env, stream_mac(command_handle), RADIO_VID, command_handle, (1u << PATH_A) | (1u << PATH_B));
  stream_insert(env, stream_mac(telemetry_handle), RADIO_VID, telemetry_handle, 1u << GROUND);
  stream_flip(env);
  frer_write(env, RBT_FRER_SEL(command_handle), RBT_FRER_SEL_VAL(1, generation, 0, 0));
  frer_write(env, RBT_FRER_GEN_SEQ(generation), command_first);
  setup_recovery(env, telemetry_handle, function, 16 | RBT_FRER_IN_ORDER, 2000, 100);

  ReleaseCheck release;
  release.attach(env);

  // commands from the ground station, replicated onto both paths
  for (int i = 0; i < commands; i++) {
    FrameSpec spec;
    spec.da     = stream_mac(command_handle);
    spec.sa     = 0x020000000000ull | 0x11;
    spec.vid    = RADIO_VID;
    spec.pcp    = 6;
    spec.length = 64 + env.rng() % 120;
    env.send(GROUND, spec);
  }

  // Telemetry: the talker sends a number every 1.6 us. Each path drops 10%
  // and duplicates 4% of its copies, and one path lags the other by up to
  // 6 us, switching every 30 numbers. Numbers 45 and 100 of the run (the
  // second after the wrap) are lost on both paths.
  RadioPaths paths(env, release);
  paths.function_of_handle[telemetry_handle] = function;
  std::set<int> arrived;
  uint64_t      talk = env.cycle + 200;
  int           drops[2] = {}, duplicates[2] = {}, lost_both = 0;
  for (int n = 0; n < numbers; n++) {
    int      seq       = (telemetry_first + n) & 0xFFFF;
    int      lagging   = (n / 30) % 2;
    uint64_t lag       = cycles_of_us(1.0 + (n % 30) * 0.16);
    size_t   length    = 64 + env.rng() % 100;
    bool     any       = false;
    bool     both_lost = n == 45 || n == 100;
    for (int side = 0; side < 2; side++) {
      if (both_lost || env.rng() % 10 == 0) {
        drops[side]++;
        continue;
      }
      any = true;
      uint64_t earliest = talk + env.rng() % 150 + (side == lagging ? lag : 0);
      PathFrame frame{earliest, telemetry_handle, seq, length};
      paths.queue(side ? PATH_B : PATH_A, frame);
      if (env.rng() % 25 == 0) {
        duplicates[side]++;
        paths.queue(side ? PATH_B : PATH_A, frame);
      }
    }
    if (any) arrived.insert(seq);
    else lost_both++;
    talk += cycles_of_us(1.6);
  }
  paths.run_until_idle(2000000);
  settle_recovery(env, function);
  env.finish();

  env.figure("telemetry_numbers", numbers, "numbers");
  env.figure("path_a_drops", drops[0], "frames");
  env.figure("path_b_drops", drops[1], "frames");
  env.figure("path_a_duplicates", duplicates[0], "frames");
  env.figure("path_b_duplicates", duplicates[1], "frames");
  env.figure("lost_on_both_paths", lost_both, "numbers");
  env.figure("telemetry_delivered", static_cast<double>(release.delivered_seqs.size()), "frames");
  env.figure("release_order_checked", static_cast<double>(release.checked), "frames");

  if (env.frer_en) {
    // exactly one copy of every number that arrived, in sequence order
    std::set<int> delivered(release.delivered_seqs.begin(), release.delivered_seqs.end());
    check(delivered.size() == release.delivered_seqs.size(), "a telemetry number left the bridge twice");
    check(delivered == arrived, format("%zu telemetry numbers left, %zu arrived on at least one path",
                                       delivered.size(), arrived.size()));
    for (size_t i = 1; i < release.delivered_seqs.size(); i++) {
      int step = (release.delivered_seqs[i] - release.delivered_seqs[i - 1]) & 0xFFFF;
      check(step >= 1 && step < 0x8000, format("telemetry number %d left after %d", release.delivered_seqs[i],
                                               release.delivered_seqs[i - 1]));
    }
    check(release.checked == release.delivered_seqs.size(), "a telemetry frame escaped the release order check");
    bool wrapped = false;
    for (size_t i = 1; i < release.delivered_seqs.size(); i++)
      wrapped = wrapped || release.delivered_seqs[i] < release.delivered_seqs[i - 1];
    check(wrapped, "the telemetry numbers did not wrap past 65,535");
  } else {
    check(release.delivered_seqs.size() == paths.sent.size(),
          format("without FRER %zu telemetry copies left, expected all %zu", release.delivered_seqs.size(),
                 paths.sent.size()));
  }
  check_recovery(env, function);

  // generation: GEN_SEQ and the numbers the radio ports carried
  std::vector<int> command_numbers;
  for (int i = 0; i < commands; i++)
    command_numbers.push_back(env.frer_en ? static_cast<uint16_t>(command_first + i) : -1);
  if (env.frer_en) {
    uint32_t next = env.read_ok(RBT_FRER_GEN_SEQ(generation)) & 0xFFFFu;
    env.figure("generation_next", next, "");
    check(next == env.model.gen_next[generation], format("GEN_SEQ reads %u, expected %u", next,
                                                         env.model.gen_next[generation]));
  }
  check_numbers(tshark_numbers(env, PATH_A, true), command_numbers, "path A transmit capture");
  check_numbers(tshark_numbers(env, PATH_B, true), command_numbers, "path B transmit capture");
  check_numbers(tshark_numbers(env, PATH_A, false), paths.sent_seqs[0], "path A receive capture");
  check_numbers(tshark_numbers(env, PATH_B, false), paths.sent_seqs[1], "path B receive capture");
  std::vector<int> ground = tshark_numbers(env, GROUND, true);
  check(ground.size() == release.delivered_seqs.size(),
        format("tshark: the ground transmit capture holds %zu frames, %zu telemetry frames left", ground.size(),
               release.delivered_seqs.size()));
  check(std::count(ground.begin(), ground.end(), -1) == static_cast<long>(ground.size()),
        "tshark: a telemetry frame left the ground port with an R-TAG");
  env.figure("tshark_rtags_decoded", static_cast<double>(2 * commands * env.frer_en + paths.sent.size()), "frames");
}

// ----------------------------------------------------------------------------
// frer_recovery
// ----------------------------------------------------------------------------
void test_frer_recovery(Env& env) {
  start(env);
  const int ordered_handle = 62;
  const int vector_handle  = 63;
  const int ordered        = 8;
  const int vector         = 9;
  const uint32_t reset_us  = 60;
  const uint32_t hold_us   = 20;
  stream_insert(env, stream_mac(ordered_handle), RADIO_VID, ordered_handle, 1u << GROUND);
  stream_insert(env, stream_mac(vector_handle), RADIO_VID, vector_handle, 1u << GROUND);
  stream_flip(env);
  setup_recovery(env, ordered_handle, ordered, 8 | RBT_FRER_IN_ORDER, reset_us, hold_us);
  setup_recovery(env, vector_handle, vector, 4, 0, 0);
  env.write_ok(RBT_IRQ_ENABLE, RBT_IRQ_FRER);

  ReleaseCheck release;
  release.attach(env);
  RadioPaths paths(env, release);
  paths.function_of_handle[ordered_handle] = ordered;
  paths.function_of_handle[vector_handle]  = vector;
  auto copy = [&](int port, int handle, int seq) { paths.deliver(port, handle, seq); };
  auto pause_us = [&](double us) { env.run(cycles_of_us(us)); };

  // R9: path A loses 5 and path B lags, the release stage restores 4, 5, 6
  for (int seq : {1, 2, 3, 4, 6, 7}) copy(PATH_A, ordered_handle, seq);
  for (int seq : {1, 2, 3, 4, 5, 6, 7}) copy(PATH_B, ordered_handle, seq);

  // the same loss through vector recovery alone leaves as 4, 6, 5
  for (int seq : {1, 2, 3, 4, 6}) copy(PATH_A, vector_handle, seq);
  for (int seq : {4, 5, 6, 7}) copy(PATH_B, vector_handle, seq);
  // 8 is lost on both paths and leaves the history of 4 unseen
  for (int seq : {9, 10, 11, 12, 13}) copy(PATH_A, vector_handle, seq);

  // 8 lost on both paths: 9 and 10 wait for the hold timeout
  for (int seq : {9, 10}) copy(PATH_A, ordered_handle, seq);
  for (int seq : {9, 10}) copy(PATH_B, ordered_handle, seq);
  pause_us(hold_us + 6);

  // rogue numbers on either side of the window
  copy(PATH_A, ordered_handle, 300);
  copy(PATH_B, ordered_handle, 65000);
  copy(PATH_A, ordered_handle, 11);
  copy(PATH_B, vector_handle, 2000);

  // A tagless frame passes at once and leaves the reset timer running.
  pause_us(20);
  copy(PATH_A, ordered_handle, -1);
  uint32_t irq = env.read_ok(RBT_IRQ_STATUS);
  check(!(irq & RBT_IRQ_FRER), format("IRQ_STATUS 0x%02x shows FRER before any reset timeout", irq));
  pause_us(reset_us + 10);
  irq = env.read_ok(RBT_IRQ_STATUS);
  if (env.frer_en) {
    check(irq & RBT_IRQ_FRER, format("IRQ_STATUS 0x%02x without FRER after the reset timeout", irq));
    check(env.top_irq(), "o_irq low with the FRER event enabled and set");
    env.write_ok(RBT_IRQ_STATUS, RBT_IRQ_FRER);
  }
  check_recovery(env, ordered);

  // after the reset TakeAny accepts a number far from the last one
  for (int seq : {500, 501}) copy(PATH_A, ordered_handle, seq);
  for (int seq : {500, 501, 502}) copy(PATH_B, ordered_handle, seq);

  // A write of RCV_CFG resets the function without an interrupt. The first
  // one meets 502 still in the event pipeline (see the vector case below),
  // the second comes when the pipeline is empty.
  frer_write(env, RBT_FRER_RCV_CFG(ordered), 8 | RBT_FRER_IN_ORDER);
  env.run(400);
  check_recovery(env, ordered, true);
  frer_write(env, RBT_FRER_RCV_CFG(ordered), 8 | RBT_FRER_IN_ORDER);
  check_recovery(env, ordered);
  copy(PATH_B, ordered_handle, 30000);
  copy(PATH_A, ordered_handle, 30000);
  irq = env.read_ok(RBT_IRQ_STATUS);
  check(!(irq & RBT_IRQ_FRER), format("IRQ_STATUS 0x%02x shows FRER after a write of RCV_CFG", irq));

  // A write of RCV_CFG meets a frame still in the event pipeline. Either
  // order is allowed, but the frame counts as passed and the reset counts,
  // and the reset leaves TakeAny set unless the frame came after it.
  copy(PATH_A, vector_handle, 14);
  frer_write(env, RBT_FRER_RCV_CFG(vector), 4);

  settle_recovery(env, ordered);
  env.finish();
  env.figure("release_order_checked", static_cast<double>(release.checked), "frames");
  check_recovery(env, ordered);
  check_recovery(env, vector, true);

  // the numbers as they left, tagless as -1
  std::map<int, std::vector<int>> want;
  if (env.frer_en) {
    want[ordered] = {1, 2, 3, 4, 5, 6, 7, 9, 10, 11, -1, 500, 501, 502, 30000};
    want[vector]  = {1, 2, 3, 4, 6, 5, 7, 9, 10, 11, 12, 13, 14};
  } else {
    want[ordered] = {1, 2, 3, 4, 6, 7, 1, 2, 3, 4, 5, 6, 7, 9, 10, 9, 10, 300, 65000, 11, -1,
                     500, 501, 500, 501, 502, 30000, 30000};
    want[vector]  = {1, 2, 3, 4, 6, 4, 5, 6, 7, 9, 10, 11, 12, 13, 2000, 14};
  }
  for (int function : {ordered, vector}) {
    std::string seen_text, want_text;
    for (int seq : release.delivered_by_function[function]) seen_text += format(" %d", seq);
    for (int seq : want[function]) want_text += format(" %d", seq);
    std::printf("function %d numbers at the ground port:%s\n", function, seen_text.c_str());
    check(release.delivered_by_function[function] == want[function],
          format("function %d left the ground port as%s, expected%s", function, seen_text.c_str(),
                 want_text.c_str()));
  }
}

// ----------------------------------------------------------------------------
// frer_buffer_refusal
// ----------------------------------------------------------------------------
// Review R2: a copy refused by the buffer at START must not reach recovery,
// so the copy of the same number on the other path still leaves.
void test_frer_buffer_refusal(Env& env) {
  start(env);
  const int handle      = 64;
  const int fill_handle = 65;
  const int function    = 10;
  const int cls         = TELEMETRY_PCP;
  const uint32_t shared = 26;
  stream_insert(env, stream_mac(handle), RADIO_VID, handle, 1u << GROUND);
  stream_insert(env, stream_mac(fill_handle), RADIO_VID, fill_handle, 1u << GROUND);
  stream_flip(env);
  env.write_ok(RBT_BUF_CTRL, 0);
  env.write_ok(RBT_BUF_CELL_SHARED_MAX(cls), shared);
  setup_recovery(env, handle, function, 8 | RBT_FRER_IN_ORDER, 0, 0);

  ReleaseCheck release;
  release.attach(env);
  RadioPaths paths(env, release);
  paths.function_of_handle[handle] = function;
  auto copy = [&](int port, int seq) { paths.deliver(port, handle, seq); };

  for (int seq : {1, 2, 3}) {
    copy(PATH_A, seq);
    copy(PATH_B, seq);
  }
  env.run_until([&] { return env.scoreboard.pending_required() == 0; }, 100000, "numbers 1 to 3 to leave");

  // Four 500-byte frames of the class wait behind a stopped ground port and
  // hold 16 cells, so a further frame cannot reserve 12 more within 26.
  env.tx[GROUND].stopped = true;
  for (int i = 0; i < 4; i++) {
    FrameSpec spec;
    spec.da     = stream_mac(fill_handle);
    spec.sa     = 0x020000000000ull | 0x99;
    spec.vid    = RADIO_VID;
    spec.pcp    = TELEMETRY_PCP;
    spec.length = 504;
    env.send(1, spec);
  }
  env.run_until([&] { return env.traffic_idle(); }, 100000, "fill frames to enter");
  env.run(200);
  uint32_t used = env.read_ok(RBT_BUF_CELLS_USED(cls));
  env.figure("class_cells_used_before_refusal", used, "cells");
  check(used == 16, format("CELLS_USED of class %d reads %u with four 500-byte frames held, expected 16", cls, used));

  // path A's copy of 4 is refused by the buffer
  paths.queue(PATH_A, PathFrame{env.cycle, handle, 4, 80, true});
  paths.run_until_idle(100000);
  env.run(300);
  uint32_t drops = env.read_ok(RBT_BUF_CLASS_DROPS(cls));
  env.figure("class_drops_after_path_a", drops, "frames");
  check(drops == 1, format("CLASS_DROPS of class %d reads %u after path A's copy of 4, expected 1", cls, drops));

  // the class drains, then path B's copy of 4 must leave
  env.tx[GROUND].stopped = false;
  env.run_until([&] { return env.read_ok(RBT_BUF_CELLS_USED(cls)) == 0; }, 200000, "the class to drain");
  copy(PATH_B, 4);
  for (int seq : {5, 6}) {
    copy(PATH_A, seq);
    copy(PATH_B, seq);
  }
  env.finish();

  bool four_left = std::count(release.delivered_seqs.begin(), release.delivered_seqs.end(), 4) == 1;
  env.figure("number_4_copies_delivered",
             static_cast<double>(std::count(release.delivered_seqs.begin(), release.delivered_seqs.end(), 4)),
             "frames");
  check(four_left, "path B's copy of number 4 did not leave after path A's copy was refused by the buffer");
  check_recovery(env, function);
  drops = env.read_ok(RBT_BUF_CLASS_DROPS(cls));
  check(drops == 1, format("CLASS_DROPS of class %d reads %u at the end, expected 1", cls, drops));
}

}  // namespace tb
