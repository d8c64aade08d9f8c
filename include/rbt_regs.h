/* ==========================================================================
 * rbt_regs.h : Rebab-TSN register map for software
 * ========================================================================== */
#ifndef RBT_REGS_H
#define RBT_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Windows
 * ------------------------------------------------------------------------- */
#define RBT_GLOBAL_BASE   0x00000u
#define RBT_INGRESS_BASE  0x10000u
#define RBT_PSFP_BASE     0x20000u
#define RBT_FRER_BASE     0x30000u
#define RBT_BUFFER_BASE   0x40000u
#define RBT_SCHED_BASE    0x50000u
#define RBT_EDIT_BASE     0x60000u
#define RBT_ADMIT_BASE    0x70000u

#define RBT_NUM_PORTS     8u
#define RBT_NUM_CLASSES   8u

/* ---------------------------------------------------------------------------
 * Global
 * ------------------------------------------------------------------------- */
#define RBT_ID            (RBT_GLOBAL_BASE + 0x0000u)
#define RBT_VERSION       (RBT_GLOBAL_BASE + 0x0004u)
#define RBT_BUILD         (RBT_GLOBAL_BASE + 0x0008u)
#define RBT_STATUS        (RBT_GLOBAL_BASE + 0x000Cu)
#define RBT_IRQ_STATUS    (RBT_GLOBAL_BASE + 0x0010u)
#define RBT_IRQ_ENABLE    (RBT_GLOBAL_BASE + 0x0014u)
#define RBT_SCRATCH       (RBT_GLOBAL_BASE + 0x0018u)

#define RBT_ID_VALUE           0x5254534Eu
#define RBT_VERSION_VALUE      0x00010000u
#define RBT_BUILD_FRER         (1u << 0)
#define RBT_BUILD_PREEMPT      (1u << 1)
#define RBT_STATUS_INIT_DONE   (1u << 0)
#define RBT_IRQ_TABLE          (1u << 0)
#define RBT_IRQ_SGATE          (1u << 1)
#define RBT_IRQ_FRER           (1u << 2)
#define RBT_IRQ_SWAP           (1u << 3)
#define RBT_IRQ_ADMIT          (1u << 4)

/* ---------------------------------------------------------------------------
 * Ingress
 * ------------------------------------------------------------------------- */
#define RBT_IN_PORT(p)          (RBT_INGRESS_BASE + (p) * 0x40u)
#define RBT_IN_PORT_CFG(p)      (RBT_IN_PORT(p) + 0x00u)
#define RBT_IN_PCP_MAP(p)       (RBT_IN_PORT(p) + 0x04u)
#define RBT_IN_RX_FRAMES_LO(p)  (RBT_IN_PORT(p) + 0x08u)
#define RBT_IN_RX_FRAMES_HI(p)  (RBT_IN_PORT(p) + 0x0Cu)
#define RBT_IN_RX_OCTETS_LO(p)  (RBT_IN_PORT(p) + 0x10u)
#define RBT_IN_RX_OCTETS_HI(p)  (RBT_IN_PORT(p) + 0x14u)
#define RBT_IN_RX_ERR_FCS(p)    (RBT_IN_PORT(p) + 0x18u)
#define RBT_IN_RX_ERR_RUNT(p)   (RBT_IN_PORT(p) + 0x1Cu)
#define RBT_IN_RX_ERR_OVER(p)   (RBT_IN_PORT(p) + 0x20u)
#define RBT_IN_RX_ERR_KEEP(p)   (RBT_IN_PORT(p) + 0x24u)

#define RBT_PORT_CFG(vid, pcp, mask) \
  (((uint32_t)(vid) & 0xFFFu) | (((uint32_t)(pcp) & 7u) << 12) | (((uint32_t)(mask) & 0xFFu) << 16))

#define RBT_ST_KEY_LO           (RBT_INGRESS_BASE + 0x1000u)
#define RBT_ST_KEY_HI           (RBT_INGRESS_BASE + 0x1004u)
#define RBT_ST_ENTRY            (RBT_INGRESS_BASE + 0x1008u)
#define RBT_ST_CMD              (RBT_INGRESS_BASE + 0x100Cu)
#define RBT_ST_CMD_STATUS       (RBT_INGRESS_BASE + 0x1010u)
#define RBT_ST_COUNT            (RBT_INGRESS_BASE + 0x1014u)

#define RBT_ST_KIND_DA          0u
#define RBT_ST_KIND_SA          1u
#define RBT_ST_KEY_HI_VAL(mac_hi16, vid, kind) \
  (((uint32_t)(mac_hi16) & 0xFFFFu) | (((uint32_t)(vid) & 0xFFFu) << 16) | (((uint32_t)(kind) & 1u) << 31))
#define RBT_ST_ENTRY_VAL(handle, mask) \
  (((uint32_t)(handle) & 0x3FFu) | (((uint32_t)(mask) & 0xFFu) << 16))
#define RBT_ST_CMD_INSERT       1u
#define RBT_ST_CMD_DELETE       2u
#define RBT_ST_CMD_READ_SHADOW  3u
#define RBT_ST_CMD_READ_ACTIVE  4u
#define RBT_ST_CMD_FLIP         5u
#define RBT_ST_STATUS_BUSY      (1u << 0)
#define RBT_ST_RESULT(status)   (((status) >> 4) & 0xFu)
#define RBT_ST_OK               0u
#define RBT_ST_FULL             1u
#define RBT_ST_NOT_FOUND        2u
#define RBT_ST_REFUSED          3u

/* ---------------------------------------------------------------------------
 * PSFP
 * ------------------------------------------------------------------------- */
#define RBT_PSFP_FILTER(f)      (RBT_PSFP_BASE + (f) * 0x20u)
#define RBT_PSFP_FILTER_CFG(f)  (RBT_PSFP_FILTER(f) + 0x00u)
#define RBT_PSFP_MAX_SDU(f)     (RBT_PSFP_FILTER(f) + 0x04u)
#define RBT_PSFP_MATCHING(f)    (RBT_PSFP_FILTER(f) + 0x08u)
#define RBT_PSFP_PASSING(f)     (RBT_PSFP_FILTER(f) + 0x0Cu)
#define RBT_PSFP_GATE_DROP(f)   (RBT_PSFP_FILTER(f) + 0x10u)
#define RBT_PSFP_SDU_DROP(f)    (RBT_PSFP_FILTER(f) + 0x14u)
#define RBT_PSFP_RED_DROP(f)    (RBT_PSFP_FILTER(f) + 0x18u)

#define RBT_FILTER_ENABLE           (1u << 0)
#define RBT_FILTER_GATE(g)          ((1u << 1) | (((uint32_t)(g) & 0x3Fu) << 2))
#define RBT_FILTER_METER(m)         ((1u << 8) | (((uint32_t)(m) & 0xFFu) << 9))
#define RBT_FILTER_BLOCK_OVERSIZE   (1u << 17)
#define RBT_FILTER_BLOCKED          (1u << 18)

#define RBT_METER(m)            (RBT_PSFP_BASE + 0x8000u + (m) * 0x20u)
#define RBT_METER_CIR(m)        (RBT_METER(m) + 0x00u)
#define RBT_METER_CBS(m)        (RBT_METER(m) + 0x04u)
#define RBT_METER_EIR(m)        (RBT_METER(m) + 0x08u)
#define RBT_METER_EBS(m)        (RBT_METER(m) + 0x0Cu)
#define RBT_METER_CFG(m)        (RBT_METER(m) + 0x10u)
#define RBT_METER_COUPLING      (1u << 0)
#define RBT_METER_COLOR_AWARE   (1u << 1)
#define RBT_METER_DROP_YELLOW   (1u << 2)
#define RBT_METER_MARK_ALL_RED  (1u << 3)
#define RBT_METER_RED_STATE     (1u << 4)

#define RBT_SGATE(g)            (RBT_PSFP_BASE + 0xC000u + (g) * 0x100u)
#define RBT_SG_CTRL(g)          (RBT_SGATE(g) + 0x00u)
#define RBT_SG_BASE_LO(g)       (RBT_SGATE(g) + 0x04u)
#define RBT_SG_BASE_HI(g)       (RBT_SGATE(g) + 0x08u)
#define RBT_SG_CYCLE(g)         (RBT_SGATE(g) + 0x0Cu)
#define RBT_SG_CYCLE_EXT(g)     (RBT_SGATE(g) + 0x10u)
#define RBT_SG_LEN(g)           (RBT_SGATE(g) + 0x14u)
#define RBT_SG_STATUS(g)        (RBT_SGATE(g) + 0x18u)
#define RBT_SG_OPER_CYCLE(g)    (RBT_SGATE(g) + 0x1Cu)
#define RBT_SG_CHANGE_LO(g)     (RBT_SGATE(g) + 0x20u)
#define RBT_SG_CHANGE_HI(g)     (RBT_SGATE(g) + 0x24u)
#define RBT_SG_ADMIN(g, i)      (RBT_SGATE(g) + 0x40u + (i) * 4u)
#define RBT_SG_OPER(g, i)       (RBT_SGATE(g) + 0x80u + (i) * 4u)
#define RBT_SG_CTRL_ENABLE      (1u << 0)
#define RBT_SG_CTRL_CHANGE      (1u << 1)
#define RBT_SG_CTRL_OPEN        (1u << 2)
#define RBT_SG_ENTRY(open, ipv_valid, ipv, interval) \
  (((uint32_t)(open) & 1u) | (((uint32_t)(ipv) & 7u) << 1) | (((uint32_t)(ipv_valid) & 1u) << 4) | \
   (((uint32_t)(interval) & 0xFFFFFFu) << 8))

/* ---------------------------------------------------------------------------
 * FRER
 * ------------------------------------------------------------------------- */
#define RBT_FRER_SEL(h)         (RBT_FRER_BASE + (h) * 4u)
#define RBT_FRER_GEN_SEQ(n)     (RBT_FRER_BASE + 0x1000u + (n) * 4u)
#define RBT_FRER_RCV(n)         (RBT_FRER_BASE + 0x4000u + (n) * 0x40u)
#define RBT_FRER_RCV_CFG(n)     (RBT_FRER_RCV(n) + 0x00u)
#define RBT_FRER_RCV_RESET(n)   (RBT_FRER_RCV(n) + 0x04u)
#define RBT_FRER_RCV_HOLD(n)    (RBT_FRER_RCV(n) + 0x08u)
#define RBT_FRER_RCV_STATUS(n)  (RBT_FRER_RCV(n) + 0x0Cu)
#define RBT_FRER_PASSED(n)      (RBT_FRER_RCV(n) + 0x10u)
#define RBT_FRER_DISCARDED(n)   (RBT_FRER_RCV(n) + 0x14u)
#define RBT_FRER_OUT_OF_ORD(n)  (RBT_FRER_RCV(n) + 0x18u)
#define RBT_FRER_ROGUE(n)       (RBT_FRER_RCV(n) + 0x1Cu)
#define RBT_FRER_LOST(n)        (RBT_FRER_RCV(n) + 0x20u)
#define RBT_FRER_TAGLESS(n)     (RBT_FRER_RCV(n) + 0x24u)
#define RBT_FRER_RESETS(n)      (RBT_FRER_RCV(n) + 0x28u)
#define RBT_FRER_SEL_VAL(gen_used, gen, rcv_used, rcv) \
  (((uint32_t)(gen) & 0xFFu) | (((uint32_t)(gen_used) & 1u) << 8) | (((uint32_t)(rcv) & 0xFFu) << 16) | \
   (((uint32_t)(rcv_used) & 1u) << 24))
#define RBT_FRER_IN_ORDER       (1u << 8)

/* ---------------------------------------------------------------------------
 * Buffer
 * ------------------------------------------------------------------------- */
#define RBT_BUF_CELL_RESERVED(c)     (RBT_BUFFER_BASE + 0x0000u + (c) * 0x10u)
#define RBT_BUF_CELL_SHARED_MAX(c)   (RBT_BUFFER_BASE + 0x0004u + (c) * 0x10u)
#define RBT_BUF_NODE_RESERVED(c)     (RBT_BUFFER_BASE + 0x0008u + (c) * 0x10u)
#define RBT_BUF_NODE_SHARED_MAX(c)   (RBT_BUFFER_BASE + 0x000Cu + (c) * 0x10u)
#define RBT_BUF_PORT_BE_CLASS(p)     (RBT_BUFFER_BASE + 0x0100u + (p) * 0x10u)
#define RBT_BUF_RESERVED_CLASSES(p)  (RBT_BUFFER_BASE + 0x0104u + (p) * 0x10u)
#define RBT_BUF_CTRL                 (RBT_BUFFER_BASE + 0x0200u)
#define RBT_BUF_FREE_CELLS           (RBT_BUFFER_BASE + 0x0204u)
#define RBT_BUF_FREE_NODES           (RBT_BUFFER_BASE + 0x0208u)
#define RBT_BUF_READ_WAIT_MAX        (RBT_BUFFER_BASE + 0x020Cu)
#define RBT_BUF_CELLS_USED(c)        (RBT_BUFFER_BASE + 0x0300u + (c) * 0x10u)
#define RBT_BUF_NODES_USED(c)        (RBT_BUFFER_BASE + 0x0304u + (c) * 0x10u)
#define RBT_BUF_CLASS_DROPS(c)       (RBT_BUFFER_BASE + 0x0308u + (c) * 0x10u)
#define RBT_BUF_QUEUE_DEPTH(q)       (RBT_BUFFER_BASE + 0x0400u + (q) * 4u)
#define RBT_BUF_QUEUE_DROPS(q)       (RBT_BUFFER_BASE + 0x0500u + (q) * 4u)
#define RBT_BUF_CUT_THROUGH_EN       (1u << 0)

/* ---------------------------------------------------------------------------
 * Scheduler
 * ------------------------------------------------------------------------- */
#define RBT_SCH_PORT(p)              (RBT_SCHED_BASE + (p) * 0x1000u)
#define RBT_SCH_PORT_CTRL(p)         (RBT_SCH_PORT(p) + 0x000u)
#define RBT_SCH_ADMIN_BASE_LO(p)     (RBT_SCH_PORT(p) + 0x004u)
#define RBT_SCH_ADMIN_BASE_HI(p)     (RBT_SCH_PORT(p) + 0x008u)
#define RBT_SCH_ADMIN_CYCLE(p)       (RBT_SCH_PORT(p) + 0x00Cu)
#define RBT_SCH_ADMIN_CYCLE_EXT(p)   (RBT_SCH_PORT(p) + 0x010u)
#define RBT_SCH_ADMIN_LEN(p)         (RBT_SCH_PORT(p) + 0x014u)
#define RBT_SCH_LIST_STATUS(p)       (RBT_SCH_PORT(p) + 0x018u)
#define RBT_SCH_OPER_CYCLE(p)        (RBT_SCH_PORT(p) + 0x01Cu)
#define RBT_SCH_OPER_CYCLE_EXT(p)    (RBT_SCH_PORT(p) + 0x020u)
#define RBT_SCH_OPER_BASE_LO(p)      (RBT_SCH_PORT(p) + 0x024u)
#define RBT_SCH_OPER_BASE_HI(p)      (RBT_SCH_PORT(p) + 0x028u)
#define RBT_SCH_OPER_LEN(p)          (RBT_SCH_PORT(p) + 0x02Cu)
#define RBT_SCH_CHANGE_LO(p)         (RBT_SCH_PORT(p) + 0x030u)
#define RBT_SCH_CHANGE_HI(p)         (RBT_SCH_PORT(p) + 0x034u)
#define RBT_SCH_CHANGE_MIN_LO(p)     (RBT_SCH_PORT(p) + 0x038u)
#define RBT_SCH_CHANGE_MIN_HI(p)     (RBT_SCH_PORT(p) + 0x03Cu)
#define RBT_SCH_EXPRESS_MAP(p)       (RBT_SCH_PORT(p) + 0x040u)
#define RBT_SCH_SDU_DROPS(p)         (RBT_SCH_PORT(p) + 0x044u)
#define RBT_SCH_QMAX_SDU(p, c)       (RBT_SCH_PORT(p) + 0x060u + (c) * 4u)
#define RBT_SCH_CBS_CFG(p, s)        (RBT_SCH_PORT(p) + 0x080u + (s) * 0x20u)
#define RBT_SCH_CBS_IDLE(p, s)       (RBT_SCH_PORT(p) + 0x084u + (s) * 0x20u)
#define RBT_SCH_CBS_SEND(p, s)       (RBT_SCH_PORT(p) + 0x088u + (s) * 0x20u)
#define RBT_SCH_CBS_HI(p, s)         (RBT_SCH_PORT(p) + 0x08Cu + (s) * 0x20u)
#define RBT_SCH_CBS_LO(p, s)         (RBT_SCH_PORT(p) + 0x090u + (s) * 0x20u)
#define RBT_SCH_OPER_SUM(p, c)       (RBT_SCH_PORT(p) + 0x100u + (c) * 0x10u)
#define RBT_SCH_ADMIN_SUM(p, c)      (RBT_SCH_PORT(p) + 0x200u + (c) * 0x10u)
#define RBT_SCH_SUM_CLOSED_MAX       0x0u
#define RBT_SCH_SUM_OPEN_MIN         0x4u
#define RBT_SCH_SUM_LEAD_CLOSED      0x8u
#define RBT_SCH_SUM_TRAIL_CLOSED     0xCu
#define RBT_SCH_ADMIN_ENTRY(p, i)    (RBT_SCH_PORT(p) + 0x800u + (i) * 8u)
#define RBT_SCH_OPER_ENTRY(p, i)     (RBT_SCH_PORT(p) + 0xC00u + (i) * 8u)
#define RBT_SCH_TIME_STEP_THRESH     (RBT_SCHED_BASE + 0x8000u)
#define RBT_SCH_TIME_LO              (RBT_SCHED_BASE + 0x8004u)
#define RBT_SCH_TIME_HI              (RBT_SCHED_BASE + 0x8008u)
#define RBT_SCH_STEP_COUNT           (RBT_SCHED_BASE + 0x800Cu)
#define RBT_SCH_STEP_THRESH_MAX      16u

#define RBT_SCH_GATE_ENABLE          (1u << 0)
#define RBT_SCH_CONFIG_CHANGE        (1u << 1)
#define RBT_SCH_ADMIN_GATES(g)       (((uint32_t)(g) & 0xFFu) << 8)
#define RBT_SCH_OP_SET_GATES         0u
#define RBT_SCH_OP_SET_AND_HOLD      1u
#define RBT_SCH_OP_SET_AND_RELEASE   2u
#define RBT_SCH_ENTRY_CTRL(gates, op) (((uint32_t)(gates) & 0xFFu) | (((uint32_t)(op) & 3u) << 8))
#define RBT_SCH_STATUS_PENDING       (1u << 0)
#define RBT_SCH_STATUS_RESTARTING    (1u << 1)
#define RBT_SCH_STATUS_REFUSED       (1u << 2)
#define RBT_SCH_STATUS_CHANGE_VALID  (1u << 3)
#define RBT_SCH_STATUS_RUNNING       (1u << 24)

/* ---------------------------------------------------------------------------
 * Editor
 * ------------------------------------------------------------------------- */
#define RBT_ED_PORT(p)               (RBT_EDIT_BASE + (p) * 0x40u)
#define RBT_ED_UNTAG(p)              (RBT_ED_PORT(p) + 0x00u)
#define RBT_ED_CLASS_PCP_MAP(p)      (RBT_ED_PORT(p) + 0x04u)
#define RBT_ED_TX_FRAMES_LO(p)       (RBT_ED_PORT(p) + 0x08u)
#define RBT_ED_TX_FRAMES_HI(p)       (RBT_ED_PORT(p) + 0x0Cu)
#define RBT_ED_TX_OCTETS_LO(p)       (RBT_ED_PORT(p) + 0x10u)
#define RBT_ED_TX_OCTETS_HI(p)       (RBT_ED_PORT(p) + 0x14u)
#define RBT_ED_TX_ABORTS(p)          (RBT_ED_PORT(p) + 0x18u)
#define RBT_ED_UNTAG_VAL(vid, en)    (((uint32_t)(vid) & 0xFFFu) | (((uint32_t)(en) & 1u) << 16))

/* ---------------------------------------------------------------------------
 * Admission
 * ------------------------------------------------------------------------- */
#define RBT_AD_REQ_HANDLE            (RBT_ADMIT_BASE + 0x000u)
#define RBT_AD_REQ_CTRL              (RBT_ADMIT_BASE + 0x004u)
#define RBT_AD_REQ_MAX_FRAME         (RBT_ADMIT_BASE + 0x008u)
#define RBT_AD_REQ_FPI               (RBT_ADMIT_BASE + 0x00Cu)
#define RBT_AD_REQ_ACC_LAT           (RBT_ADMIT_BASE + 0x010u)
#define RBT_AD_REQ_BUDGET            (RBT_ADMIT_BASE + 0x014u)
#define RBT_AD_REQ_PUSH              (RBT_ADMIT_BASE + 0x018u)
#define RBT_AD_RES_STATUS            (RBT_ADMIT_BASE + 0x020u)
#define RBT_AD_RES_BOUND_OPER        (RBT_ADMIT_BASE + 0x024u)
#define RBT_AD_RES_BOUND_ADMIN       (RBT_ADMIT_BASE + 0x028u)
#define RBT_AD_RES_POP               (RBT_ADMIT_BASE + 0x02Cu)
#define RBT_AD_BRIDGE_DELAY          (RBT_ADMIT_BASE + 0x030u)
#define RBT_AD_ACCEPTED              (RBT_ADMIT_BASE + 0x040u)
#define RBT_AD_REFUSED(r)            (RBT_ADMIT_BASE + 0x040u + (r) * 4u)
#define RBT_AD_LIST_ACCEPTED         (RBT_ADMIT_BASE + 0x064u)
#define RBT_AD_LIST_REFUSED          (RBT_ADMIT_BASE + 0x068u)
#define RBT_AD_RESIDUE(p)            (RBT_ADMIT_BASE + 0x100u + (p) * 4u)
#define RBT_AD_UNGATED_CYCLE(p)      (RBT_ADMIT_BASE + 0x140u + (p) * 4u)
#define RBT_AD_BOUND(p, c)           (RBT_ADMIT_BASE + 0x200u + ((p) * 8u + (c)) * 4u)
#define RBT_AD_HEADROOM(p, c)        (RBT_ADMIT_BASE + 0x400u + ((p) * 8u + (c)) * 4u)
#define RBT_AD_ADMITTED(h)           (RBT_ADMIT_BASE + 0x600u + (h) * 4u)

#define RBT_AD_REQ_CTRL_VAL(port, cls, remove, flip) \
  (((uint32_t)(port) & 7u) | (((uint32_t)(cls) & 7u) << 4) | (((uint32_t)(remove) & 1u) << 8) | \
   (((uint32_t)(flip) & 1u) << 9))
#define RBT_AD_RES_VALID(s)          ((s) & 1u)
#define RBT_AD_RES_ACCEPTED(s)       (((s) >> 1) & 1u)
#define RBT_AD_RES_REASON(s)         (((s) >> 4) & 0xFu)
#define RBT_AD_RES_KIND(s)           (((s) >> 8) & 3u)
#define RBT_AD_RES_ID(s)             (((s) >> 12) & 0x7FFu)
#define RBT_AD_RES_QUEUED(s)         (((s) >> 24) & 0xFu)
#define RBT_AD_BRIDGE_DELAY_VALUE    10000u
#define RBT_AD_INFINITE              0xFFFFFFFFu

enum rbt_admit_reason {
  RBT_AD_OK          = 0,
  RBT_AD_BUDGET      = 1,
  RBT_AD_BREAKS      = 2,
  RBT_AD_SHAPED      = 3,
  RBT_AD_DUPLICATE   = 4,
  RBT_AD_UNKNOWN     = 5,
  RBT_AD_CYCLE       = 6,
  RBT_AD_INFINITE_BW = 7,
  RBT_AD_BAD_REQUEST = 8
};

#define RBT_AD_NUM_REASONS           9u

#endif /* RBT_REGS_H */
