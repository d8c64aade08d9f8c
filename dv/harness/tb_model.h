// ============================================================================
// tb_model.h : transaction-level model of the bridge
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_common.h"
#include "tb_frame.h"
#include "tb_sched_model.h"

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
// Filtering and policing
// ----------------------------------------------------------------------------
struct FilterModel {
  uint32_t cfg           = 0;
  uint32_t max_sdu       = 0;
  bool     blocked       = false;
  uint64_t blocked_cycle = 0;
  int      blocked_port  = -1;
  uint32_t matching      = 0;
  uint32_t passing       = 0;
  uint32_t gate_drop     = 0;
  uint32_t sdu_drop      = 0;
  uint32_t red_drop      = 0;
};

enum class Color { green, yellow, red };

// Buckets hold 2^-20 bytes, the unit of the rates.
struct MeterModel {
  uint32_t cir       = 0;
  uint32_t cbs       = 0;
  uint32_t eir       = 0;
  uint32_t ebs       = 0;
  uint32_t cfg       = 0;
  int64_t  committed = 0;
  int64_t  excess    = 0;
  bool     stamped   = false;
  uint64_t stamp     = 0;
  uint64_t green       = 0;
  uint64_t yellow      = 0;
  uint64_t red         = 0;
  uint64_t green_bytes = 0;
};

struct MeterTrial {
  Color   color  = Color::green;
  int64_t margin = 0;
};

struct StreamGateList {
  uint64_t start = 0;
  uint64_t base  = 0;
  uint32_t cycle = 0;
  uint32_t ext   = 0;
  uint32_t len   = 0;
  uint32_t entries[16] = {};
};

// Each accepted list change adds a list that takes over at its change time,
// so frames are judged against the list in force at their header.
struct StreamGateModel {
  uint32_t  ctrl        = 0x4;
  uint64_t  admin_base  = 0;
  uint32_t  admin_cycle = 0;
  uint32_t  admin_ext   = 0;
  uint32_t  admin_len   = 0;
  uint32_t  admin[16]   = {};
  std::vector<StreamGateList> lists;

  bool running() const { return !lists.empty(); }
};

// ----------------------------------------------------------------------------
// Replication and elimination
// ----------------------------------------------------------------------------
struct RecoveryModel {
  uint32_t cfg           = 0x2;
  uint32_t reset_us      = 0;
  uint32_t hold_us       = 0;
  bool     take_any      = true;
  uint16_t highest       = 0;
  uint32_t history       = 0;
  uint16_t next          = 0;
  std::map<uint16_t, uint32_t> held;
  uint64_t last_pass     = 0;
  bool     hold_timer    = false;
  uint64_t hold_start    = 0;
  uint32_t passed        = 0;
  uint32_t discarded     = 0;
  uint32_t out_of_order  = 0;
  uint32_t rogue         = 0;
  uint32_t lost          = 0;
  uint32_t tagless       = 0;
  uint32_t resets        = 0;
  uint32_t timeout_resets = 0;
  std::deque<uint32_t> release;

  int  length() const { return static_cast<int>(cfg & 0x3Fu); }
  bool in_order() const { return (cfg & (1u << 8)) != 0; }
};

// ----------------------------------------------------------------------------
// Prediction
// ----------------------------------------------------------------------------
enum class RxError { none, fcs, runt, oversize, keep };

enum class FilterVerdict { none, pass, gate_drop, sdu_drop, red_drop };
enum class RecoveryVerdict { none, pass, held, tagless, duplicate, rogue, behind };

struct Copy {
  int   port     = 0;
  int   cls      = 0;
  bool  express  = true;
  // longer than QMAX_SDU of its class, so it never leaves whole
  bool  oversize = false;
  Bytes bytes;
  Bytes alternate;
};

struct Prediction {
  RxError           error       = RxError::none;
  Header            header;
  int               cls         = 0;
  int               handle      = -1;
  size_t            stored      = 0;
  uint8_t           mask        = 0;
  bool              cut_through = false;
  bool              end_drop    = false;
  FilterVerdict     filter      = FilterVerdict::none;
  Color             color       = Color::green;
  RecoveryVerdict   recovery    = RecoveryVerdict::none;
  std::vector<Copy> copies;
};

struct PortCounters {
  uint64_t rx_frames   = 0;
  uint64_t rx_octets   = 0;
  uint32_t rx_fcs      = 0;
  uint32_t rx_runt     = 0;
  uint32_t rx_oversize = 0;
  uint32_t rx_keep     = 0;
  uint64_t tx_frames   = 0;
  uint64_t tx_octets   = 0;
  uint32_t tx_aborts_max = 0;
  // copies discarded at the head of their queue, and copies that are
  // discarded there unless they are cut through
  uint32_t sdu_drops       = 0;
  uint32_t sdu_drops_maybe = 0;
};

// ----------------------------------------------------------------------------
// Buffer occupancy
// ----------------------------------------------------------------------------
// Followed only while a test sends one frame at a time, so that every
// admission decision sees the state left by the frame before.
struct ClassUsage {
  uint32_t cells = 0;
  uint32_t nodes = 0;
  uint32_t drops = 0;
};

struct StoredFrame {
  int      cls   = 0;
  uint32_t cells = 0;
  uint8_t  ports = 0;
  std::array<uint32_t, 8> octets{};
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

  // buffer occupancy, with buffer_tracked set
  void     on_transmit(uint32_t id, int port);
  uint32_t free_cells() const;
  uint32_t free_nodes() const;

  // filtering and policing
  bool       sgate_state(int gate, uint64_t ns, bool& open, int& ipv) const;
  uint32_t   sgate_entry(const StreamGateList& list, const StreamGateList* next, uint64_t ns) const;
  bool       sgate_settled(int gate, uint64_t from_ns, uint64_t to_ns) const;
  MeterTrial meter_trial(int meter, uint64_t end_cycle, size_t stored, bool dei) const;
  int64_t    meter_tolerance(int meter) const;

  // replication and elimination
  void frer_advance(uint64_t cycle);
  bool frer_settled(int function, uint64_t cycle) const;
  bool frer_hold_expired(int function, uint64_t cycle);

  // Time of the current cycle, kept by the environment
  uint64_t now_cycle = 0;
  uint64_t now_ns    = 0;

  // cycles of the time steps the schedule model declared
  std::vector<uint64_t> step_cycles;

  // prints every filter and recovery decision
  bool trace = false;

  // Frames that the test knows the buffer refuses at START
  std::set<uint32_t> refused_ids;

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

  // Transmit counters are exact only while no copy may be dropped or
  // refused without the model knowing.
  bool tx_exact = true;

  bool                                        buffer_tracked = false;
  std::array<ClassUsage, NUM_CLASSES>         usage{};
  std::array<uint32_t, NUM_PORTS * NUM_CLASSES> queue_depth{};
  std::array<uint32_t, NUM_PORTS * NUM_CLASSES> queue_drops{};
  std::map<uint32_t, StoredFrame>             stored_frames;

  // egress ports on which each handle is admitted, set by the admission tests
  std::array<uint8_t, 1024> admitted_ports{};
  std::array<uint16_t, 256>           gen_next{};

  std::vector<FilterModel>     filters;
  std::vector<MeterModel>      meters;
  std::vector<StreamGateModel> sgates;
  std::vector<RecoveryModel>   recovery;

  bool frer_en;
  bool preempt_en;

  SchedModel sched;

 private:
  void        table_command(uint32_t command);
  bool        buffer_admit(uint32_t id, const Prediction& result, bool& refused);
  Bytes       rebuild(const Bytes& stored, const Header& header, uint16_t vid, bool dei, int port,
                      int cls, bool with_rtag) const;
  int         copy_class(int port, int cls, int handle) const;
  void        psfp_write(uint32_t offset, uint32_t data);
  void        frer_write(uint32_t offset, uint32_t data);
  void        sgate_change(int gate);
  void        filter_frame(Prediction& result, const Frame& frame, int port, bool& dei);
  void        meter_update(MeterModel& meter, uint64_t cycle) const;
  Color       meter_color(const MeterModel& meter, int64_t size, bool dei, int64_t& margin) const;
  void        recover_frame(Prediction& result, const Frame& frame, int function);
  void        release(RecoveryModel& function, uint32_t id);
  void        release_run(RecoveryModel& function);
  void        give_up_to(RecoveryModel& function, uint16_t target);
  uint64_t    ns_at(uint64_t cycle) const;
  std::map<int, uint32_t> frer_sel_;
};

const char* rx_error_name(RxError error);

}  // namespace tb
