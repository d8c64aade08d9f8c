// ============================================================================
// tb_mac.cpp : MAC client models and time unit
// ============================================================================
#include "tb_mac.h"

#include <algorithm>

namespace tb {

// ----------------------------------------------------------------------------
// Receive
// ----------------------------------------------------------------------------
void RxMac::setup(int port, uint64_t seed) {
  port_       = port;
  byte_units_ = byte_units(port);
  rng_.seed(seed * 1000003ull + static_cast<uint64_t>(port));
}

void RxMac::start_frame(uint64_t now) {
  current_ = queue_.front();
  queue_.pop_front();
  active_ = true;
  beat_   = 0;
  jitter_ = 0;
  beats_.clear();

  // A frame that follows its predecessor without a pause keeps the exact wire
  // schedule. Starting it on the cycle grid would lose up to a cycle per frame,
  // 0.6% of line rate at 64 bytes.
  start_ = now - next_frame_ < UNITS_PER_CYCLE ? next_frame_ : now;

  const Bytes& bytes = current_.bytes;
  for (size_t offset = 0; offset < bytes.size(); offset += 8) {
    Beat   beat;
    size_t count = std::min<size_t>(8, bytes.size() - offset);
    beat.valid   = true;
    for (size_t i = 0; i < count; i++) beat.data |= uint64_t(bytes[offset + i]) << (8 * i);
    beat.keep = static_cast<uint8_t>((1u << count) - 1);
    beats_.push_back(beat);
  }

  // malformed tkeep
  switch (current_.keep_fault) {
    case KeepFault::short_middle:
      if (beats_.size() > 1) beats_[beats_.size() / 2].keep = 0x7F;
      break;
    case KeepFault::gap_last:
      beats_.back().keep = beats_.back().keep == 1 ? 0x02 : static_cast<uint8_t>(beats_.back().keep & ~0x02);
      break;
    case KeepFault::zero_last: {
      Beat empty;
      empty.valid = true;
      beats_.push_back(empty);
      break;
    }
    case KeepFault::none:
      break;
  }
  beats_.back().last = true;
  beats_.back().user = current_.fcs_error;

  // wire time of this frame, FCS, preamble and gap included
  uint64_t gap = extra_gap_bytes;
  if (frame_gap_percent && static_cast<int>(rng_() % 100) < frame_gap_percent) gap += 8 + rng_() % 512;
  next_frame_ = start_ + (std::max<size_t>(bytes.size(), MIN_FRAME) + WIRE_OVERHEAD + gap) * byte_units_;
}

Beat RxMac::drive(uint64_t now) {
  if (!active_ && !queue_.empty() && now >= next_frame_) start_frame(now);
  if (!active_) return Beat{};
  if (now < start_ + 8 * beat_ * byte_units_ + jitter_) return Beat{};
  return beats_[beat_];
}

bool RxMac::advance(bool accepted, uint64_t now, uint64_t cycle, Frame& done) {
  if (!active_ || !accepted) return false;

  // A stall longer than one beat moves the rest of the frame later.
  uint64_t planned = start_ + 8 * beat_ * byte_units_;
  if (now > planned + 8 * byte_units_) {
    uint64_t late = now - planned - 8 * byte_units_;
    start_ += late;
    next_frame_ += late;
  }
  if (beat_ == 0) current_.first_cycle = cycle;
  current_.beat_cycles.push_back(cycle);
  beat_++;
  // Within a frame a beat may be late by up to one beat time, and the frame
  // keeps its line-rate schedule (Interface Specification, section 3.1).
  jitter_ = 0;
  if (beat_gap_percent && beat_ < beats_.size() && static_cast<int>(rng_() % 100) < beat_gap_percent)
    jitter_ = 1 + rng_() % (8 * byte_units_);
  if (beat_ < beats_.size()) return false;

  current_.last_cycle = cycle;
  active_             = false;
  done                = current_;
  return true;
}

void RxMac::cut() {
  if (active_ && beat_ > 0) frames_cut++;
  if (active_ && beat_ == 0) queue_.push_front(current_);
  active_     = false;
  next_frame_ = 0;
}

// ----------------------------------------------------------------------------
// Transmit
// ----------------------------------------------------------------------------
void TxMac::setup(int port, bool preempt_en, uint64_t seed) {
  port_       = port;
  preempt_en_ = preempt_en;
  byte_units_ = byte_units(port);
  rng_.seed(seed * 7919ull + 77ull + static_cast<uint64_t>(port));
}

void TxMac::preempt(uint64_t now) {
  owner_  = -1;
  paused_ = true;
  preemptions++;
  fragments_++;
  fragment_min = std::min(fragment_min, fragment_);
  fragment_    = 0;
  paused_at_   = now;
  wire_ += (4 + 20) * byte_units_;
}

void TxMac::drive(uint64_t now, bool hold, bool& ready_express, bool& ready_preempt) {
  ready_express = false;
  ready_preempt = false;
  if (hold && !hold_) hold_since_ = now;
  hold_ = hold;
  if (stopped || (paced && now < wire_)) return;
  if (backpressure_percent && static_cast<int>(rng_() % 100) < backpressure_percent) return;

  // A waiting express frame or hold ends the preemptable fragment once it
  // holds the minimum fragment. The fragment end and the resume cost a gap.
  if (owner_ == 1 && preempting && fragment_ >= MIN_FRAGMENT && (channel_[0].last_valid || hold)) {
    if (!channel_[0].last_valid) hold_preemptions++;
    preempt(now);
    if (paced && now < wire_) return;
  }

  // An idle wire goes to express first. Preemptable frames neither start nor
  // resume while hold is high.
  if (owner_ == 0) {
    ready_express = true;
  } else if (owner_ == 1) {
    ready_preempt = true;
  } else if (channel_[0].last_valid || !channel_[1].last_valid || hold || !preempt_en_) {
    ready_express = true;
  } else {
    ready_preempt = true;
    if (paused_) {
      owner_    = 1;
      paused_   = false;
      pause_max = std::max(pause_max, now - paused_at_);
    }
  }
}

void TxMac::sample(int index, const Beat& beat, bool ready, uint64_t now, uint64_t cycle,
                   std::vector<TxCollected>& out) {
  Channel&    channel = channel_[index];
  const char* name    = index == 0 ? "express" : "preemptable";

  // handshake rules
  if (channel.stalled) {
    if (!beat.valid)
      throw Failure(format("port %d %s: tvalid dropped before the beat was accepted", port_, name));
    if (beat.data != channel.held.data || beat.keep != channel.held.keep || beat.last != channel.held.last ||
        beat.user != channel.held.user)
      throw Failure(format("port %d %s: beat changed while stalled", port_, name));
  }
  if (channel.in_frame && !beat.valid)
    throw Failure(format("port %d %s: tvalid gap inside a frame after %zu bytes", port_, name,
                         channel.frame.bytes.size()));
  if (index == 1 && !preempt_en_ && beat.valid)
    throw Failure(format("port %d: preemptable channel active in a build without preemption", port_));
  channel.last_valid = beat.valid;
  channel.stalled    = beat.valid && !ready;
  channel.held       = beat;

  // express wait behind a preemptable fragment
  if (index == 0 && beat.valid && !channel.in_frame) {
    if (!waiting_) waiting_at_ = now;
    waiting_ = true;
    if (ready) {
      uint64_t wait = now - waiting_at_;
      express_wait_max = std::max(express_wait_max, wait);
      waiting_ = false;
    }
  }
  if (!beat.valid || !ready) return;

  // Preemptable bytes inside an express window, once the fragment in flight
  // has reached its minimum and its beat is out
  if (index == 1 && hold_ && preempting && paced &&
      now > hold_since_ + (MIN_FRAGMENT + 16) * byte_units_ + 2 * UNITS_PER_CYCLE && fragment_ >= MIN_FRAGMENT)
    throw Failure(format("port %d: preemptable beat %zu bytes into its frame while o_mm_hold has been high for "
                         "%llu ns (express window overrun)",
                         port_, channel.frame.bytes.size(), (unsigned long long)((now - hold_since_) / 3000)));

  // tkeep rules
  if (!beat.last && beat.keep != 0xFF)
    throw Failure(format("port %d %s: tkeep 0x%02x before the last beat", port_, name, beat.keep));
  if (beat.last && (beat.keep == 0 || (beat.keep & (beat.keep + 1)) != 0))
    throw Failure(format("port %d %s: last-beat tkeep 0x%02x not contiguous from bit 0", port_, name, beat.keep));

  // collect
  if (!channel.in_frame) {
    channel.frame             = Frame{};
    channel.frame.first_cycle = cycle;
    channel.in_frame          = true;
    owner_                    = index;
    if (index == 1) {
      fragment_  = 0;
      fragments_ = 0;
    }
  }
  int count = __builtin_popcount(beat.keep);
  if (index == 1) fragment_ += static_cast<uint64_t>(count);
  for (int i = 0; i < count; i++) channel.frame.bytes.push_back(static_cast<uint8_t>(beat.data >> (8 * i)));
  wire_ = std::max(wire_, now > 8 * byte_units_ ? now - 8 * byte_units_ : 0) + count * byte_units_;
  if (!beat.last) return;

  size_t length = channel.frame.bytes.size();
  if (length < MIN_FRAME && !beat.user)
    throw Failure(format("port %d %s: frame of %zu bytes sent without padding", port_, name, length));
  wire_ += ((length < MIN_FRAME ? MIN_FRAME - length : 0) + WIRE_OVERHEAD) * byte_units_;
  channel.frame.fcs_error  = beat.user;
  channel.frame.last_cycle = cycle;
  channel.in_frame         = false;
  owner_                   = -1;
  if (index == 1 && fragments_) {
    frames_resumed++;
    fragments_max = std::max(fragments_max, fragments_ + 1);
  }
  out.push_back(TxCollected{port_, index == 0, channel.frame});
}

void TxMac::cut() {
  for (auto& channel : channel_) {
    if (channel.in_frame) frames_cut++;
    channel = Channel{};
  }
  owner_     = -1;
  paused_    = false;
  wire_      = 0;
  fragment_  = 0;
  fragments_ = 0;
  waiting_   = false;
}

}  // namespace tb
