// ============================================================================
// tb_env.h : top-level test environment around rbt_top
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_frame.h"
#include "tb_mac.h"
#include "tb_model.h"
#include "tb_pcap.h"
#include "tb_scoreboard.h"

class Vrbt_top;
class VerilatedContext;

namespace tb {

enum Resp { RESP_OKAY = 0, RESP_SLVERR = 2 };

struct Options {
  std::string test;
  std::string variant    = "full";
  std::string out_dir    = ".";
  std::string cases_dir  = "dv/tests/cases";
  uint64_t    seed       = 1;
  uint64_t    max_cycles = 0;
  bool        pcap       = true;
  bool        trace      = false;
  uint64_t    length     = 0;
  bool        store_only = false;
  bool        tx_unpaced = false;
};

// ----------------------------------------------------------------------------
// AXI4-Lite master
// ----------------------------------------------------------------------------
struct AxiLite {
  bool     write_busy = false;
  bool     aw_done    = false;
  bool     w_done     = false;
  uint32_t write_addr = 0;
  uint32_t write_data = 0;
  uint8_t  write_strb = 0xF;
  int      write_resp = 0;
  bool     write_done = false;

  bool     read_busy  = false;
  bool     ar_done    = false;
  uint32_t read_addr  = 0;
  uint32_t read_data  = 0;
  int      read_resp  = 0;
  bool     read_done  = false;

  uint64_t accesses   = 0;
};

// ----------------------------------------------------------------------------
// Environment
// ----------------------------------------------------------------------------
class Env {
 public:
  explicit Env(const Options& options, int argc, char** argv);
  ~Env();

  // clock and reset
  void     tick();
  void     run(uint64_t cycles);
  void     run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void     set_reset(bool asserted);
  uint64_t wait_init();
  void     reset(int cycles = 16);
  void     move_time(int64_t advance_ns);

  // registers
  void     start_write(uint32_t address, uint32_t data, uint8_t strobes = 0xF);
  void     start_read(uint32_t address);
  int      finish_write();
  uint32_t finish_read(int* resp = nullptr);
  int      write(uint32_t address, uint32_t data, uint8_t strobes = 0xF);
  uint32_t read(uint32_t address, int* resp = nullptr);
  void     write_ok(uint32_t address, uint32_t data);
  uint32_t read_ok(uint32_t address);
  uint64_t read64(uint32_t low_address);

  // traffic
  uint32_t send(int port, Frame frame);
  uint32_t send(int port, const FrameSpec& spec);
  bool     traffic_idle() const;
  void     drain(uint64_t limit);
  void     finish();

  bool top_irq() const;

  // pcap captures, flushed so that other tools can read them mid-test
  std::string capture_path(int port, bool transmit) const;
  void        flush_captures();

  // reporting
  void figure(const std::string& name, double value, const char* unit);

  Options          options;
  Vrbt_top*        top = nullptr;
  VerilatedContext* context = nullptr;
  std::mt19937_64  rng;
  uint64_t         cycle = 0;
  bool             frer_en;
  bool             preempt_en;

  std::array<RxMac, NUM_PORTS> rx;
  std::array<TxMac, NUM_PORTS> tx;
  TimeUnit                     time;
  AxiLite                      axil;
  BridgeModel                  model;
  Scoreboard                   scoreboard;

  uint8_t  droppable_classes = 0;
  bool     forbid_rx_stall   = false;
  bool     gate_lists_used   = false;
  std::array<uint64_t, NUM_PORTS> rx_stall_cycles{};
  bool     in_reset          = false;
  bool     initializing      = false;
  uint64_t init_cycles       = 0;
  uint64_t last_tx_cycle     = 0;
  uint64_t frames_sent       = 0;
  std::function<void(int, const Frame&)> on_rx_hook;
  std::function<void(const TxCollected&)> on_tx_hook;
  // called at the start of every cycle, also inside register accesses
  std::function<void()>                  on_cycle_hook;
  GateChecker                            gate_checker{model.sched};

 private:
  void on_rx_frame(int port, const Frame& frame);
  void on_tx_frame(const TxCollected& collected);
  void check_reset_outputs();

  uint32_t next_id_ = 1;
  uint64_t reset_cycles_ = 0;
  std::array<std::unique_ptr<PcapWriter>, NUM_PORTS> pcap_rx_;
  std::array<std::unique_ptr<PcapWriter>, NUM_PORTS> pcap_tx_;
};

}  // namespace tb
