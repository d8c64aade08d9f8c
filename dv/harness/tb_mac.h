// ============================================================================
// tb_mac.h : MAC client models and time unit
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "tb_common.h"
#include "tb_frame.h"

namespace tb {

struct Beat {
  bool     valid = false;
  uint64_t data  = 0;
  uint8_t  keep  = 0;
  bool     last  = false;
  bool     user  = false;
};

// ----------------------------------------------------------------------------
// Receive MAC: line-rate pacing, optional gaps, drops a frame cut by reset
// ----------------------------------------------------------------------------
class RxMac {
 public:
  void setup(int port, uint64_t seed);
  void send(const Frame& frame) { queue_.push_back(frame); }
  bool idle() const { return queue_.empty() && !active_; }
  size_t queued() const { return queue_.size() + (active_ ? 1 : 0); }

  Beat drive(uint64_t now);
  bool advance(bool accepted, uint64_t now, uint64_t cycle, Frame& done);
  void cut();
  void clear() { queue_.clear(); }

  int      frame_gap_percent = 0;
  int      beat_gap_percent  = 0;
  uint64_t extra_gap_bytes   = 0;
  uint64_t frames_cut        = 0;

 private:
  void start_frame(uint64_t now);

  int                port_       = 0;
  uint64_t           byte_units_ = UNITS_PER_BYTE_10;
  std::deque<Frame>  queue_;
  bool               active_     = false;
  Frame              current_;
  std::vector<Beat>  beats_;
  size_t             beat_       = 0;
  uint64_t           start_      = 0;
  uint64_t           next_frame_ = 0;
  uint64_t           jitter_     = 0;
  std::mt19937_64    rng_;
};

// ----------------------------------------------------------------------------
// Transmit MAC with a simple merge sublayer: one wire per port shared by the
// two channels, checks the client rules and collects frames
// ----------------------------------------------------------------------------
struct TxCollected {
  int   port    = 0;
  bool  express = true;
  Frame frame;
};

class TxMac {
 public:
  void setup(int port, bool preempt_en, uint64_t seed);
  void drive(uint64_t now, bool hold, bool& ready_express, bool& ready_preempt);
  void sample(int channel, const Beat& beat, bool ready, uint64_t now, uint64_t cycle,
              std::vector<TxCollected>& out);
  void cut();
  bool idle() const { return !channel_[0].in_frame && !channel_[1].in_frame; }

  int      backpressure_percent = 0;
  bool     stopped              = false;
  bool     paced                = true;
  bool     preempting           = true;
  uint64_t frames_cut           = 0;
  uint64_t preemptions          = 0;

  // merge statistics
  uint64_t hold_preemptions     = 0;
  uint64_t frames_resumed       = 0;
  uint64_t fragments_max        = 0;
  uint64_t fragment_min         = ~0ull;
  uint64_t pause_max            = 0;
  uint64_t express_wait_max     = 0;

  // An express frame waits at most one minimum fragment and the gap after it.
  static constexpr uint64_t MIN_FRAGMENT = 64;

 private:
  struct Channel {
    bool     in_frame   = false;
    bool     stalled    = false;
    bool     last_valid = false;
    Beat     held;
    Frame    frame;
  };

  void preempt(uint64_t now);

  int             port_       = 0;
  bool            preempt_en_ = true;
  uint64_t        byte_units_ = UNITS_PER_BYTE_10;
  uint64_t        wire_       = 0;
  int             owner_      = -1;
  bool            paused_     = false;
  bool            hold_       = false;
  uint64_t        hold_since_ = 0;
  uint64_t        fragment_   = 0;
  uint64_t        fragments_  = 0;
  uint64_t        paused_at_  = 0;
  uint64_t        waiting_at_ = 0;
  bool            waiting_    = false;
  Channel         channel_[2];
  std::mt19937_64 rng_;
};

// ----------------------------------------------------------------------------
// Time unit: about 2.083 ns per cycle, can step and move
// ----------------------------------------------------------------------------
class TimeUnit {
 public:
  explicit TimeUnit(uint64_t start_ns = 1000000000ull) : units_(start_ns * 3000), sampled_(start_ns) {}
  uint64_t ns() const { return units_ / 3000; }
  uint64_t units() const { return units_; }
  void     advance() {
    sampled_ = ns();
    units_ += UNITS_PER_CYCLE;
  }
  void     step(int64_t delta_ns) { units_ += static_cast<uint64_t>(delta_ns * 3000); }

  // the time sampled in the last cycle, and the advance of the next sample
  uint64_t last_sample() const { return sampled_; }
  int64_t  next_advance() const { return static_cast<int64_t>(ns() - sampled_); }
  // The next sample lies advance_ns after the last one on a whole ns, so
  // the next advance of 3 ns comes twelve cycles later.
  void     move(int64_t advance_ns) { units_ = (sampled_ + static_cast<uint64_t>(advance_ns)) * 3000; }
  // Jumps ahead by a phase correction in units and keeps the phase it lands on.
  void     correct(uint64_t units) { units_ += units; }

 private:
  uint64_t units_;
  uint64_t sampled_;
};

}  // namespace tb
