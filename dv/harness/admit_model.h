// ============================================================================
// admit_model.h : reference model of the admission controller
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "tb_common.h"

namespace tb {

// ----------------------------------------------------------------------------
// Gate lists and their summaries
// ----------------------------------------------------------------------------
struct GateEntry {
  uint8_t  gates    = 0xFF;
  uint8_t  op       = 0;
  uint32_t interval = 0;
};

struct GateList {
  std::vector<GateEntry> entries;
  uint64_t               base      = 0;
  uint32_t               cycle     = 0;
  uint32_t               cycle_ext = 0;
};

struct ListSummary {
  std::array<uint32_t, NUM_CLASSES> closed_max{};
  std::array<uint32_t, NUM_CLASSES> open_min{};
  std::array<uint32_t, NUM_CLASSES> lead_closed{};
  std::array<uint32_t, NUM_CLASSES> trail_closed{};
  uint32_t                          cycle = 0;
};

ListSummary summarize(const GateList& list);

// ----------------------------------------------------------------------------
// Requests and results
// ----------------------------------------------------------------------------
enum class AdmitKind { add = 0, remove = 1, list = 2 };

struct Reservation {
  int      cls       = 0;
  uint32_t max_frame = 0;
  uint32_t fpi       = 0;
  uint32_t acc_lat   = 0;
  uint32_t budget    = 0;
  bool operator==(const Reservation& other) const {
    return cls == other.cls && max_frame == other.max_frame && fpi == other.fpi && acc_lat == other.acc_lat &&
           budget == other.budget;
  }
};

struct AdmitRequest {
  AdmitKind   kind   = AdmitKind::add;
  int         handle = 0;
  int         port   = 0;
  bool        flip   = false;
  Reservation params;
};

inline AdmitRequest add_request(int handle, int port, int cls, uint32_t max_frame, uint32_t fpi, uint32_t acc_lat,
                                uint32_t budget, bool flip = false) {
  AdmitRequest request;
  request.kind             = AdmitKind::add;
  request.handle           = handle;
  request.port             = port;
  request.flip             = flip;
  request.params.cls       = cls;
  request.params.max_frame = max_frame;
  request.params.fpi       = fpi;
  request.params.acc_lat   = acc_lat;
  request.params.budget    = budget;
  return request;
}

inline AdmitRequest remove_request(int handle, int port, int cls) {
  AdmitRequest request;
  request.kind       = AdmitKind::remove;
  request.handle     = handle;
  request.port       = port;
  request.params.cls = cls;
  return request;
}

// Bounds are kept in 64 bits, with INFINITE_BOUND for an infinite one, and
// folded to the 32-bit register image only when compared.
constexpr uint64_t INFINITE_BOUND = ~0ull;

struct AdmitResult {
  AdmitKind kind        = AdmitKind::add;
  uint32_t  id          = 0;
  bool      accepted    = false;
  int       reason      = 0;
  bool      has_bounds  = false;
  bool      has_pending = false;
  uint64_t  bound_oper  = 0;
  uint64_t  bound_admin = 0;
  int       bursts      = 0;
  bool      junction    = false;

  uint32_t status_image() const;
};

struct BoundParts {
  uint64_t oper        = 0;
  uint64_t admin       = 0;
  uint64_t junction    = 0;
  uint64_t pending     = 0;
  int      bursts      = 0;
  bool     has_pending = false;
  uint64_t larger() const;
};

uint32_t bound_image(uint64_t bound);
std::string reason_name(int reason);

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class AdmitModel {
 public:
  explicit AdmitModel(bool preempt_en);

  void reset();

  // settings locked while a port holds reservations
  void set_qmax_sdu(int port, int cls, uint32_t bytes) { qmax_sdu_[port][cls] = bytes & 0x7FFu; }
  void set_express_map(int port, uint8_t map) { express_map_[port] = map; }
  void set_residue(int port, uint32_t bytes) { residue_[port] = bytes & 0x7FFu; }
  void set_ungated_cycle(int port, uint32_t ns) { ungated_cycle_[port] = ns; }
  void set_reserved_classes(int port, uint8_t mask) { reserved_classes_[port] = mask; }
  void set_be_class(int port, int cls) { be_class_[port] = cls & 7; }
  void set_shaper(int port, int shaper, int cls, bool enable);
  void set_gate_enable(int port, bool enable) { gate_enable_[port] = enable; }
  bool gate_enable(int port) const { return gate_enable_[port]; }
  uint8_t reserved_classes(int port) const { return reserved_classes_[port]; }
  bool    locked(int port) const { return !reservations_[port].empty(); }

  // An add locks the settings of its port from its REQ_PUSH until its result
  // is written, as if the reservation were already held.
  void add_pushed(int port) { adds_waiting_[port]++; }
  void add_written(int port) { adds_waiting_[port] -= adds_waiting_[port] > 0; }
  bool write_locked(int port) const { return locked(port) || adds_waiting_[port] > 0; }

  // list changes
  void set_admin_list(int port, const GateList& list) { admin_[port] = list; }
  bool pending(int port) const { return pending_[port]; }
  uint64_t change_time(int port) const { return change_time_[port]; }
  void swap(int port);
  const GateList&    oper_list(int port) const { return oper_[port]; }
  const ListSummary& oper_summary(int port) const { return oper_summary_[port]; }
  const ListSummary& pending_summary(int port) const { return pending_summary_[port]; }

  // decisions
  AdmitResult decide(const AdmitRequest& request, uint64_t now_ns);
  BoundParts  bounds(int port, int cls, uint64_t extra_burst) const;
  std::string explain(int port, int cls, uint64_t extra_burst, bool lower_classes = true) const;

  // follow the design after a differing decision
  void force(int port, int handle, const Reservation* params);

  // registers
  uint32_t bound_register(int port, int cls) const { return bound_reg_[port][cls]; }
  uint32_t headroom_register(int port, int cls) const;
  uint8_t  admitted(int handle) const;
  const std::map<int, Reservation>& reservations(int port) const { return reservations_[port]; }
  bool     has_any(int handle) const;
  const Reservation* params_of(int handle) const;

  uint64_t wire(int port, uint32_t bytes) const;
  uint64_t burst(int port, int cls) const;
  uint64_t block(int port, int cls) const;
  bool     shaped(int port, int cls) const;

  static constexpr uint64_t BRIDGE_DELAY = 10000;

 private:
  AdmitResult decide_add(const AdmitRequest& request);
  AdmitResult decide_remove(const AdmitRequest& request);
  AdmitResult decide_list(const AdmitRequest& request, uint64_t now_ns);
  uint64_t    one_bound(const ListSummary& summary, int port, int cls, uint64_t burst_sum) const;
  uint64_t    headroom(int port, int cls) const;
  void        snapshot(int port);

  bool preempt_en_;

  std::array<std::array<uint32_t, NUM_CLASSES>, NUM_PORTS> qmax_sdu_{};
  std::array<uint8_t, NUM_PORTS>  express_map_{};
  std::array<uint32_t, NUM_PORTS> residue_{};
  std::array<uint32_t, NUM_PORTS> ungated_cycle_{};
  std::array<uint8_t, NUM_PORTS>  reserved_classes_{};
  std::array<int, NUM_PORTS>      be_class_{};
  std::array<std::array<int, 2>, NUM_PORTS> shaper_class_{};
  std::array<bool, NUM_PORTS>     gate_enable_{};
  std::array<int, NUM_PORTS>      adds_waiting_{};

  std::array<GateList, NUM_PORTS>    admin_{};
  std::array<GateList, NUM_PORTS>    oper_{};
  std::array<GateList, NUM_PORTS>    pending_list_{};
  std::array<ListSummary, NUM_PORTS> oper_summary_{};
  std::array<ListSummary, NUM_PORTS> pending_summary_{};
  std::array<bool, NUM_PORTS>        pending_{};
  std::array<uint64_t, NUM_PORTS>    change_time_{};

  std::array<std::map<int, Reservation>, NUM_PORTS> reservations_{};

  std::array<std::array<uint32_t, NUM_CLASSES>, NUM_PORTS> bound_reg_{};
};

}  // namespace tb
