// ============================================================================
// tb_model.cpp : transaction-level model of the bridge
// ============================================================================
#include "tb_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "rbt_regs.h"

namespace tb {

// ----------------------------------------------------------------------------
// Timing windows
// ----------------------------------------------------------------------------
// Events reach filtering and recovery a few tens of cycles after the last
// beat, and the delay varies a little with arbitration. The model works from
// the harness cycles and refuses a frame whose outcome would depend on it.
constexpr uint64_t CYCLES_PER_US       = 480;
constexpr uint64_t EVENT_SLACK_CYCLES  = 32;
constexpr uint64_t BLOCK_SLACK_CYCLES  = 64;
// A frame reads its stream gate when its START reaches the filters, 6 to 11
// cycles after the header beat plus up to 48 cycles of waiting for the
// lookup slot and the entry arbiter. An edge reaches the filters up to six
// cycles after its time.
constexpr uint64_t SGATE_READ_MIN      = 6;
constexpr uint64_t SGATE_READ_MAX      = 11 + 48;
constexpr uint64_t SGATE_APPLY_CYCLES  = 6;
constexpr uint64_t SGATE_RESTART_CYCLES = 40 * CYCLES_PER_US;
constexpr uint64_t TIMEOUT_SPREAD      = 2 * CYCLES_PER_US;
constexpr uint64_t TIMEOUT_SLACK       = 120;
constexpr int      NUM_FILTERS         = 1024;
constexpr int      NUM_METERS          = 256;
constexpr int      NUM_SGATES          = 64;
constexpr int      NUM_FUNCTIONS       = 256;
constexpr uint32_t TOTAL_CELLS         = 2048;
constexpr uint32_t TOTAL_NODES         = 4096;
constexpr size_t   CELL_BYTES          = 128;
constexpr int64_t  MAX_FRAME_CELLS     = 12;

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

BridgeModel::BridgeModel(bool frer, bool preempt) : frer_en(frer), preempt_en(preempt), sched(preempt) { reset(); }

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
  frer_sel_.clear();
  gen_next = {};
  filters.assign(NUM_FILTERS, FilterModel{});
  meters.assign(NUM_METERS, MeterModel{});
  sgates.assign(NUM_SGATES, StreamGateModel{});
  recovery.assign(NUM_FUNCTIONS, RecoveryModel{});
  refused_ids.clear();
  step_cycles.clear();
  tx_exact       = true;
  buffer_tracked = false;
  usage          = {};
  queue_depth    = {};
  queue_drops    = {};
  stored_frames.clear();
  sched.reset();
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
      psfp_write(offset, data);
      break;

    case RBT_FRER_BASE:
      frer_write(offset, data);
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
        if (local == 0x040) express_map[p] = data & 0xFFu;
        if (local >= 0x060 && local < 0x080) qmax_sdu[p][(local - 0x060) >> 2] = data & 0x7FFu;
      }
      sched.on_write(address, data);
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

// Times ahead of the current cycle assume no time step in between.
uint64_t BridgeModel::ns_at(uint64_t cycle) const {
  if (cycle >= now_cycle) return now_ns + (cycle - now_cycle) * UNITS_PER_CYCLE / 3000;
  return now_ns - (now_cycle - cycle) * UNITS_PER_CYCLE / 3000;
}

// ----------------------------------------------------------------------------
// PSFP registers
// ----------------------------------------------------------------------------
void BridgeModel::psfp_write(uint32_t offset, uint32_t data) {
  if (offset < 0x8000) {
    FilterModel& filter = filters[offset >> 5];
    switch (offset & 0x1F) {
      case 0x00:
        filter.cfg = data & 0x3FFFFu;
        if (!(data & RBT_FILTER_BLOCKED)) filter.blocked = false;
        break;
      case 0x04:
        filter.max_sdu = data & 0x7FFu;
        break;
    }
    return;
  }

  if (offset < 0xA000) {
    MeterModel& meter = meters[(offset - 0x8000) >> 5];
    switch (offset & 0x1F) {
      case 0x00: meter.cir = data; break;
      case 0x04:
        meter.cbs       = data & 0xFFFFFFu;
        meter.committed = int64_t(meter.cbs) << 20;
        break;
      case 0x08: meter.eir = data; break;
      case 0x0C:
        meter.ebs    = data & 0xFFFFFFu;
        meter.excess = int64_t(meter.ebs) << 20;
        break;
      case 0x10:
        meter.cfg = (data & 0xFu) | (meter.cfg & data & RBT_METER_RED_STATE);
        break;
    }
    return;
  }

  if (offset >= 0xC000) {
    int              gate_index = static_cast<int>((offset - 0xC000) >> 8);
    StreamGateModel& gate       = sgates[gate_index];
    uint32_t         local      = offset & 0xFFu;
    if (local == 0x00) {
      gate.ctrl = data & 0x7Du;
      if (data & RBT_SG_CTRL_CHANGE) sgate_change(gate_index);
    } else if (local == 0x04) {
      gate.admin_base = (gate.admin_base & ~0xFFFFFFFFull) | data;
    } else if (local == 0x08) {
      gate.admin_base = (gate.admin_base & 0xFFFFFFFFull) | (uint64_t(data) << 32);
    } else if (local == 0x0C) {
      gate.admin_cycle = data;
    } else if (local == 0x10) {
      gate.admin_ext = data;
    } else if (local == 0x14) {
      gate.admin_len = data & 0x1Fu;
    } else if (local >= 0x40 && local < 0x80) {
      gate.admin[(local - 0x40) >> 2] = data & 0xFFFFFF1Fu;
    }
  }
}

// ----------------------------------------------------------------------------
// Stream gates
// ----------------------------------------------------------------------------
// The change time is the admin base when it lies ahead, and otherwise the
// first cycle start of the admin list that is not in the past.
void BridgeModel::sgate_change(int gate_index) {
  StreamGateModel& gate = sgates[gate_index];
  if (gate.admin_cycle == 0 || gate.admin_len == 0 || gate.admin_len > 16)
    throw Failure(format("stream gate %d accepted CONFIG_CHANGE with cycle %u and length %u", gate_index,
                         gate.admin_cycle, gate.admin_len));
  if (!gate.running() && gate.admin_base <= now_ns + 2000)
    throw Failure(format("testbench: stream gate %d base time must lie at least 2 us ahead", gate_index));
  if (gate.running() && gate.lists.back().start > now_ns)
    throw Failure(format("stream gate %d accepted CONFIG_CHANGE while a change is pending", gate_index));

  StreamGateList list;
  list.base  = gate.admin_base;
  list.cycle = gate.admin_cycle;
  list.ext   = gate.admin_ext;
  list.len   = gate.admin_len;
  std::copy(std::begin(gate.admin), std::end(gate.admin), std::begin(list.entries));
  list.start = list.base;
  if (list.base < now_ns) list.start = list.base + (now_ns - list.base + list.cycle - 1) / list.cycle * list.cycle;
  if (gate.running() && list.start < now_ns + 2000)
    throw Failure(format("testbench: stream gate %d change time must lie at least 2 us ahead", gate_index));
  gate.lists.push_back(list);
}

// Entry of a list at time ns. A cycle is cut short at the change time of the
// next list, or extended to it when the next cycle would begin less than the
// extension before it. In an extended cycle the entries past the nominal end
// take their turn and the last entry holds until the change.
uint32_t BridgeModel::sgate_entry(const StreamGateList& list, const StreamGateList* next, uint64_t ns) const {
  uint64_t cycle_start = ns - (ns - list.base) % list.cycle;
  bool     extended    = false;
  if (next && (next->start - list.base) % list.cycle != 0) {
    uint64_t last = next->start - (next->start - list.base) % list.cycle;
    if (next->start - last < list.ext && last >= list.start + list.cycle && ns >= last - list.cycle) {
      cycle_start = last - list.cycle;
      extended    = true;
    }
  }

  uint64_t phase = ns - cycle_start;
  uint64_t begin = 0;
  for (uint32_t i = 0; i < list.len; i++) {
    uint64_t end = begin + (list.entries[i] >> 8);
    if (phase < end && (extended || begin < list.cycle)) return list.entries[i];
    begin = end;
  }
  return list.entries[list.len - 1];
}

bool BridgeModel::sgate_state(int gate_index, uint64_t ns, bool& open, int& ipv) const {
  const StreamGateModel& gate = sgates[gate_index];
  open = true;
  ipv  = -1;
  if (!(gate.ctrl & RBT_SG_CTRL_ENABLE)) return open;

  if (!gate.running() || ns < gate.lists.front().start) {
    open = (gate.ctrl & RBT_SG_CTRL_OPEN) != 0;
    if (gate.ctrl & (1u << 6)) ipv = static_cast<int>((gate.ctrl >> 3) & 7u);
    return open;
  }

  size_t index = 0;
  while (index + 1 < gate.lists.size() && ns >= gate.lists[index + 1].start) index++;
  const StreamGateList* next  = index + 1 < gate.lists.size() ? &gate.lists[index + 1] : nullptr;
  uint32_t              entry = sgate_entry(gate.lists[index], next, ns);
  open = entry & 1u;
  if (entry & (1u << 4)) ipv = static_cast<int>((entry >> 1) & 7u);
  return open;
}

// True when the state and IPV hold from from_ns to to_ns. Every entry start
// of every cycle in the window is a candidate edge, extended cycles included.
bool BridgeModel::sgate_settled(int gate_index, uint64_t from_ns, uint64_t to_ns) const {
  const StreamGateModel& gate = sgates[gate_index];
  bool open_first = true;
  int  ipv_first  = -1;
  sgate_state(gate_index, from_ns, open_first, ipv_first);

  std::vector<uint64_t> edges;
  for (const StreamGateList& list : gate.lists) {
    edges.push_back(list.start);
    if (to_ns < list.base) continue;
    uint64_t low   = from_ns > list.base ? from_ns - list.base : 0;
    uint64_t first = low / list.cycle;
    first          = first ? first - 1 : 0;
    uint64_t last  = (to_ns - list.base) / list.cycle;
    for (uint64_t k = first; k <= last && k < first + 64; k++) {
      uint64_t start  = list.base + k * list.cycle;
      uint64_t offset = 0;
      edges.push_back(start);
      for (uint32_t i = 0; i < list.len; i++) {
        offset += list.entries[i] >> 8;
        edges.push_back(start + offset);
      }
    }
  }
  for (uint64_t edge : edges) {
    if (edge <= from_ns || edge > to_ns) continue;
    bool open = true;
    int  ipv  = -1;
    sgate_state(gate_index, edge, open, ipv);
    if (open != open_first || ipv != ipv_first) return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Flow meters, MEF 10.3 two-rate three-color
// ----------------------------------------------------------------------------
void BridgeModel::meter_update(MeterModel& meter, uint64_t cycle) const {
  if (meter.stamped) {
    uint64_t elapsed = std::min<uint64_t>(cycle - meter.stamp, 0xFFFFFFFFull);
    __int128 committed_full = __int128(meter.cbs) << 20;
    __int128 excess_full    = __int128(meter.ebs) << 20;
    __int128 committed      = meter.committed + __int128(elapsed) * meter.cir;
    __int128 overflow       = committed > committed_full ? committed - committed_full : 0;
    __int128 excess         = meter.excess + __int128(elapsed) * meter.eir;
    if (meter.cfg & RBT_METER_COUPLING) excess += overflow;
    meter.committed = static_cast<int64_t>(std::min(committed, committed_full));
    meter.excess    = static_cast<int64_t>(std::min(excess, excess_full));
  }
  meter.stamped = true;
  meter.stamp   = cycle;
}

Color BridgeModel::meter_color(const MeterModel& meter, int64_t size, bool dei, int64_t& margin) const {
  margin = INT64_MAX;
  if ((meter.cfg & RBT_METER_MARK_ALL_RED) && (meter.cfg & RBT_METER_RED_STATE)) return Color::red;
  bool yellow_in = (meter.cfg & RBT_METER_COLOR_AWARE) && dei;
  if (!yellow_in) {
    margin = std::llabs(meter.committed - size);
    if (meter.committed >= size) return Color::green;
  }
  margin = std::min<int64_t>(margin, std::llabs(meter.excess - size));
  return meter.excess >= size ? Color::yellow : Color::red;
}

// Refill uncertainty of one event, both rates and the coupled overflow
int64_t BridgeModel::meter_tolerance(int meter_index) const {
  const MeterModel& meter = meters[meter_index];
  return int64_t(EVENT_SLACK_CYCLES) * (2 * int64_t(meter.cir) + int64_t(meter.eir)) + 1;
}

MeterTrial BridgeModel::meter_trial(int meter_index, uint64_t end_cycle, size_t stored, bool dei) const {
  MeterModel meter = meters[meter_index];
  meter_update(meter, end_cycle);
  MeterTrial trial;
  trial.color = meter_color(meter, int64_t(stored) << 20, dei, trial.margin);
  return trial;
}

// ----------------------------------------------------------------------------
// Filtering of one frame, in the order of the specification
// ----------------------------------------------------------------------------
void BridgeModel::filter_frame(Prediction& result, const Frame& frame, int port, bool& dei) {
  FilterModel& filter = filters[result.handle];
  if (!(filter.cfg & RBT_FILTER_ENABLE)) return;
  filter.matching++;
  result.filter = FilterVerdict::pass;

  // header time: the beat that holds the EtherType
  uint64_t beat_cycles  = (8 * byte_units(port) + UNITS_PER_CYCLE - 1) / UNITS_PER_CYCLE;
  uint64_t header_beats = (result.header.ether_offset + 1) / 8;
  uint64_t header_cycle = frame.first_cycle + header_beats * beat_cycles;

  // blocked filter
  // Events of one port keep their order, so only another port can race.
  if (filter.blocked) {
    bool same_port = filter.blocked_port == port;
    bool after     = same_port ? frame.first_cycle > filter.blocked_cycle
                               : header_cycle > filter.blocked_cycle + BLOCK_SLACK_CYCLES;
    bool before    = !same_port && header_cycle + BLOCK_SLACK_CYCLES < filter.blocked_cycle;
    if (!after && !before)
      throw Failure(format("testbench: frame id %u starts within %llu cycles of the END that blocked filter %d",
                           frame.id, (unsigned long long)BLOCK_SLACK_CYCLES, result.handle));
    if (after) {
      filter.gate_drop++;
      result.filter = FilterVerdict::gate_drop;
      return;
    }
  }

  // stream gate and IPV, sampled when the header completes
  if (filter.cfg & (1u << 1)) {
    int      gate      = static_cast<int>((filter.cfg >> 2) & 0x3Fu);
    // The header beat is taken from the nominal beat schedule, which may lie
    // up to two cycles late or one beat early against the receive MAC.
    uint64_t read_ns  = ns_at(header_cycle + SGATE_READ_MIN);
    uint64_t early_ns = ns_at(header_cycle + SGATE_READ_MIN - 3);
    uint64_t late_ns  = ns_at(header_cycle + beat_cycles + SGATE_READ_MAX + SGATE_APPLY_CYCLES);
    if (!sgate_settled(gate, early_ns, late_ns))
      throw Failure(format("testbench: frame id %u reads stream gate %d between %llu and %llu ns, across an edge",
                           frame.id, gate, (unsigned long long)early_ns, (unsigned long long)late_ns));

    // A restarting gate keeps its state for a time the specification does
    // not bound, so a frame seen then is a guess.
    for (uint64_t step : step_cycles)
      if (sgates[gate].running() && header_cycle + EVENT_SLACK_CYCLES >= step && header_cycle < step + SGATE_RESTART_CYCLES)
        throw Failure(format("testbench: frame id %u meets stream gate %d within %llu cycles of a time step",
                             frame.id, gate, (unsigned long long)SGATE_RESTART_CYCLES));
    bool open = true;
    int  ipv  = -1;
    sgate_state(gate, read_ns, open, ipv);
    if (!open) {
      filter.gate_drop++;
      result.filter = FilterVerdict::gate_drop;
      return;
    }
    if (ipv >= 0) result.cls = ipv;
  }

  // END checks only for a frame that ended good
  if (result.error != RxError::none) {
    result.filter = FilterVerdict::none;
    return;
  }

  if (filter.max_sdu && result.stored > filter.max_sdu) {
    filter.sdu_drop++;
    if (filter.cfg & RBT_FILTER_BLOCK_OVERSIZE) {
      filter.blocked       = true;
      filter.blocked_cycle = frame.last_cycle;
      filter.blocked_port  = port;
    }
    result.filter   = FilterVerdict::sdu_drop;
    result.end_drop = true;
    return;
  }

  if (filter.cfg & (1u << 8)) {
    int         meter_index = static_cast<int>((filter.cfg >> 9) & 0xFFu);
    MeterModel& meter       = meters[meter_index];
    meter_update(meter, frame.last_cycle);
    int64_t size   = int64_t(result.stored) << 20;
    int64_t margin = 0;
    Color   color  = meter_color(meter, size, dei, margin);
    if (margin < meter_tolerance(meter_index))
      throw Failure(format("testbench: frame id %u meets meter %d %.3f bytes from a bucket threshold", frame.id,
                           meter_index, double(margin) / double(1 << 20)));
    result.color = color;
    if (trace)
      std::printf("model: id %u meter %d %zu bytes dei %d committed %.3f excess %.3f color %d\n", frame.id,
                  meter_index, result.stored, dei, double(meter.committed) / (1 << 20),
                  double(meter.excess) / (1 << 20), static_cast<int>(color));
    if (color == Color::green) {
      meter.committed -= size;
      meter.green++;
      meter.green_bytes += result.stored;
    } else if (color == Color::yellow) {
      meter.excess -= size;
      meter.yellow++;
    } else {
      meter.red++;
      if (meter.cfg & RBT_METER_MARK_ALL_RED) meter.cfg |= RBT_METER_RED_STATE;
    }
    if (color == Color::red || (color == Color::yellow && (meter.cfg & RBT_METER_DROP_YELLOW))) {
      filter.red_drop++;
      result.filter   = FilterVerdict::red_drop;
      result.end_drop = true;
      return;
    }
    if (color == Color::yellow) dei = true;
  }
  filter.passing++;
}

// ----------------------------------------------------------------------------
// FRER registers
// ----------------------------------------------------------------------------
void BridgeModel::frer_write(uint32_t offset, uint32_t data) {
  if (offset < 0x1000) {
    int handle = static_cast<int>(offset >> 2);
    if (data & ((1u << 8) | (1u << 24))) frer_sel_[handle] = data;
    else frer_sel_.erase(handle);
    return;
  }
  if (offset < 0x1400) {
    gen_next[(offset - 0x1000) >> 2] = static_cast<uint16_t>(data);
    return;
  }
  if (offset < 0x4000 || offset >= 0x8000) return;

  int            index    = static_cast<int>((offset - 0x4000) >> 6);
  RecoveryModel& function = recovery[index];
  frer_advance(now_cycle);
  switch (offset & 0x3F) {
    case 0x00:
      if (!function.held.empty())
        throw Failure(format("not modelled: RCV_CFG of function %d written while frames are held", index));
      function.cfg        = data & 0x13Fu;
      function.take_any   = true;
      function.hold_timer = false;
      function.resets++;
      break;
    case 0x04: function.reset_us = data & 0xFFFFu; break;
    case 0x08: function.hold_us = data & 0xFFFFu; break;
  }
}

// ----------------------------------------------------------------------------
// Recovery timeouts
// ----------------------------------------------------------------------------
// A timeout fires between its setting and 2 us later. Every timeout that is
// certain to have fired by the given cycle is applied, and a cycle inside a
// window fails the test, because the outcome would be a guess.
void BridgeModel::frer_advance(uint64_t cycle) {
  for (int index = 0; index < NUM_FUNCTIONS; index++) {
    RecoveryModel& function = recovery[index];
    for (;;) {
      bool     hold_armed  = function.hold_timer && function.hold_us;
      bool     reset_armed = !function.take_any && function.reset_us;
      uint64_t hold_at     = function.hold_start + function.hold_us * CYCLES_PER_US;
      uint64_t reset_at    = function.last_pass + function.reset_us * CYCLES_PER_US;
      if (!hold_armed && !reset_armed) break;
      bool     hold_first = hold_armed && (!reset_armed || hold_at <= reset_at);
      uint64_t due        = hold_first ? hold_at : reset_at;
      if (cycle + TIMEOUT_SLACK < due) break;
      if (cycle <= due + TIMEOUT_SPREAD + TIMEOUT_SLACK)
        throw Failure(format("testbench: cycle %llu lies in the %s timeout window of recovery function %d "
                             "(due at cycle %llu)",
                             (unsigned long long)cycle, hold_first ? "hold" : "reset", index,
                             (unsigned long long)due));
      if (hold_first) {
        give_up_to(function, static_cast<uint16_t>(function.highest + 1));
        function.hold_timer = false;
      } else {
        if (!function.held.empty())
          throw Failure(format("not modelled: reset timeout of function %d with frames held", index));
        function.take_any = true;
        function.resets++;
        function.timeout_resets++;
      }
    }
  }
}

bool BridgeModel::frer_settled(int index, uint64_t cycle) const {
  const RecoveryModel& function = recovery[index];
  auto clear_of = [&](uint64_t due) {
    return cycle + TIMEOUT_SLACK < due || cycle > due + TIMEOUT_SPREAD + TIMEOUT_SLACK;
  };
  if (function.hold_timer && function.hold_us &&
      !clear_of(function.hold_start + function.hold_us * CYCLES_PER_US))
    return false;
  if (!function.take_any && function.reset_us && !clear_of(function.last_pass + function.reset_us * CYCLES_PER_US))
    return false;
  return true;
}

// A frame released by the hold timeout shows that the timeout fired, so the
// model applies it as soon as the cycle has reached the window.
bool BridgeModel::frer_hold_expired(int index, uint64_t cycle) {
  RecoveryModel& function = recovery[index];
  if (!function.hold_timer || !function.hold_us) return false;
  if (cycle + TIMEOUT_SLACK < function.hold_start + function.hold_us * CYCLES_PER_US) return false;
  give_up_to(function, static_cast<uint16_t>(function.highest + 1));
  function.hold_timer = false;
  return true;
}

// ----------------------------------------------------------------------------
// Release stage
// ----------------------------------------------------------------------------
void BridgeModel::release(RecoveryModel& function, uint32_t id) { function.release.push_back(id); }

void BridgeModel::release_run(RecoveryModel& function) {
  for (auto found = function.held.find(function.next); found != function.held.end();
       found = function.held.find(function.next)) {
    release(function, found->second);
    function.held.erase(found);
    function.next++;
  }
  if (function.held.empty()) function.hold_timer = false;
}

void BridgeModel::give_up_to(RecoveryModel& function, uint16_t target) {
  while (function.next != target) {
    auto found = function.held.find(function.next);
    if (found != function.held.end()) {
      release(function, found->second);
      function.held.erase(found);
    } else {
      function.lost++;
    }
    function.next++;
  }
  release_run(function);
}

// ----------------------------------------------------------------------------
// Vector recovery of one frame
// ----------------------------------------------------------------------------
void BridgeModel::recover_frame(Prediction& result, const Frame& frame, int index) {
  RecoveryModel& function = recovery[index];
  uint64_t       cycle    = frame.last_cycle;
  frer_advance(cycle);

  if (trace)
    std::printf("model: id %u function %d number %d at cycle %llu, take_any %d highest %u next %u held %zu\n",
                frame.id, index, result.header.rtag ? result.header.seq : -1, (unsigned long long)cycle,
                function.take_any, function.highest, function.next, function.held.size());
  if (!result.header.rtag) {
    function.tagless++;
    result.recovery = RecoveryVerdict::tagless;
    return;
  }

  uint16_t seq    = result.header.seq;
  int      length = function.length();
  uint32_t full   = length >= 32 ? 0xFFFFFFFFu : (1u << length) - 1;
  bool     taken  = function.take_any;
  if (taken) {
    function.take_any = false;
    function.highest  = seq;
    function.history  = full;
    function.next     = seq;
  } else {
    int delta = static_cast<int16_t>(static_cast<uint16_t>(seq - function.highest));
    if (delta >= length || delta <= -length) {
      function.rogue++;
      result.recovery = RecoveryVerdict::rogue;
      return;
    }
    if (delta > 0) {
      for (int i = length - delta; i < length; i++)
        if (!((function.history >> i) & 1u) && !function.in_order()) function.lost++;
      function.history  = static_cast<uint32_t>(((uint64_t(function.history) << delta) | 1u) & full);
      function.highest  = seq;
    } else {
      if ((function.history >> -delta) & 1u) {
        function.discarded++;
        result.recovery = RecoveryVerdict::duplicate;
        return;
      }
      function.history |= 1u << -delta;
      function.out_of_order++;
    }
  }

  if (!function.in_order()) {
    function.passed++;
    function.last_pass = cycle;
    release(function, frame.id);
    result.recovery = RecoveryVerdict::pass;
    return;
  }

  int ahead = static_cast<int16_t>(static_cast<uint16_t>(seq - function.next));
  if (ahead < 0) {
    function.discarded++;
    result.recovery = RecoveryVerdict::behind;
    return;
  }
  function.passed++;
  function.last_pass = cycle;
  if (ahead == 0) {
    release(function, frame.id);
    function.next++;
    release_run(function);
    result.recovery = RecoveryVerdict::pass;
    return;
  }

  bool was_empty = function.held.empty();
  function.held[seq] = frame.id;
  result.recovery    = RecoveryVerdict::held;
  if (was_empty) {
    function.hold_timer = true;
    function.hold_start = cycle;
  }
  if (ahead >= length) {
    give_up_to(function, static_cast<uint16_t>(seq - length + 1));
    if (!function.held.empty()) {
      function.hold_timer = true;
      function.hold_start = cycle;
    }
  }
}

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
// Buffer admission at the header
// ----------------------------------------------------------------------------
// A class takes a frame when a maximum-size frame and one node per copy fit
// either its own reserved pool or its shared limit and the free shared pool.
bool BridgeModel::buffer_admit(uint32_t id, const Prediction& result, bool& refused) {
  int     cls     = -1;
  int32_t copies  = 0;
  for (int egress = 0; egress < NUM_PORTS; egress++) {
    if (!(result.mask & (1u << egress))) continue;
    int copy = copy_class(egress, result.cls, result.handle);
    if (cls >= 0 && copy != cls) throw Failure(format("not modelled: frame id %u charged to two classes", id));
    cls = copy;
    copies++;
  }

  auto fits = [&](auto used_of, auto reserved_of, auto shared_max_of, int64_t total, int64_t need) {
    int64_t shared_pool = total;
    int64_t shared_used = 0;
    for (int c = 0; c < NUM_CLASSES; c++) {
      int64_t used     = used_of(c);
      int64_t reserved = reserved_of(c);
      shared_pool -= reserved;
      shared_used += std::max<int64_t>(0, used - reserved);
    }
    int64_t used     = used_of(cls);
    int64_t reserved = reserved_of(cls);
    int64_t own      = std::max<int64_t>(0, used - reserved);
    if (reserved - std::min(used, reserved) >= need) return true;
    return own + need <= shared_max_of(cls) && shared_pool - shared_used >= need;
  };
  bool cells_fit = fits([&](int c) { return int64_t(usage[c].cells); }, [&](int c) { return int64_t(cell_reserved[c]); },
                        [&](int c) { return int64_t(cell_shared_max[c]); }, int64_t(TOTAL_CELLS), MAX_FRAME_CELLS);
  bool nodes_fit = fits([&](int c) { return int64_t(usage[c].nodes); }, [&](int c) { return int64_t(node_reserved[c]); },
                        [&](int c) { return int64_t(node_shared_max[c]); }, int64_t(TOTAL_NODES), copies);
  if (cells_fit && nodes_fit) return true;

  // The specification names the counter of a refused frame only for frames
  // that would otherwise be stored.
  if (result.error != RxError::none)
    throw Failure(format("testbench: frame id %u with a receive error meets a full class %d", id, cls));
  if (result.filter != FilterVerdict::none)
    throw Failure(format("not modelled: filtered frame id %u refused by the buffer", id));
  usage[cls].drops++;
  for (int egress = 0; egress < NUM_PORTS; egress++)
    if (result.mask & (1u << egress)) queue_drops[egress * NUM_CLASSES + cls]++;
  refused = true;
  return false;
}

uint32_t BridgeModel::free_cells() const {
  uint32_t used = 0;
  for (const ClassUsage& item : usage) used += item.cells;
  return TOTAL_CELLS - used;
}

uint32_t BridgeModel::free_nodes() const {
  uint32_t used = 0;
  for (const ClassUsage& item : usage) used += item.nodes;
  return TOTAL_NODES - used;
}

void BridgeModel::on_transmit(uint32_t id, int port) {
  auto found = stored_frames.find(id);
  if (found == stored_frames.end() || !(found->second.ports & (1u << port))) return;
  StoredFrame& held = found->second;
  held.ports = static_cast<uint8_t>(held.ports & ~(1u << port));
  usage[held.cls].nodes--;
  queue_depth[port * NUM_CLASSES + held.cls]--;
  if (held.ports) return;
  usage[held.cls].cells -= held.cells;
  stored_frames.erase(found);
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

  // filtering and policing
  bool cut_allowed  = (buf_ctrl & RBT_BUF_CUT_THROUGH_EN) != 0 && mask != 0;
  bool received_dei = dei;
  if (result.handle >= 0) filter_frame(result, frame, port, dei);
  bool start_drop = result.filter == FilterVerdict::gate_drop;
  bool refused    = refused_ids.count(frame.id) != 0;
  bool admitted   = false;
  if (buffer_tracked && !start_drop && !refused && mask != 0) admitted = buffer_admit(frame.id, result, refused);
  bool forwarded  = result.error == RxError::none && !start_drop && !result.end_drop && !refused && mask != 0;

  // sequence generation, numbered in the order frames end
  uint32_t sel = 0;
  if (frer_en && result.handle >= 0 && frer_sel_.count(result.handle)) sel = frer_sel_[result.handle];
  bool generating = (sel & (1u << 8)) != 0;
  bool recovering = (sel & (1u << 24)) != 0;
  if (generating && recovering)
    throw Failure(format("not modelled: handle %d with both generation and recovery", result.handle));
  if (generating && result.end_drop && cut_allowed)
    throw Failure(format("not modelled: generation handle %d dropped at its end while it may be cut through",
                         result.handle));
  bool numbered = generating && forwarded;
  if (numbered) {
    uint16_t& next = gen_next[sel & 0xFFu];
    header.seq     = next;
    next           = static_cast<uint16_t>(next + 1);
  }

  // recovery, for frames that ended good and were stored
  if (recovering && forwarded) {
    recover_frame(result, frame, static_cast<int>((sel >> 16) & 0xFFu));
  }
  bool discarded = result.recovery == RecoveryVerdict::duplicate || result.recovery == RecoveryVerdict::rogue ||
                   result.recovery == RecoveryVerdict::behind;
  if (start_drop || refused || discarded) {
    result.cut_through = false;
    return result;
  }

  // stored frame and copies
  Bytes stored(bytes.begin(), bytes.begin() + std::min<size_t>(12, bytes.size()));
  if (bytes.size() >= header.ether_offset)
    stored.insert(stored.end(), bytes.begin() + header.ether_offset, bytes.end());
  bool keep_rtag = frer_en && !recovering && (header.rtag || numbered);

  bool cut = cut_allowed && !recovering;
  for (int egress = 0; egress < NUM_PORTS; egress++) {
    if (!(mask & (1u << egress))) continue;
    Copy copy;
    copy.port    = egress;
    copy.cls     = copy_class(egress, result.cls, result.handle);
    copy.express = !preempt_en || ((express_map[egress] >> copy.cls) & 1u);
    copy.oversize = result.stored > qmax_sdu[egress][copy.cls];
    if (bytes.size() >= 14) copy.bytes = rebuild(stored, header, vid, dei, egress, copy.cls, keep_rtag);
    if (!copy.express || (fast_port(egress) && !fast_port(port))) cut = false;
    result.copies.push_back(std::move(copy));
  }
  result.cut_through = cut;

  // transmit counters and stored cells
  // A stored copy longer than QMAX_SDU of its class is discarded at the head
  // of its queue, while a cut-through copy ends with tuser at QMAX_SDU.
  bool oversize = false;
  for (const Copy& copy : result.copies) {
    PortCounters& egress = counters[copy.port];
    if (forwarded && copy.oversize) {
      oversize = true;
      if (cut) {
        egress.sdu_drops_maybe++;
        egress.tx_aborts_max++;
      } else {
        egress.sdu_drops++;
      }
    } else if (forwarded) {
      egress.tx_frames++;
      egress.tx_octets += copy.bytes.size();
    } else if (cut) {
      egress.tx_aborts_max++;
    }
  }
  if (admitted && forwarded && oversize)
    throw Failure(format("not modelled: frame id %u above QMAX_SDU while the model follows the occupancy", frame.id));
  if (admitted && forwarded) {
    StoredFrame& held = stored_frames[frame.id];
    held.cls          = result.copies.front().cls;
    held.cells        = static_cast<uint32_t>((result.stored + CELL_BYTES - 1) / CELL_BYTES);
    held.ports        = mask;
    usage[held.cls].cells += held.cells;
    usage[held.cls].nodes += static_cast<uint32_t>(result.copies.size());
    for (const Copy& copy : result.copies) {
      queue_depth[copy.port * NUM_CLASSES + copy.cls]++;
      held.octets[copy.port] = static_cast<uint32_t>(copy.bytes.size());
    }
  }

  // A cut-through copy has sent its tag before the meter colors the frame
  // yellow, so it may keep the received DEI.
  if (cut && dei != received_dei && bytes.size() >= 14)
    for (Copy& copy : result.copies)
      copy.alternate = rebuild(stored, header, vid, received_dei, copy.port, copy.cls, keep_rtag);
  return result;
}

}  // namespace tb
