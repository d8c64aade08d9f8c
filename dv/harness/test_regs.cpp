// ============================================================================
// test_regs.cpp : register map checked against the interface tables
// ============================================================================
#include <algorithm>
#include <chrono>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "rbt_regs.h"
#include "tb_env.h"

namespace tb {

void test_regs_map(Env& env);

namespace {

constexpr uint64_t ACCESS_LIMIT = 200000;
constexpr uint32_t ALL_ONES     = 0xFFFFFFFFu;
constexpr int      SAMPLES      = 24;

enum class Kind { ro, rw, wo, w1c };

// One register, repeated count times at stride and, inside that, inner
// times at inner_stride. Patterns replace the default write values where the
// field has a legal range, and refused values lie outside it. A read-only
// register with an unknown reset value has known_reset false.
struct Register {
  const char*           name;
  uint32_t              address;
  Kind                  kind;
  uint32_t              reset;
  uint32_t              mask;
  uint32_t              count        = 1;
  uint32_t              stride       = 0;
  uint32_t              inner        = 1;
  uint32_t              inner_stride = 0;
  std::vector<uint32_t> patterns     = {};
  bool                  known_reset  = true;
  bool                  no_write     = false;
  std::vector<uint32_t> refused      = {};
};

// ----------------------------------------------------------------------------
// The tables of the Registers section
// ----------------------------------------------------------------------------
std::vector<Register> register_map(const Env& env) {
  uint32_t build = (env.frer_en ? RBT_BUILD_FRER : 0) | (env.preempt_en ? RBT_BUILD_PREEMPT : 0);
  std::vector<Register> map = {
      // global
      {"ID", RBT_ID, Kind::ro, RBT_ID_VALUE, ALL_ONES},
      {"VERSION", RBT_VERSION, Kind::ro, RBT_VERSION_VALUE, ALL_ONES},
      {"BUILD", RBT_BUILD, Kind::ro, build, ALL_ONES},
      {"STATUS", RBT_STATUS, Kind::ro, RBT_STATUS_INIT_DONE, ALL_ONES},
      {"IRQ_STATUS", RBT_IRQ_STATUS, Kind::w1c, 0, 0x1F},
      {"IRQ_ENABLE", RBT_IRQ_ENABLE, Kind::rw, 0, 0x1F},
      {"SCRATCH", RBT_SCRATCH, Kind::rw, 0, ALL_ONES},

      // ingress ports and stream table
      {"PORT_CFG", RBT_IN_PORT_CFG(0), Kind::rw, 0xFF0001, 0xFF7FFF, 8, 0x40},
      {"PCP_MAP", RBT_IN_PCP_MAP(0), Kind::rw, 0xFAC688, 0xFFFFFF, 8, 0x40},
      {"RX_FRAMES_LO", RBT_IN_RX_FRAMES_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_FRAMES_HI", RBT_IN_RX_FRAMES_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_OCTETS_LO", RBT_IN_RX_OCTETS_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_OCTETS_HI", RBT_IN_RX_OCTETS_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_ERR_FCS", RBT_IN_RX_ERR_FCS(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_ERR_RUNT", RBT_IN_RX_ERR_RUNT(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_ERR_OVER", RBT_IN_RX_ERR_OVER(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"RX_ERR_KEEP", RBT_IN_RX_ERR_KEEP(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"KEY_LO", RBT_ST_KEY_LO, Kind::rw, 0, ALL_ONES},
      {"KEY_HI", RBT_ST_KEY_HI, Kind::rw, 0, 0x8FFFFFFF},
      {"ENTRY", RBT_ST_ENTRY, Kind::rw, 0, 0xFF03FF},
      {"CMD", RBT_ST_CMD, Kind::wo, 0, 0, 1, 0, 1, 0, {}, true, true},
      {"CMD_STATUS", RBT_ST_CMD_STATUS, Kind::ro, 0, ALL_ONES},
      {"COUNT", RBT_ST_COUNT, Kind::ro, 0, ALL_ONES},

      // PSFP: blocked and RED_STATE are cleared by 0 and ignore 1
      {"FILTER_CFG", RBT_PSFP_FILTER_CFG(0), Kind::rw, 0, 0x3FFFF, 1024, 0x20},
      {"MAX_SDU", RBT_PSFP_MAX_SDU(0), Kind::rw, 0, 0x7FF, 1024, 0x20},
      {"MATCHING", RBT_PSFP_MATCHING(0), Kind::ro, 0, ALL_ONES, 1024, 0x20},
      {"PASSING", RBT_PSFP_PASSING(0), Kind::ro, 0, ALL_ONES, 1024, 0x20},
      {"GATE_DROP", RBT_PSFP_GATE_DROP(0), Kind::ro, 0, ALL_ONES, 1024, 0x20},
      {"SDU_DROP", RBT_PSFP_SDU_DROP(0), Kind::ro, 0, ALL_ONES, 1024, 0x20},
      {"RED_DROP", RBT_PSFP_RED_DROP(0), Kind::ro, 0, ALL_ONES, 1024, 0x20},
      {"CIR", RBT_METER_CIR(0), Kind::rw, 0, ALL_ONES, 256, 0x20},
      {"CBS", RBT_METER_CBS(0), Kind::rw, 0, 0xFFFFFF, 256, 0x20},
      {"EIR", RBT_METER_EIR(0), Kind::rw, 0, ALL_ONES, 256, 0x20},
      {"EBS", RBT_METER_EBS(0), Kind::rw, 0, 0xFFFFFF, 256, 0x20},
      {"METER_CFG", RBT_METER_CFG(0), Kind::rw, 0, 0xF, 256, 0x20},
      {"SG_CTRL", RBT_SG_CTRL(0), Kind::rw, 0x4, 0x7D, 64, 0x100, 1, 0, {0xFFFFFFFD, 0x28, 0}},
      {"SG_BASE_LO", RBT_SG_BASE_LO(0), Kind::rw, 0, ALL_ONES, 64, 0x100},
      {"SG_BASE_HI", RBT_SG_BASE_HI(0), Kind::rw, 0, ALL_ONES, 64, 0x100},
      {"SG_CYCLE", RBT_SG_CYCLE(0), Kind::rw, 0, ALL_ONES, 64, 0x100},
      {"SG_CYCLE_EXT", RBT_SG_CYCLE_EXT(0), Kind::rw, 0, ALL_ONES, 64, 0x100},
      {"SG_LEN", RBT_SG_LEN(0), Kind::rw, 0, 0x1F, 64, 0x100, 1, 0, {0xFFFFFFF0, 0x1, 0x9}},
      {"SG_STATUS", RBT_SG_STATUS(0), Kind::ro, 0x4, ALL_ONES, 64, 0x100},
      {"SG_OPER_CYCLE", RBT_SG_OPER_CYCLE(0), Kind::ro, 0, ALL_ONES, 64, 0x100},
      {"SG_CHANGE_LO", RBT_SG_CHANGE_LO(0), Kind::ro, 0, ALL_ONES, 64, 0x100},
      {"SG_CHANGE_HI", RBT_SG_CHANGE_HI(0), Kind::ro, 0, ALL_ONES, 64, 0x100},
      {"SG_ADMIN", RBT_SG_ADMIN(0, 0), Kind::rw, 0, 0xFFFFFF1F, 64, 0x100, 16, 4},
      {"SG_OPER", RBT_SG_OPER(0, 0), Kind::ro, 0, ALL_ONES, 64, 0x100, 16, 4},

      // FRER
      {"FRER_SEL", RBT_FRER_SEL(0), Kind::rw, 0, 0x1FF01FF, 1024, 4},
      {"GEN_SEQ", RBT_FRER_GEN_SEQ(0), Kind::rw, 0, 0xFFFF, 256, 4},
      {"RCV_CFG", RBT_FRER_RCV_CFG(0), Kind::rw, 0x2, 0x13F, 256, 0x40, 1, 0, {0xFFFFFF20, 0x2, 0x111}},
      {"RCV_RESET", RBT_FRER_RCV_RESET(0), Kind::rw, 0, 0xFFFF, 256, 0x40},
      {"RCV_HOLD", RBT_FRER_RCV_HOLD(0), Kind::rw, 0, 0xFFFF, 256, 0x40},
      {"RCV_STATUS", RBT_FRER_RCV_STATUS(0), Kind::ro, 0x10000, ALL_ONES, 256, 0x40},
      {"PASSED", RBT_FRER_PASSED(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"DISCARDED", RBT_FRER_DISCARDED(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"OUT_OF_ORD", RBT_FRER_OUT_OF_ORD(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"ROGUE", RBT_FRER_ROGUE(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"LOST", RBT_FRER_LOST(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"TAGLESS", RBT_FRER_TAGLESS(0), Kind::ro, 0, ALL_ONES, 256, 0x40},
      {"RESETS", RBT_FRER_RESETS(0), Kind::ro, 0, ALL_ONES, 256, 0x40},

      // buffer: one class at a time keeps the reserved sums legal
      {"CELL_RESERVED", RBT_BUF_CELL_RESERVED(0), Kind::rw, 0, 0xFFF, 8, 0x10, 1, 0, {0xFFFFF800, 0x555}},
      {"CELL_SHARED_MAX", RBT_BUF_CELL_SHARED_MAX(0), Kind::rw, 2048, 0xFFF, 8, 0x10},
      {"NODE_RESERVED", RBT_BUF_NODE_RESERVED(0), Kind::rw, 0, 0x1FFF, 8, 0x10, 1, 0, {0xFFFFF000, 0xAAA}},
      {"NODE_SHARED_MAX", RBT_BUF_NODE_SHARED_MAX(0), Kind::rw, 4096, 0x1FFF, 8, 0x10},
      {"PORT_BE_CLASS", RBT_BUF_PORT_BE_CLASS(0), Kind::rw, 0, 0x7, 8, 0x10},
      {"RESERVED_CLASSES", RBT_BUF_RESERVED_CLASSES(0), Kind::rw, 0, 0xFF, 8, 0x10},
      {"BUF_CTRL", RBT_BUF_CTRL, Kind::rw, 1, 0x1},
      {"FREE_CELLS", RBT_BUF_FREE_CELLS, Kind::ro, 2048, ALL_ONES},
      {"FREE_NODES", RBT_BUF_FREE_NODES, Kind::ro, 4096, ALL_ONES},
      {"READ_WAIT_MAX", RBT_BUF_READ_WAIT_MAX, Kind::w1c, 0, 0x3FF},
      {"CELLS_USED", RBT_BUF_CELLS_USED(0), Kind::ro, 0, ALL_ONES, 8, 0x10},
      {"NODES_USED", RBT_BUF_NODES_USED(0), Kind::ro, 0, ALL_ONES, 8, 0x10},
      {"CLASS_DROPS", RBT_BUF_CLASS_DROPS(0), Kind::ro, 0, ALL_ONES, 8, 0x10},
      {"QUEUE_DEPTH", RBT_BUF_QUEUE_DEPTH(0), Kind::ro, 0, ALL_ONES, 64, 4},
      {"QUEUE_DROPS", RBT_BUF_QUEUE_DROPS(0), Kind::ro, 0, ALL_ONES, 64, 4},

      // scheduler: CONFIG_CHANGE is never set, an entry operation stays
      // within its three values and QMAX_SDU at 60 or above
      {"PORT_CTRL", RBT_SCH_PORT_CTRL(0), Kind::rw, 0xFF00, 0xFF01, 8, 0x1000, 1, 0, {0xFFFFFFFD, 0x5A00}},
      {"ADMIN_BASE_LO", RBT_SCH_ADMIN_BASE_LO(0), Kind::rw, 0, ALL_ONES, 8, 0x1000},
      {"ADMIN_BASE_HI", RBT_SCH_ADMIN_BASE_HI(0), Kind::rw, 0, ALL_ONES, 8, 0x1000},
      {"ADMIN_CYCLE", RBT_SCH_ADMIN_CYCLE(0), Kind::rw, 0, ALL_ONES, 8, 0x1000},
      {"ADMIN_CYCLE_EXT", RBT_SCH_ADMIN_CYCLE_EXT(0), Kind::rw, 0, ALL_ONES, 8, 0x1000},
      {"ADMIN_LEN", RBT_SCH_ADMIN_LEN(0), Kind::rw, 0, 0xFF, 8, 0x1000, 1, 0, {0xFFFFFF80, 0x1, 0x55}},
      {"LIST_STATUS", RBT_SCH_LIST_STATUS(0), Kind::ro, 0xFF00, ALL_ONES, 8, 0x1000},
      {"OPER_CYCLE", RBT_SCH_OPER_CYCLE(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"OPER_CYCLE_EXT", RBT_SCH_OPER_CYCLE_EXT(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"OPER_BASE_LO", RBT_SCH_OPER_BASE_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"OPER_BASE_HI", RBT_SCH_OPER_BASE_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"OPER_LEN", RBT_SCH_OPER_LEN(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"CHANGE_LO", RBT_SCH_CHANGE_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"CHANGE_HI", RBT_SCH_CHANGE_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"CHANGE_MIN_LO", RBT_SCH_CHANGE_MIN_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"CHANGE_MIN_HI", RBT_SCH_CHANGE_MIN_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"EXPRESS_MAP", RBT_SCH_EXPRESS_MAP(0), Kind::rw, 0xFF, 0xFF, 8, 0x1000},
      {"SDU_DROPS", RBT_SCH_SDU_DROPS(0), Kind::ro, 0, ALL_ONES, 8, 0x1000},
      {"QMAX_SDU", RBT_SCH_QMAX_SDU(0, 0), Kind::rw, 1518, 0x7FF, 8, 0x1000, 8, 4,
       {ALL_ONES, 60, 0xA5A5A5A5u, 0x5A5A5A5Au}},
      {"CBS_CFG", RBT_SCH_CBS_CFG(0, 0), Kind::rw, 0, 0x107, 8, 0x1000, 2, 0x20},
      {"CBS_IDLE", RBT_SCH_CBS_IDLE(0, 0), Kind::rw, 0, ALL_ONES, 8, 0x1000, 2, 0x20},
      {"CBS_SEND", RBT_SCH_CBS_SEND(0, 0), Kind::rw, 0, ALL_ONES, 8, 0x1000, 2, 0x20},
      {"CBS_HI", RBT_SCH_CBS_HI(0, 0), Kind::rw, 0, ALL_ONES, 8, 0x1000, 2, 0x20},
      {"CBS_LO", RBT_SCH_CBS_LO(0, 0), Kind::rw, 0, ALL_ONES, 8, 0x1000, 2, 0x20},
      {"OPER_SUM", RBT_SCH_OPER_SUM(0, 0), Kind::ro, 0, ALL_ONES, 8, 0x1000, 32, 4},
      {"ADMIN_SUM", RBT_SCH_ADMIN_SUM(0, 0), Kind::ro, 0, ALL_ONES, 8, 0x1000, 32, 4},
      {"ADMIN_ENTRY", RBT_SCH_ADMIN_ENTRY(0, 0), Kind::rw, 0, 0x3FF, 8, 0x1000, 128, 8, {0xFFFFFEFF, 0x1A5}},
      {"ADMIN_INTERVAL", RBT_SCH_ADMIN_ENTRY(0, 0) + 4, Kind::rw, 0, ALL_ONES, 8, 0x1000, 128, 8},
      {"OPER_ENTRY", RBT_SCH_OPER_ENTRY(0, 0), Kind::ro, 0, ALL_ONES, 8, 0x1000, 128, 8},
      {"OPER_INTERVAL", RBT_SCH_OPER_ENTRY(0, 0) + 4, Kind::ro, 0, ALL_ONES, 8, 0x1000, 128, 8},
      {"TIME_STEP_THRESH", RBT_SCH_TIME_STEP_THRESH, Kind::rw, 16, ALL_ONES, 1, 0, 1, 0, {16, 0, 3, 10}, true, false,
       {17, 1000, ALL_ONES}},
      {"TIME_LO", RBT_SCH_TIME_LO, Kind::ro, 0, ALL_ONES, 1, 0, 1, 0, {}, false},
      {"TIME_HI", RBT_SCH_TIME_HI, Kind::ro, 0, ALL_ONES, 1, 0, 1, 0, {}, false},
      {"STEP_COUNT", RBT_SCH_STEP_COUNT, Kind::ro, 0, ALL_ONES},

      // editor
      {"UNTAG", RBT_ED_UNTAG(0), Kind::rw, 0x10001, 0x10FFF, 8, 0x40},
      {"CLASS_PCP_MAP", RBT_ED_CLASS_PCP_MAP(0), Kind::rw, 0xFAC688, 0xFFFFFF, 8, 0x40},
      {"TX_FRAMES_LO", RBT_ED_TX_FRAMES_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"TX_FRAMES_HI", RBT_ED_TX_FRAMES_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"TX_OCTETS_LO", RBT_ED_TX_OCTETS_LO(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"TX_OCTETS_HI", RBT_ED_TX_OCTETS_HI(0), Kind::ro, 0, ALL_ONES, 8, 0x40},
      {"TX_ABORTS", RBT_ED_TX_ABORTS(0), Kind::ro, 0, ALL_ONES, 8, 0x40},

      // admission: REQ_PUSH would queue a request, so it is only read
      {"REQ_HANDLE", RBT_AD_REQ_HANDLE, Kind::rw, 0, 0x3FF},
      {"REQ_CTRL", RBT_AD_REQ_CTRL, Kind::rw, 0, 0x377},
      {"REQ_MAX_FRAME", RBT_AD_REQ_MAX_FRAME, Kind::rw, 0, 0x7FF},
      {"REQ_FPI", RBT_AD_REQ_FPI, Kind::rw, 0, 0xFFFF},
      {"REQ_ACC_LAT", RBT_AD_REQ_ACC_LAT, Kind::rw, 0, ALL_ONES},
      {"REQ_BUDGET", RBT_AD_REQ_BUDGET, Kind::rw, 0, ALL_ONES},
      {"REQ_PUSH", RBT_AD_REQ_PUSH, Kind::wo, 0, 0, 1, 0, 1, 0, {}, true, true},
      {"RES_STATUS", RBT_AD_RES_STATUS, Kind::ro, 0, ALL_ONES},
      {"RES_BOUND_OPER", RBT_AD_RES_BOUND_OPER, Kind::ro, 0, ALL_ONES},
      {"RES_BOUND_ADMIN", RBT_AD_RES_BOUND_ADMIN, Kind::ro, 0, ALL_ONES},
      {"RES_POP", RBT_AD_RES_POP, Kind::wo, 0, 0},
      {"BRIDGE_DELAY", RBT_AD_BRIDGE_DELAY, Kind::ro, RBT_AD_BRIDGE_DELAY_VALUE, ALL_ONES},
      {"ACCEPTED", RBT_AD_ACCEPTED, Kind::ro, 0, ALL_ONES},
      {"REFUSED_BUDGET", RBT_AD_REFUSED(RBT_AD_BUDGET), Kind::ro, 0, ALL_ONES},
      {"REFUSED_BREAKS", RBT_AD_REFUSED(RBT_AD_BREAKS), Kind::ro, 0, ALL_ONES},
      {"REFUSED_SHAPED", RBT_AD_REFUSED(RBT_AD_SHAPED), Kind::ro, 0, ALL_ONES},
      {"REFUSED_DUPLICATE", RBT_AD_REFUSED(RBT_AD_DUPLICATE), Kind::ro, 0, ALL_ONES},
      {"REFUSED_UNKNOWN", RBT_AD_REFUSED(RBT_AD_UNKNOWN), Kind::ro, 0, ALL_ONES},
      {"REFUSED_CYCLE", RBT_AD_REFUSED(RBT_AD_CYCLE), Kind::ro, 0, ALL_ONES},
      {"REFUSED_INFINITE", RBT_AD_REFUSED(RBT_AD_INFINITE_BW), Kind::ro, 0, ALL_ONES},
      {"REFUSED_BAD_REQUEST", RBT_AD_REFUSED(RBT_AD_BAD_REQUEST), Kind::ro, 0, ALL_ONES},
      {"LIST_ACCEPTED", RBT_AD_LIST_ACCEPTED, Kind::ro, 0, ALL_ONES},
      {"LIST_REFUSED", RBT_AD_LIST_REFUSED, Kind::ro, 0, ALL_ONES},
      {"RESIDUE", RBT_AD_RESIDUE(0), Kind::rw, 143, 0x7FF, 8, 4},
      {"BOUND", RBT_AD_BOUND(0, 0), Kind::ro, RBT_AD_INFINITE, ALL_ONES, 64, 4},
      {"HEADROOM", RBT_AD_HEADROOM(0, 0), Kind::ro, ALL_ONES, ALL_ONES, 64, 4},
      {"ADMITTED", RBT_AD_ADMITTED(0), Kind::ro, 0, ALL_ONES, 1024, 4},
  };
  return map;
}

// Offsets inside a window that no register holds, and addresses outside
// every window
const uint32_t UNMAPPED[] = {
    0x0001C,  0x00020,  0x00100,  0x0FFFC,  0x10028,  0x1003C,  0x10200,  0x11018,  0x1FFFC,
    0x2001C,  0x27FFC,  0x28014,  0x2A000,  0x2C028,  0x2C0C0,  0x30000 + 0x1400,  0x3402C,
    0x38000,  0x40080,  0x40180,  0x40210,  0x40380,  0x40600,  0x50048,  0x5005C,  0x500B4,
    0x50300,  0x58000 + 0x10,  0x5F000,  0x6001C,  0x60200,  0x7001C,  0x70034,  0x70120,
    0x70300,  0x70500,  0x71600,  0x7FFFC,  0x80000,  0x9000C,  0xF0018,  0x00002,  0x10001,
    0x70003,  0x100018, 0x80000000u, 0xFFF00000u, 0x7006C,
};

// ----------------------------------------------------------------------------
// Access without the bridge model, which refuses gate lists and shapers
// ----------------------------------------------------------------------------
class RegisterBench {
 public:
  explicit RegisterBench(Env& environment) : env(environment) {}

  Env&                     env;
  std::vector<std::string> errors;
  uint64_t                 reads  = 0;
  uint64_t                 writes = 0;

  // The first three mismatches of each register are printed.
  void fail(const std::string& reason) {
    std::string name = reason.substr(0, reason.find_first_of("[:"));
    if (printed[name]++ < 3) std::printf("mismatch: %s\n", reason.c_str());
    errors.push_back(reason);
  }

  std::map<std::string, int> printed;

  int write(uint32_t address, uint32_t data, uint8_t strobes = 0xF) {
    env.start_write(address, data, strobes);
    env.run_until([&] { return env.axil.write_done; }, ACCESS_LIMIT, format("write to 0x%05x", address).c_str());
    writes++;
    return env.axil.write_resp;
  }

  uint32_t read(uint32_t address, int& resp) {
    uint32_t value = env.read(address, &resp);
    reads++;
    return value;
  }

  bool in_frer(uint32_t address) const { return (address & 0xFFFF0000u) == RBT_FRER_BASE; }

  // Every access of the FRER window answers SLVERR without FRER.
  int expected_resp(uint32_t address) const { return in_frer(address) && !env.frer_en ? RESP_SLVERR : RESP_OKAY; }

  void check_reset(const Register& reg, uint32_t address, int index) {
    int      resp  = RESP_OKAY;
    uint32_t value = read(address, resp);
    int      want  = expected_resp(address);
    if (resp != want) {
      fail(format("%s[%d] at 0x%05x: read answered %d, expected %d", reg.name, index, address, resp, want));
      return;
    }
    if (want == RESP_SLVERR) {
      if (value) fail(format("%s[%d]: SLVERR read returned 0x%08x, expected 0", reg.name, index, value));
      return;
    }
    uint32_t reset = reg.kind == Kind::wo ? 0 : reg.reset;
    if (reg.known_reset && value != reset)
      fail(format("%s[%d] at 0x%05x reads 0x%08x after reset, expected 0x%08x", reg.name, index, address, value,
                  reset));
  }

  void check_access(const Register& reg, uint32_t address, int index) {
    int want = expected_resp(address);
    if (want == RESP_SLVERR) {
      int resp = write(address, reg.reset);
      if (resp != RESP_SLVERR)
        fail(format("%s[%d]: write in the FRER window answered %d without FRER", reg.name, index, resp));
      return;
    }

    int resp = RESP_OKAY;
    switch (reg.kind) {
      case Kind::ro: {
        uint32_t before = read(address, resp);
        resp            = write(address, ~before);
        if (resp != RESP_SLVERR)
          fail(format("%s[%d]: write to a read-only register answered %d, expected SLVERR", reg.name, index, resp));
        uint32_t after = read(address, resp);
        if (reg.known_reset && after != before)
          fail(format("%s[%d]: refused write changed 0x%08x to 0x%08x", reg.name, index, before, after));
        break;
      }
      case Kind::rw: {
        std::vector<uint32_t> patterns = reg.patterns;
        if (patterns.empty()) patterns = {ALL_ONES, 0, 0xA5A5A5A5u, 0x5A5A5A5Au};
        for (uint32_t pattern : patterns) {
          resp = write(address, pattern);
          if (resp != RESP_OKAY) {
            fail(format("%s[%d]: write of 0x%08x answered %d", reg.name, index, pattern, resp));
            continue;
          }
          uint32_t value = read(address, resp);
          if (value != (pattern & reg.mask))
            fail(format("%s[%d]: reads 0x%08x after a write of 0x%08x, expected 0x%08x", reg.name, index, value,
                        pattern, pattern & reg.mask));
        }

        // values out of range answer SLVERR and change nothing
        for (uint32_t value : reg.refused) {
          uint32_t before = read(address, resp);
          resp            = write(address, value);
          if (resp != RESP_SLVERR)
            fail(format("%s[%d]: write of 0x%08x answered %d, expected SLVERR", reg.name, index, value, resp));
          uint32_t after = read(address, resp);
          if (after != before)
            fail(format("%s[%d]: write of 0x%08x changed 0x%08x to 0x%08x", reg.name, index, value, before, after));
        }

        // partial strobes change nothing
        resp = write(address, ~reg.reset, 0x3);
        if (resp != RESP_SLVERR) fail(format("%s[%d]: write with strobes 0x3 answered %d", reg.name, index, resp));
        resp = write(address, reg.reset);
        if (resp != RESP_OKAY) fail(format("%s[%d]: write of the reset value answered %d", reg.name, index, resp));
        uint32_t value = read(address, resp);
        if (value != reg.reset)
          fail(format("%s[%d]: reads 0x%08x after the reset value was written back", reg.name, index, value));
        break;
      }
      case Kind::wo:
        if (!reg.no_write && write(address, 0) != RESP_OKAY)
          fail(format("%s[%d]: write answered SLVERR", reg.name, index));
        break;
      case Kind::w1c: {
        resp           = write(address, ALL_ONES);
        uint32_t value = read(address, resp);
        if (value) fail(format("%s[%d]: reads 0x%08x after ones were written while clear", reg.name, index, value));
        break;
      }
    }
  }
};

// First, last and a fixed random sample of an array
std::vector<uint32_t> sample(uint32_t size, std::mt19937_64& rng) {
  std::set<uint32_t> picked = {0, size - 1};
  while (picked.size() < std::min<size_t>(size, SAMPLES)) picked.insert(static_cast<uint32_t>(rng() % size));
  return {picked.begin(), picked.end()};
}

uint32_t instance_address(const Register& reg, uint32_t index) {
  return reg.address + (index / reg.inner) * reg.stride + (index % reg.inner) * reg.inner_stride;
}

}  // namespace

// ----------------------------------------------------------------------------
// regs_map
// ----------------------------------------------------------------------------
void test_regs_map(Env& env) {
  auto          started = std::chrono::steady_clock::now();
  RegisterBench bench(env);
  env.reset();

  // Every reset value is read before any write, because some writes count
  // elsewhere (a write to RCV_CFG counts in RESETS).
  std::vector<Register>              map = register_map(env);
  std::vector<std::vector<uint32_t>> indices;
  uint64_t                           instances = 0;
  for (const Register& reg : map) {
    indices.push_back(sample(reg.count * reg.inner, env.rng));
    for (uint32_t index : indices.back())
      bench.check_reset(reg, instance_address(reg, index), static_cast<int>(index));
    instances += indices.back().size();
  }
  for (size_t i = 0; i < map.size(); i++)
    for (uint32_t index : indices[i])
      bench.check_access(map[i], instance_address(map[i], index), static_cast<int>(index));
  env.figure("register_kinds", static_cast<double>(map.size()), "registers");
  env.figure("register_instances", static_cast<double>(instances), "registers");

  // unmapped addresses answer SLVERR with data 0 and take no write
  for (uint32_t address : UNMAPPED) {
    int      resp  = RESP_OKAY;
    uint32_t value = bench.read(address, resp);
    if (resp != RESP_SLVERR || value)
      bench.fail(format("read of unmapped 0x%08x answered %d with 0x%08x, expected SLVERR and 0", address, resp,
                        value));
    resp = bench.write(address, ALL_ONES);
    if (resp != RESP_SLVERR) bench.fail(format("write to unmapped 0x%08x answered %d", address, resp));
  }
  int resp = RESP_OKAY;
  if (bench.read(RBT_SCRATCH, resp) != 0) bench.fail("an unmapped write reached SCRATCH");
  env.figure("unmapped_addresses", static_cast<double>(std::size(UNMAPPED)), "addresses");

  // A write to a table and a read of a register wait through reset and
  // initialization, and then a write to a register and a read of a table.
  struct FirstAccess {
    const char* what;
    uint32_t    write_address;
    uint32_t    write_data;
    uint32_t    read_address;
    uint32_t    read_reset;
  };
  const FirstAccess first_accesses[] = {
      {"table write, register read", RBT_PSFP_MAX_SDU(777), 0x5EE, RBT_BUF_CELL_SHARED_MAX(3), 2048},
      {"register write, table read", RBT_SCRATCH, 0x5EED0002u, RBT_PSFP_MAX_SDU(777), 0},
      {"register write, table read", RBT_SCRATCH, 0x5EED0003u, RBT_AD_ADMITTED(1023), 0},
  };
  for (const FirstAccess& access : first_accesses) {
    env.set_reset(true);
    env.run(16);
    env.start_write(access.write_address, access.write_data);
    env.start_read(access.read_address);
    env.set_reset(false);
    uint64_t init = env.wait_init();
    env.run_until([&] { return env.axil.write_done && env.axil.read_done; }, ACCESS_LIMIT,
                  "accesses held through initialization");
    if (env.axil.write_resp != RESP_OKAY || env.axil.read_resp != RESP_OKAY ||
        env.axil.read_data != access.read_reset)
      bench.fail(format("%s in the first cycle after initialization (%llu cycles): write answered %d, read of "
                        "0x%05x answered %d with 0x%08x, expected 0x%08x",
                        access.what, (unsigned long long)init, env.axil.write_resp, access.read_address,
                        env.axil.read_resp, env.axil.read_data, access.read_reset));
    uint32_t value = bench.read(access.write_address, resp);
    if (value != access.write_data)
      bench.fail(format("%s: 0x%05x reads 0x%08x after the first write, expected 0x%08x", access.what,
                        access.write_address, value, access.write_data));
    bench.write(access.write_address, 0);
  }

  std::chrono::duration<double> wall = std::chrono::steady_clock::now() - started;
  env.figure("register_reads", static_cast<double>(bench.reads), "accesses");
  env.figure("register_writes", static_cast<double>(bench.writes), "accesses");
  env.figure("register_mismatches", static_cast<double>(bench.errors.size()), "");
  env.finish();
  env.figure("wall_time", wall.count(), "s");
  if (!bench.errors.empty())
    throw Failure(format("%zu register mismatches, first: %s", bench.errors.size(), bench.errors.front().c_str()));
}

}  // namespace tb
