// ============================================================================
// tb_model.h : transaction-level model of the bridge
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_frame.h"

namespace tb {

// ----------------------------------------------------------------------------
// Stream table
// ----------------------------------------------------------------------------
struct StreamKey {
  uint64_t mac  = 0;
  uint16_t vid  = 0;
  int      kind = 0;
  bool operator<(const StreamKey& other) const {
    if (kind != other.kind) return kind < other.kind;
    if (vid != other.vid) return vid < other.vid;
    return mac < other.mac;
  }
};

struct StreamEntry {
  uint16_t handle = 0;
  uint8_t  mask   = 0;
};

using StreamBank = std::map<StreamKey, StreamEntry>;

// ----------------------------------------------------------------------------
// Prediction
// ----------------------------------------------------------------------------
enum class RxError { none, fcs, runt, oversize, keep };

struct Copy {
  int   port    = 0;
  int   cls     = 0;
  bool  express = true;
  Bytes bytes;
};

struct Prediction {
  RxError           error       = RxError::none;
  Header            header;
  int               cls         = 0;
  int               handle      = -1;
  size_t            stored      = 0;
  uint8_t           mask        = 0;
  bool              cut_through = false;
  std::vector<Copy> copies;
};

struct PortCounters {
  uint64_t rx_frames   = 0;
  uint64_t rx_octets   = 0;
  uint32_t rx_fcs      = 0;
  uint32_t rx_runt     = 0;
  uint32_t rx_oversize = 0;
  uint32_t rx_keep     = 0;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class BridgeModel {
 public:
  BridgeModel(bool frer_en, bool preempt_en);

  void reset();
  void on_write(uint32_t address, uint32_t data);
  void on_read(uint32_t address, uint32_t data);

  Prediction predict(int port, const Frame& frame);

  // register mirror
  std::array<uint32_t, NUM_PORTS> port_cfg{};
  std::array<uint32_t, NUM_PORTS> pcp_map{};
  std::array<uint32_t, NUM_PORTS> untag{};
  std::array<uint32_t, NUM_PORTS> class_pcp_map{};
  std::array<uint32_t, NUM_PORTS> express_map{};
  std::array<std::array<uint32_t, NUM_CLASSES>, NUM_PORTS> qmax_sdu{};
  std::array<uint32_t, NUM_PORTS> port_be_class{};
  std::array<uint32_t, NUM_PORTS> reserved_classes{};
  std::array<uint32_t, NUM_CLASSES> cell_reserved{};
  std::array<uint32_t, NUM_CLASSES> cell_shared_max{};
  std::array<uint32_t, NUM_CLASSES> node_reserved{};
  std::array<uint32_t, NUM_CLASSES> node_shared_max{};
  uint32_t buf_ctrl = 0;

  // stream table
  StreamBank active;
  StreamBank shadow;
  uint32_t   key_lo      = 0;
  uint32_t   key_hi      = 0;
  uint32_t   entry       = 0;
  uint32_t   last_result = 0;

  std::array<PortCounters, NUM_PORTS> counters{};

  // egress ports on which each handle is admitted, set by the admission tests
  std::array<uint8_t, 1024> admitted_ports{};
  std::array<uint16_t, 256>           gen_next{};

  bool frer_en;
  bool preempt_en;

 private:
  void        table_command(uint32_t command);
  Bytes       rebuild(const Bytes& stored, const Header& header, uint16_t vid, bool dei, int port,
                      int cls, bool with_rtag) const;
  int         copy_class(int port, int cls, int handle) const;
  std::set<int> filters_enabled_;
  std::map<int, uint32_t> frer_sel_;
};

const char* rx_error_name(RxError error);

}  // namespace tb
