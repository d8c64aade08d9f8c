// ============================================================================
// tb_paced.h : frame pacing and register helpers for model-timed tests
// ============================================================================
#pragma once

#include <array>
#include <cstdint>

#include "rbt_regs.h"
#include "tb_env.h"

namespace tb {

// ----------------------------------------------------------------------------
// Paced sender
// ----------------------------------------------------------------------------
// Sends one frame at a time per port on an idle line, so the cycle of every
// beat is known before the frame starts. The receive MACs of the paced ports
// must run without random gaps.
class PacedSender {
 public:
  explicit PacedSender(Env& env) : env_(env) {}

  bool ready(int port) const {
    return env_.rx[port].idle() && env_.cycle * UNITS_PER_CYCLE >= free_units_[port];
  }

  uint64_t beat_cycle(int port, size_t beat) const {
    uint64_t units = env_.cycle * UNITS_PER_CYCLE + 8 * beat * byte_units(port);
    return (units + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE;
  }

  uint64_t end_cycle(int port, size_t length) const { return beat_cycle(port, (length + 7) / 8 - 1); }

  uint32_t send(int port, const FrameSpec& spec) {
    size_t length     = build_frame(spec).size();
    free_units_[port] = env_.cycle * UNITS_PER_CYCLE +
                        (std::max<size_t>(length, MIN_FRAME) + WIRE_OVERHEAD) * byte_units(port);
    return env_.send(port, spec);
  }

 private:
  Env&                                 env_;
  std::array<uint64_t, NUM_PORTS>      free_units_{};
};

// ----------------------------------------------------------------------------
// Stream table
// ----------------------------------------------------------------------------
inline void stream_insert(Env& env, uint64_t da, int vid, int handle, uint8_t mask) {
  env.write_ok(RBT_ST_KEY_LO, static_cast<uint32_t>(da));
  env.write_ok(RBT_ST_KEY_HI, RBT_ST_KEY_HI_VAL(da >> 32, vid, RBT_ST_KIND_DA));
  env.write_ok(RBT_ST_ENTRY, RBT_ST_ENTRY_VAL(handle, mask));
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_INSERT);
  uint32_t result = RBT_ST_RESULT(env.read_ok(RBT_ST_CMD_STATUS));
  if (result != RBT_ST_OK) throw Failure(format("stream table insert of handle %d gave result %u", handle, result));
}

inline void stream_flip(Env& env) {
  env.write_ok(RBT_ST_CMD, RBT_ST_CMD_FLIP);
  env.run_until([&] { return !(env.read_ok(RBT_ST_CMD_STATUS) & RBT_ST_STATUS_BUSY); }, 200000,
                "stream table copy after FLIP");
}

inline uint64_t stream_mac(int index) { return 0x02AA00000000ull | static_cast<uint64_t>(index); }

}  // namespace tb
