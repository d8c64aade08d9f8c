// ============================================================================
// tb_frame.h : Ethernet frame type and header helpers
// ============================================================================
#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr uint16_t TPID_CTAG     = 0x8100;
constexpr uint16_t ETYPE_RTAG    = 0xF1C1;
constexpr uint16_t ETYPE_TEST    = 0x88B5;
constexpr uint16_t ID_MAGIC      = 0x5242;
constexpr size_t   MIN_FRAME     = 60;
constexpr size_t   MAX_STORED    = 1518;
constexpr size_t   WIRE_OVERHEAD = 24;

using Bytes = std::vector<uint8_t>;

// Malformed tkeep patterns the receive model can present
enum class KeepFault { none, short_middle, gap_last, zero_last };

struct Frame {
  Bytes     bytes;
  bool      fcs_error  = false;
  KeepFault keep_fault = KeepFault::none;
  uint32_t  id         = 0;
  uint64_t  first_cycle = 0;
  uint64_t  last_cycle  = 0;
  // receive frames only: the cycle each beat was accepted
  std::vector<uint64_t> beat_cycles;
};

struct Header {
  uint64_t da           = 0;
  uint64_t sa           = 0;
  bool     tagged       = false;
  uint8_t  pcp          = 0;
  bool     dei          = false;
  uint16_t vid          = 0;
  bool     rtag         = false;
  uint16_t seq          = 0;
  size_t   ether_offset = 12;
};

// ----------------------------------------------------------------------------
// Building and parsing
// ----------------------------------------------------------------------------
struct FrameSpec {
  uint64_t da      = 0x0200000000FFull;
  uint64_t sa      = 0x020000000001ull;
  int      vid     = -1;
  int      pcp     = 0;
  bool     dei     = false;
  int      seq     = -1;
  uint16_t etype   = ETYPE_TEST;
  size_t   length  = 64;
  uint32_t id      = 0;
};

Bytes    build_frame(const FrameSpec& spec);
Header   parse_header(const Bytes& bytes);
bool     find_id(const Bytes& bytes, uint32_t& id);
void     stamp_id(Bytes& bytes, uint32_t id);
void     put_mac(Bytes& bytes, size_t offset, uint64_t mac);
uint64_t get_mac(const Bytes& bytes, size_t offset);
std::string hex_bytes(const Bytes& bytes, size_t from, size_t count);

}  // namespace tb
