// ============================================================================
// tb_model.cpp : transaction-level model of the bridge
// ============================================================================
#include "tb_model.h"

#include <algorithm>

#include "rbt_regs.h"

namespace tb {

const char* rx_error_name(RxError error) {
  switch (error) {
    case RxError::none:     return "none";
    case RxError::fcs:      return "FCS";
    case RxError::runt:     return "runt";
    case RxError::oversize: return "oversize";
    case RxError::keep:     return "malformed tkeep";
  }
  return "?";
}

BridgeModel::BridgeModel(bool frer, bool preempt) : frer_en(frer), preempt_en(preempt) { reset(); }

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
void BridgeModel::reset() {
  for (int p = 0; p < NUM_PORTS; p++) {
    port_cfg[p]         = 0xFF0001u;
    pcp_map[p]          = 0xFAC688u;
    untag[p]            = 0x10001u;
    class_pcp_map[p]    = 0xFAC688u;
    express_map[p]      = 0xFFu;
    port_be_class[p]    = 0;
    reserved_classes[p] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) qmax_sdu[p][c] = 1518;
  }
  for (int c = 0; c < NUM_CLASSES; c++) {
    cell_reserved[c]   = 0;
    cell_shared_max[c] = 2048;
    node_reserved[c]   = 0;
    node_shared_max[c] = 4096;
  }
  buf_ctrl = RBT_BUF_CUT_THROUGH_EN;
  active.clear();
  shadow.clear();
  key_lo = key_hi = entry = last_result = 0;
  counters = {};
  filters_enabled_.clear();
  frer_sel_.clear();
  gen_next = {};
  admitted_ports = {};
}

// ----------------------------------------------------------------------------
// Register writes (only those answered OKAY)
// ----------------------------------------------------------------------------
void BridgeModel::on_write(uint32_t address, uint32_t data) {
  uint32_t window = address & 0xF0000u;
  uint32_t offset = address & 0x0FFFFu;

  switch (window) {
    case RBT_INGRESS_BASE:
      if (offset < 0x200 && (offset & 0x3F) == 0x00) port_cfg[offset >> 6] = data & 0xFF7FFFu;
      else if (offset < 0x200 && (offset & 0x3F) == 0x04) pcp_map[offset >> 6] = data & 0xFFFFFFu;
      else if (address == RBT_ST_KEY_LO) key_lo = data;
      else if (address == RBT_ST_KEY_HI) key_hi = data & 0x8FFFFFFFu;
      else if (address == RBT_ST_ENTRY) entry = data & 0xFF03FFu;
      else if (address == RBT_ST_CMD) table_command(data);
      break;

    case RBT_PSFP_BASE:
      if (offset < 0x8000 && (offset & 0x1F) == 0) {
        int filter = static_cast<int>(offset >> 5);
        if (data & RBT_FILTER_ENABLE) filters_enabled_.insert(filter);
        else filters_enabled_.erase(filter);
      }
      break;

    case RBT_FRER_BASE:
      if (offset < 0x1000) {
        int handle = static_cast<int>(offset >> 2);
        if (data & ((1u << 8) | (1u << 24))) frer_sel_[handle] = data;
        else frer_sel_.erase(handle);
      } else if (offset < 0x1400) {
        gen_next[(offset - 0x1000) >> 2] = static_cast<uint16_t>(data);
      }
      break;

    case RBT_BUFFER_BASE:
      if (offset < 0x80) {
        int c = static_cast<int>(offset >> 4);
        switch (offset & 0xF) {
          case 0x0: cell_reserved[c] = data & 0xFFFu; break;
          case 0x4: cell_shared_max[c] = data & 0xFFFu; break;
          case 0x8: node_reserved[c] = data & 0x1FFFu; break;
          case 0xC: node_shared_max[c] = data & 0x1FFFu; break;
        }
      } else if (offset >= 0x100 && offset < 0x180) {
        int p = static_cast<int>((offset - 0x100) >> 4);
        if ((offset & 0xF) == 0x0) port_be_class[p] = data & 7u;
        if ((offset & 0xF) == 0x4) reserved_classes[p] = data & 0xFFu;
      } else if (address == RBT_BUF_CTRL) {
        buf_ctrl = data & 1u;
      }
      break;

    case RBT_SCHED_BASE:
      if (offset < 0x8000) {
        int      p     = static_cast<int>(offset >> 12);
        uint32_t local = offset & 0xFFFu;
        if (local == 0x000 && (data & (RBT_SCH_GATE_ENABLE | RBT_SCH_CONFIG_CHANGE)))
          throw Failure("not modelled: gate control lists (PORT_CTRL written with GATE_ENABLE or "
                        "CONFIG_CHANGE)");
        if ((local == 0x080 || local == 0x0A0) && (data & (1u << 8)))
          throw Failure("not modelled: credit-based shapers");
        if (local == 0x040) express_map[p] = data & 0xFFu;
        if (local >= 0x060 && local < 0x080) qmax_sdu[p][(local - 0x060) >> 2] = data & 0x7FFu;
      }
      break;

    case RBT_EDIT_BASE:
      if (offset < 0x200 && (offset & 0x3F) == 0x00) untag[offset >> 6] = data & 0x10FFFu;
      else if (offset < 0x200 && (offset & 0x3F) == 0x04) class_pcp_map[offset >> 6] = data & 0xFFFFFFu;
      break;

    case RBT_ADMIT_BASE:
      if (address == RBT_AD_REQ_PUSH) throw Failure("not modelled: admission requests");
      break;

    default:
      break;
  }
}

void BridgeModel::on_read(uint32_t, uint32_t) {}

// ----------------------------------------------------------------------------
// Stream table commands
// ----------------------------------------------------------------------------
void BridgeModel::table_command(uint32_t command) {
  StreamKey key;
  key.mac  = (uint64_t(key_hi & 0xFFFFu) << 32) | key_lo;
  key.vid  = static_cast<uint16_t>((key_hi >> 16) & 0xFFFu);
  key.kind = static_cast<int>(key_hi >> 31);
  StreamEntry value;
  value.handle = static_cast<uint16_t>(entry & 0x3FFu);
  value.mask   = static_cast<uint8_t>(entry >> 16);

  switch (command) {
    case RBT_ST_CMD_INSERT:
      if (shadow.count(key) == 0 && shadow.size() >= 1024) {
        last_result = RBT_ST_FULL;
      } else {
        shadow[key] = value;
        last_result = RBT_ST_OK;
      }
      break;
    case RBT_ST_CMD_DELETE:
      last_result = shadow.erase(key) ? RBT_ST_OK : RBT_ST_NOT_FOUND;
      break;
    case RBT_ST_CMD_READ_SHADOW:
    case RBT_ST_CMD_READ_ACTIVE: {
      const StreamBank& bank  = command == RBT_ST_CMD_READ_SHADOW ? shadow : active;
      auto              found = bank.find(key);
      if (found == bank.end()) {
        last_result = RBT_ST_NOT_FOUND;
      } else {
        entry       = RBT_ST_ENTRY_VAL(found->second.handle, found->second.mask);
        last_result = RBT_ST_OK;
      }
      break;
    }
    case RBT_ST_CMD_FLIP:
      active      = shadow;
      last_result = RBT_ST_OK;
      break;
    default:
      break;
  }
}

// ----------------------------------------------------------------------------
// Egress class after demotion
// ----------------------------------------------------------------------------
int BridgeModel::copy_class(int port, int cls, int handle) const {
  uint32_t reserved = reserved_classes[port];
  if (reserved == 0) return cls;
  int  lowest   = __builtin_ctz(reserved);
  bool admitted = handle >= 0 && ((admitted_ports[handle & 0x3FF] >> port) & 1);
  if (cls >= lowest && !admitted) return static_cast<int>(port_be_class[port]);
  return cls;
}

// ----------------------------------------------------------------------------
// Egress rebuild
// ----------------------------------------------------------------------------
Bytes BridgeModel::rebuild(const Bytes& stored, const Header& header, uint16_t vid, bool dei, int port,
                           int cls, bool with_rtag) const {
  Bytes out(stored.begin(), stored.begin() + 12);

  bool untagged = (untag[port] & (1u << 16)) && (untag[port] & 0xFFFu) == vid;
  if (!untagged) {
    uint32_t pcp = (class_pcp_map[port] >> (3 * cls)) & 7u;
    uint16_t tci = static_cast<uint16_t>((pcp << 13) | (dei ? 0x1000 : 0) | vid);
    out.push_back(0x81);
    out.push_back(0x00);
    out.push_back(static_cast<uint8_t>(tci >> 8));
    out.push_back(static_cast<uint8_t>(tci));
  }
  if (with_rtag) {
    out.push_back(0xF1);
    out.push_back(0xC1);
    out.push_back(0);
    out.push_back(0);
    out.push_back(static_cast<uint8_t>(header.seq >> 8));
    out.push_back(static_cast<uint8_t>(header.seq));
  }
  out.insert(out.end(), stored.begin() + 12, stored.end());
  if (out.size() < MIN_FRAME) out.resize(MIN_FRAME, 0);
  return out;
}

// ----------------------------------------------------------------------------
// Prediction of one received frame
// ----------------------------------------------------------------------------
Prediction BridgeModel::predict(int port, const Frame& frame) {
  Prediction    result;
  PortCounters& count  = counters[port];
  const Bytes&  bytes  = frame.bytes;
  Header        header = parse_header(bytes);
  result.header        = header;

  // receive errors
  result.stored = bytes.size() - (header.tagged ? 4 : 0) - (header.rtag ? 6 : 0);
  if (frame.keep_fault != KeepFault::none) result.error = RxError::keep;
  else if (frame.fcs_error) result.error = RxError::fcs;
  else if (bytes.size() < MIN_FRAME) result.error = RxError::runt;
  else if (result.stored > MAX_STORED) result.error = RxError::oversize;

  switch (result.error) {
    case RxError::keep:     count.rx_keep++; break;
    case RxError::fcs:      count.rx_fcs++; break;
    case RxError::runt:     count.rx_runt++; break;
    case RxError::oversize: count.rx_oversize++; break;
    case RxError::none:
      count.rx_frames++;
      count.rx_octets += bytes.size();
      break;
  }

  // VID, PCP and class
  uint32_t cfg = port_cfg[port];
  uint16_t vid = static_cast<uint16_t>(cfg & 0xFFFu);
  int      pcp = static_cast<int>((cfg >> 12) & 7u);
  bool     dei = false;
  if (header.tagged) {
    pcp = header.pcp;
    dei = header.dei;
    if (header.vid != 0) vid = header.vid;
  }
  result.cls = static_cast<int>((pcp_map[port] >> (3 * pcp)) & 7u);

  // identification, null stream first
  uint8_t mask = static_cast<uint8_t>(cfg >> 16);
  auto    null_hit   = active.find(StreamKey{header.da, vid, 0});
  auto    source_hit = active.find(StreamKey{header.sa, vid, 1});
  if (null_hit != active.end()) {
    result.handle = null_hit->second.handle;
    mask          = null_hit->second.mask;
  } else if (source_hit != active.end()) {
    result.handle = source_hit->second.handle;
    mask          = source_hit->second.mask;
  }
  mask = static_cast<uint8_t>(mask & ~(1u << port));
  result.mask = mask;

  if (result.handle >= 0 && filters_enabled_.count(result.handle))
    throw Failure(format("not modelled: stream filter %d is enabled", result.handle));
  // sequence generation, numbered in the order frames end
  uint32_t sel = 0;
  if (frer_en && result.handle >= 0 && frer_sel_.count(result.handle)) sel = frer_sel_[result.handle];
  if (sel & (1u << 24))
    throw Failure(format("not modelled: recovery function for handle %d", result.handle));
  bool numbered = (sel & (1u << 8)) && result.error == RxError::none && mask != 0;
  if (numbered) {
    uint16_t& next = gen_next[sel & 0xFFu];
    header.seq     = next;
    next           = static_cast<uint16_t>(next + 1);
  }

  // stored frame and copies
  Bytes stored(bytes.begin(), bytes.begin() + std::min<size_t>(12, bytes.size()));
  if (bytes.size() >= header.ether_offset)
    stored.insert(stored.end(), bytes.begin() + header.ether_offset, bytes.end());
  bool keep_rtag = frer_en && (header.rtag || numbered);

  bool cut = (buf_ctrl & RBT_BUF_CUT_THROUGH_EN) != 0 && mask != 0;
  for (int egress = 0; egress < NUM_PORTS; egress++) {
    if (!(mask & (1u << egress))) continue;
    Copy copy;
    copy.port    = egress;
    copy.cls     = copy_class(egress, result.cls, result.handle);
    copy.express = !preempt_en || ((express_map[egress] >> copy.cls) & 1u);
    if (bytes.size() >= 14) copy.bytes = rebuild(stored, header, vid, dei, egress, copy.cls, keep_rtag);
    if (!copy.express || (fast_port(egress) && !fast_port(port))) cut = false;
    result.copies.push_back(std::move(copy));
  }
  result.cut_through = cut;
  return result;
}

}  // namespace tb
