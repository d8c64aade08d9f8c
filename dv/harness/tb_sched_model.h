// ============================================================================
// tb_sched_model.h : gate schedule, guard band and shaper model
// ============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "tb_common.h"

namespace tb {

// ----------------------------------------------------------------------------
// Port gate lists
// ----------------------------------------------------------------------------
struct ScheduleEntry {
  uint8_t  gates    = 0xFF;
  int      op       = 0;
  uint32_t interval = 0;
};

struct ScheduleList {
  uint64_t                   base  = 0;
  uint32_t                   cycle = 0;
  uint32_t                   ext   = 0;
  std::vector<ScheduleEntry> entries;
};

// One stretch of constant gate states
struct GateSegment {
  uint8_t  gates       = 0xFF;
  uint64_t start       = 0;
  uint64_t end         = 0;
  int      op          = -1;
  int      index       = -1;
  bool     entry_start = false;
};

struct ShaperConfig {
  int      cls    = 0;
  bool     enable = false;
  uint32_t idle   = 0;
  uint32_t send   = 0;
  int32_t  hi     = 0;
  int32_t  lo     = 0;
};

// Expected outputs of one port for one time sample
struct PortExpect {
  uint8_t gates      = 0xFF;
  int     hold       = 0;
  bool    restarting = false;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
class SchedModel {
 public:
  explicit SchedModel(bool preempt_en = true) : preempt_en_(preempt_en) { reset(); }

  void reset();
  void on_write(uint32_t address, uint32_t data);

  // Change time of a CONFIG_CHANGE approved at time now
  uint64_t change_time(int port, uint64_t now) const;
  void     confirm_change(int port, uint64_t change);
  std::string change_refusal(int port) const;

  // shortest entry interval and cycle time of a port list, ns
  static constexpr uint32_t MIN_INTERVAL_NS = 16;
  // a change time lies at least this far after the approval
  static constexpr uint64_t CHANGE_LEAD_NS  = 256;
  // The admission controller refused the change, so nothing is pending.
  void     refuse_change(int port) { ports_[port].pending = false; }

  // TIME_STEP_THRESH after reset and the largest value it takes, ns
  static constexpr uint32_t STEP_THRESH_RESET = 16;
  static constexpr uint32_t STEP_THRESH_MAX   = 16;

  // One sample of i_time_ns; returns true when it is a time step
  bool advance(uint64_t time_ns);
  // The checker saw the restart of a port list end.
  void restart_done(int port);

  // Pure schedule from the current configuration
  GateSegment segment(int port, uint64_t time_ns) const;
  bool        gate_open(int port, int cls, uint64_t time_ns) const;
  uint64_t    next_close(int port, int cls, uint64_t from, uint64_t horizon) const;

  bool        enabled(int port) const { return ports_[port].enable; }
  bool        seen(int port) const { return ports_[port].seen; }
  bool        any_seen() const;
  bool        running(int port) const { return ports_[port].running; }
  bool        pending(int port) const { return ports_[port].pending; }
  uint64_t    pending_time(int port) const { return ports_[port].change; }
  uint64_t    swap_count(int port) const { return ports_[port].swaps; }
  const ScheduleList& oper(int port) const { return ports_[port].oper; }
  const ScheduleList& admin(int port) const { return ports_[port].admin; }
  const PortExpect&   expect(int port) const { return expect_[port]; }
  uint32_t    express_map(int port) const { return ports_[port].express_map; }
  uint32_t    qmax_sdu(int port, int cls) const { return ports_[port].qmax_sdu[cls]; }
  const ShaperConfig& shaper(int port, int index) const { return ports_[port].shaper[index]; }
  uint64_t    steps() const { return steps_; }

 private:
  struct Epoch {
    bool                running     = false;
    const ScheduleList* oper        = nullptr;
    uint8_t             admin_gates = 0xFF;
    bool                pending     = false;
    uint64_t            change      = 0;
    const ScheduleList* next        = nullptr;
  };

  struct Port {
    bool         seen        = false;
    bool         enable      = false;
    uint8_t      admin_gates = 0xFF;
    ScheduleList admin;
    uint32_t     admin_len   = 0;
    std::array<ScheduleEntry, 128> admin_entries{};

    bool         running     = false;
    ScheduleList oper;
    bool         pending     = false;
    uint64_t     change      = 0;
    uint64_t     swaps       = 0;

    // list before the last change, for frames that straddle it
    bool         has_previous     = false;
    ScheduleList previous;
    bool         previous_running = false;
    uint8_t      previous_gates   = 0xFF;
    uint64_t     swap_time        = 0;

    int          hold        = 0;
    bool         hold_known  = true;
    // hold taken from the list position until the restart ends
    bool         restart_hold = false;

    uint32_t     express_map = 0xFF;
    std::array<uint32_t, NUM_CLASSES> qmax_sdu{};
    std::array<ShaperConfig, 2>       shaper{};
  };

  GateSegment list_segment(const ScheduleList& list, uint64_t time_ns) const;
  GateSegment cycle_segment(const ScheduleList& list, uint64_t start, uint64_t length, uint64_t time_ns) const;
  GateSegment evaluate(const Epoch& epoch, uint64_t time_ns) const;
  const ScheduleList* list_at(const Port& port, uint64_t time_ns) const;
  int         position_hold(int port, uint64_t time_ns) const;
  void        apply_op(Port& port, int op);
  void        swap(Port& port);

  bool       preempt_en_;
  uint32_t   step_threshold_ = STEP_THRESH_RESET;
  bool       have_time_      = false;
  uint64_t   last_time_      = 0;
  uint64_t   steps_          = 0;
  std::array<Port, NUM_PORTS>       ports_;
  std::array<PortExpect, NUM_PORTS> expect_;
};

// ----------------------------------------------------------------------------
// Cycle checker of o_gate_state and o_mm_hold
// ----------------------------------------------------------------------------
// The expected state of each sample is kept for two cycles, because an edge
// may show in the first or the second cycle whose sampled time is past it.
class GateChecker {
 public:
  explicit GateChecker(SchedModel& model) : model_(model) { reset(); }

  void     reset();
  void     sample(uint64_t cycle, uint64_t time_ns, uint64_t gate_bits, uint8_t hold_bits, int write_port);
  uint64_t time_at(uint64_t cycle) const;

  uint64_t checked_cycles = 0;
  uint64_t skipped_cycles = 0;
  uint64_t gate_edges     = 0;
  uint64_t hold_edges     = 0;
  uint64_t restarts       = 0;
  uint64_t restart_max    = 0;
  std::array<uint64_t, 4> edge_lag{};
  // cycles from the first sample past an edge to the output change
  uint64_t gate_lag_max   = 0;
  uint64_t hold_lag_max   = 0;

  // Set by a test that reports its own figures before it fails: mismatches
  // are then counted and the first one kept instead of thrown.
  bool        count_mismatches = false;
  uint64_t    mismatches       = 0;
  std::string first_mismatch;

  // A restarting list must show its gates again within this many cycles.
  static constexpr uint64_t RESTART_LIMIT = 1000;
  static constexpr size_t   TIME_RING     = 1u << 16;

 private:
  struct History {
    PortExpect expect[3];
    int        filled = 0;
  };

  struct Recent {
    uint64_t time  = 0;
    uint8_t  seen  = 0;
    uint8_t  model = 0;
  };
  static constexpr uint64_t RECENT = 8;

  std::string describe(int port) const;
  void        mismatch(const std::string& reason);

  SchedModel&                       model_;
  std::array<History, NUM_PORTS>    history_{};
  std::array<uint8_t, NUM_PORTS>    last_gates_{};
  std::array<uint8_t, NUM_PORTS>    last_hold_{};
  std::array<bool, NUM_PORTS>       restarting_{};
  std::array<uint64_t, NUM_PORTS>   restart_from_{};
  std::array<uint64_t, NUM_PORTS>   grace_until_{};
  std::array<uint64_t, NUM_PORTS>   expect_changed_{};
  std::array<uint64_t, NUM_PORTS>   hold_changed_{};
  std::vector<uint64_t>             times_;
  std::array<std::array<Recent, RECENT>, NUM_PORTS> recent_{};
  uint64_t                          recent_at_         = 0;
  uint64_t                          last_step_         = 0;
  uint64_t                          checked_cycles_at_ = 0;
};

}  // namespace tb
