// ============================================================================
// tb_frame.cpp : Ethernet frame type and header helpers
// ============================================================================
#include "tb_frame.h"

#include <cstdio>

namespace tb {

static uint16_t get16(const Bytes& bytes, size_t offset) {
  if (offset + 2 > bytes.size()) return 0;
  return static_cast<uint16_t>((bytes[offset] << 8) | bytes[offset + 1]);
}

static void put16(Bytes& bytes, size_t offset, uint16_t value) {
  bytes[offset]     = static_cast<uint8_t>(value >> 8);
  bytes[offset + 1] = static_cast<uint8_t>(value);
}

void put_mac(Bytes& bytes, size_t offset, uint64_t mac) {
  for (int i = 0; i < 6; i++) bytes[offset + i] = static_cast<uint8_t>(mac >> (40 - 8 * i));
}

uint64_t get_mac(const Bytes& bytes, size_t offset) {
  uint64_t mac = 0;
  for (int i = 0; i < 6 && offset + i < bytes.size(); i++) mac = (mac << 8) | bytes[offset + i];
  return mac;
}

// ----------------------------------------------------------------------------
// Build
// ----------------------------------------------------------------------------
Bytes build_frame(const FrameSpec& spec) {
  Bytes bytes(12, 0);
  put_mac(bytes, 0, spec.da);
  put_mac(bytes, 6, spec.sa);

  if (spec.vid >= 0) {
    uint16_t tci = static_cast<uint16_t>(((spec.pcp & 7) << 13) | (spec.dei ? 0x1000 : 0) |
                                         (spec.vid & 0xFFF));
    bytes.resize(bytes.size() + 4);
    put16(bytes, bytes.size() - 4, TPID_CTAG);
    put16(bytes, bytes.size() - 2, tci);
  }
  if (spec.seq >= 0) {
    bytes.resize(bytes.size() + 6);
    put16(bytes, bytes.size() - 6, ETYPE_RTAG);
    put16(bytes, bytes.size() - 4, 0);
    put16(bytes, bytes.size() - 2, static_cast<uint16_t>(spec.seq));
  }
  bytes.resize(bytes.size() + 2);
  put16(bytes, bytes.size() - 2, spec.etype);

  // payload: magic, id, then a pattern seeded by the id
  size_t payload = bytes.size();
  size_t length  = spec.length > payload + 6 ? spec.length : payload + 6;
  bytes.resize(length);
  uint32_t state = spec.id * 2654435761u + 12345u;
  for (size_t i = payload; i < length; i++) {
    state = state * 1103515245u + 12345u;
    bytes[i] = static_cast<uint8_t>(state >> 16);
  }
  put16(bytes, payload, ID_MAGIC);
  stamp_id(bytes, spec.id);
  return bytes;
}

// ----------------------------------------------------------------------------
// Parse
// ----------------------------------------------------------------------------
Header parse_header(const Bytes& bytes) {
  Header header;
  header.da = get_mac(bytes, 0);
  header.sa = get_mac(bytes, 6);
  size_t offset = 12;
  if (get16(bytes, offset) == TPID_CTAG) {
    uint16_t tci  = get16(bytes, offset + 2);
    header.tagged = true;
    header.pcp    = static_cast<uint8_t>(tci >> 13);
    header.dei    = (tci >> 12) & 1;
    header.vid    = tci & 0xFFF;
    offset += 4;
  }
  if (get16(bytes, offset) == ETYPE_RTAG) {
    header.rtag = true;
    header.seq  = get16(bytes, offset + 4);
    offset += 6;
  }
  header.ether_offset = offset;
  return header;
}

bool find_id(const Bytes& bytes, uint32_t& id) {
  Header header  = parse_header(bytes);
  size_t payload = header.ether_offset + 2;
  if (payload + 6 > bytes.size() || get16(bytes, payload) != ID_MAGIC) return false;
  id = (uint32_t(bytes[payload + 2]) << 24) | (uint32_t(bytes[payload + 3]) << 16) |
       (uint32_t(bytes[payload + 4]) << 8) | bytes[payload + 5];
  return true;
}

void stamp_id(Bytes& bytes, uint32_t id) {
  Header header  = parse_header(bytes);
  size_t payload = header.ether_offset + 2;
  if (payload + 6 > bytes.size() || get16(bytes, payload) != ID_MAGIC) return;
  for (int i = 0; i < 4; i++) bytes[payload + 2 + i] = static_cast<uint8_t>(id >> (24 - 8 * i));
}

std::string hex_bytes(const Bytes& bytes, size_t from, size_t count) {
  std::string text;
  char        item[4];
  for (size_t i = from; i < bytes.size() && i < from + count; i++) {
    std::snprintf(item, sizeof item, "%02x", bytes[i]);
    text += item;
  }
  return text;
}

}  // namespace tb
