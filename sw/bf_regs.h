/* Bielefeld-TSN register map, as seen from the AXI4-Lite port */
#ifndef BF_REGS_H
#define BF_REGS_H

#include <stdint.h>

/* Windows, address bits 19:16 */
#define BF_WIN_CSR            0x00000u
#define BF_WIN_MAC            0x10000u
#define BF_WIN_TIME           0x20000u
#define BF_WIN_PARSE          0x30000u
#define BF_WIN_FDB            0x40000u
#define BF_WIN_PSFP           0x50000u
#define BF_WIN_FRER           0x60000u
#define BF_WIN_BUF            0x70000u
#define BF_WIN_QM             0x80000u
#define BF_WIN_SCHED          0x90000u
#define BF_WIN_EDIT           0xA0000u
#define BF_WIN_COUNT          0xC0000u
#define BF_WIN_COUNT_STREAM   0xD0000u

/* Global registers */
#define BF_ID                 0x0000u
#define BF_ID_VALUE           0x42465453u
#define BF_VERSION            0x0004u
#define BF_SCRATCH            0x0008u
#define BF_RTAG_ETHERTYPE     0x000Cu
#define BF_INIT_STATUS        0x0010u
#define BF_INIT_STATUS_BUSY   (1u << 0)
#define BF_HOST_PVID          0x0014u
#define BF_IRQ_STATUS         0x0020u
#define BF_IRQ_MASK           0x0024u
#define BF_IRQ_MAC            (1u << 0)
#define BF_IRQ_TIME           (1u << 1)
#define BF_IRQ_FRER           (1u << 2)
#define BF_IRQ_STREAM_GATE    (1u << 4)
#define BF_IRQ_SCHED          (1u << 3)
#define BF_IRQ_COUNTER_LOST   (1u << 8)

/* Table commands */
#define BF_TABLE_DATA(k)      (0x0100u + 4u * (uint32_t)(k))
#define BF_TABLE_DATA_WORDS   12u
#define BF_TABLE_CMD          0x0140u
#define BF_TABLE_CMD_INDEX(i) ((uint32_t)(i) & 0xFFFFu)
#define BF_TABLE_CMD_TABLE(t) (((uint32_t)(t) & 0x1Fu) << 16)
#define BF_TABLE_CMD_WRITE    (1u << 24)
#define BF_TABLE_CMD_GO       (1u << 31)
#define BF_TABLE_STATUS       0x0144u
#define BF_TABLE_STATUS_BUSY  (1u << 0)
#define BF_TABLE_STATUS_DONE  (1u << 1)
#define BF_TABLE_STATUS_ERROR (1u << 2)

/* Port configuration, port 0 to 7 */
#define BF_PORT_CTRL(p)       (0x1000u + 0x20u * (uint32_t)(p))
#define BF_PORT_MAX_FRAME(p)  (0x1004u + 0x20u * (uint32_t)(p))
#define BF_PORT_EXPRESS(p)    (0x1008u + 0x20u * (uint32_t)(p))
#define BF_PORT_VLAN(p)       (0x100Cu + 0x20u * (uint32_t)(p))
#define BF_PORT_CTRL_RX_ENABLE        (1u << 0)
#define BF_PORT_CTRL_TX_ENABLE        (1u << 1)
#define BF_PORT_CTRL_CT_ENABLE        (1u << 2)
#define BF_PORT_CTRL_PREEMPT_ENABLE   (1u << 3)
#define BF_PORT_CTRL_VERIFY_ENABLE    (1u << 4)
#define BF_PORT_CTRL_ADD_FRAG_SIZE(n) (((uint32_t)(n) & 3u) << 5)
#define BF_PORT_CTRL_SID_NULL         (1u << 8)
#define BF_PORT_CTRL_SID_SMAC         (1u << 9)
#define BF_PORT_CTRL_SID_IP           (1u << 10)
#define BF_PORT_VLAN_PVID(v)          ((uint32_t)(v) & 0xFFFu)
#define BF_PORT_VLAN_PCP(p)           (((uint32_t)(p) & 7u) << 16)

/* MAC window */
#define BF_MAC_PORT_STATUS(p)         (0x000u + 0x100u * (uint32_t)(p))
#define BF_MAC_PORT_STATUS_RX_ACTIVE  (1u << 0)
#define BF_MAC_PORT_STATUS_TX_ACTIVE  (1u << 1)
#define BF_MAC_PORT_STATUS_LINK_SEEN  (1u << 2)
#define BF_MAC_PORT_STATUS_PREEMPT    (1u << 3)
#define BF_MAC_PORT_STATUS_VERIFY(s)  (((uint32_t)(s) >> 4) & 3u)
#define BF_MAC_HOST_STATUS            0x800u
#define BF_MAC_VERIFY_TIME            0x804u
#define BF_MAC_PREEMPT_EVENT          0x808u

/* Verify status values */
enum bf_verify_status {
  BF_VERIFY_OFF = 0,
  BF_VERIFY_RUNNING = 1,
  BF_VERIFY_SUCCEEDED = 2,
  BF_VERIFY_FAILED = 3
};

/* Tables */
enum bf_table {
  BF_TBL_NONE = 0,
  BF_TBL_SID_MAC = 1,
  BF_TBL_SID_IP = 2,
  BF_TBL_SID_STASH = 3,
  BF_TBL_VLAN = 4,
  BF_TBL_MAC = 5,
  BF_TBL_STATIC = 6,
  BF_TBL_MCAST = 7,
  BF_TBL_FILTER = 8,
  BF_TBL_METER = 9,
  BF_TBL_FRER_GEN = 10,
  BF_TBL_FRER_REC = 11,
  BF_TBL_ATS = 12,
  BF_TBL_LEARN = 13,
  BF_TBL_AGE = 14,
  BF_TBL_FRER_TIMER = 15,
  BF_TBL_GATE_LIST = 16,
  BF_TBL_SGATE_LIST = 17
};

/* Counters */
enum bf_counter {
  BF_CNT_RX_FRAMES = 0,
  BF_CNT_RX_BYTES = 1,
  BF_CNT_RX_FCS_ERROR = 2,
  BF_CNT_RX_XGMII_ERROR = 3,
  BF_CNT_RX_OVERSIZE = 4,
  BF_CNT_RX_RUNT = 5,
  BF_CNT_RX_TRUNCATED = 6,
  BF_CNT_TX_FRAMES = 7,
  BF_CNT_TX_BYTES = 8,
  BF_CNT_TX_UNDERRUN = 9,
  BF_CNT_TX_STOMPED = 10,
  BF_CNT_DROP_VLAN = 11,
  BF_CNT_DROP_NO_DEST = 12,
  BF_CNT_DROP_ADMISSION = 13,
  BF_CNT_DROP_TX_RESET = 14,
  BF_CNT_DROP_BAD_FRAME = 15,
  BF_CNT_LEARN_DROP = 16,
  BF_CNT_DROP_INIT = 17,
  BF_CNT_DROP_NO_CELL = 18,
  BF_CNT_TX_FRAGMENTS = 19,
  BF_CNT_RX_FRAGMENTS = 20,
  BF_CNT_RX_ASSEMBLY_ERR = 21,
  BF_CNT_HOST_DROP = 22,
  BF_CNT_RX_SMD_ERROR = 23,
  BF_CNT_RX_ASSEMBLY_OK = 24,
  BF_CNT_TX_HOLD = 25,
  BF_CNT_EDIT_TAG_INSERT = 26,
  BF_CNT_EDIT_TAG_STRIP = 27,
  BF_CNT_EDIT_RTAG_INSERT = 28,
  BF_CNT_EDIT_RTAG_STRIP = 29,
  BF_CNT_EDIT_TAG_REWRITE = 30,
  BF_CNT_STREAM_MATCH = 32,
  BF_CNT_STREAM_PASS = 33,
  BF_CNT_STREAM_GATE = 34,
  BF_CNT_STREAM_METER = 35,
  BF_CNT_STREAM_SDU = 36,
  BF_CNT_STREAM_FILTER = 37,
  BF_CNT_FRER_PASSED = 38,
  BF_CNT_FRER_DISCARDED = 39,
  BF_CNT_FRER_OUT_OF_ORDER = 40,
  BF_CNT_FRER_ROGUE = 41,
  BF_CNT_FRER_LOST = 42,
  BF_CNT_FRER_RESETS = 43,
  BF_CNT_ATS_DISCARD = 44,
  BF_CNT_STREAM_YELLOW = 45,
  BF_CNT_FRER_TAGLESS = 46,
  BF_CNT_FRER_LATENT_RESET = 47,
  BF_CNT_DROP_CLASS0 = 48
};

#define BF_CNT_HOST_INDEX 8u

/* Low word of a counter. Read it, then the high word at +4, with no other
   counter low-word read in between: the high word comes from the last one. */
#define BF_CNT_PORT_ADDR(index, code) \
  (BF_WIN_COUNT + 0x100u * (uint32_t)(index) + 8u * (uint32_t)(code))
#define BF_CNT_STREAM_ADDR(handle, code) \
  (BF_WIN_COUNT_STREAM + 0x80u * (uint32_t)(handle) + 8u * ((uint32_t)(code) - 32u))

/* Copies of class tclass refused by admission at destination dest (8 for the
   host), event code BF_CNT_DROP_CLASS0 + tclass */
#define BF_CNT_CLASS_ADDR(dest, tclass) \
  (BF_WIN_COUNT + 0x1000u + 0x40u * (uint32_t)(dest) + 8u * (uint32_t)(tclass))

/* Time window. A write of INC_NS, STEP_HI or SET_NS_HI takes effect eight
   cycles after the first cycle of its write response. */
#define BF_TIME_PHC_NS_LO            0x000u
#define BF_TIME_PHC_NS_HI            0x004u
#define BF_TIME_SNAPSHOT             0x008u
#define BF_TIME_SNAP_NS_LO           0x010u
#define BF_TIME_SNAP_NS_HI           0x014u
#define BF_TIME_SNAP_FRAC            0x018u
#define BF_TIME_INC_FRAC             0x020u
#define BF_TIME_INC_NS               0x024u
#define BF_TIME_STEP_LO              0x028u
#define BF_TIME_STEP_HI              0x02Cu
#define BF_TIME_SET_FRAC             0x030u
#define BF_TIME_SET_NS_LO            0x034u
#define BF_TIME_SET_NS_HI            0x038u
#define BF_TIME_RX_CAPTURE_DELAY     0x040u
#define BF_TIME_TX_CAPTURE_DELAY     0x044u
#define BF_TIME_RX_CLAMPED           0x048u
#define BF_TIME_TX_CLAMPED           0x04Cu
#define BF_TIME_PPS_CONTROL          0x060u
#define BF_TIME_PPS_ENABLE           (1u << 0)
#define BF_TIME_PPS_WIDTH            0x064u
#define BF_TIME_PPS_PERIOD           0x068u
#define BF_TIME_PPS_TARGET_LO        0x070u
#define BF_TIME_PPS_TARGET_HI        0x074u
#define BF_TIME_IRQ_STATUS           0x080u
#define BF_TIME_IRQ_MASK             0x084u
#define BF_TIME_IRQ_TXTS_DROP        (1u << 0)
#define BF_TIME_IRQ_PPS              (1u << 1)
#define BF_TIME_IRQ_CLAMPED          (1u << 2)
#define BF_TIME_RX_LATENCY(p)        (0x100u + 8u * (uint32_t)(p))
#define BF_TIME_TX_LATENCY(p)        (0x104u + 8u * (uint32_t)(p))
#define BF_TIME_TXTS_LEVEL(p)        (0x140u + 8u * (uint32_t)(p))
#define BF_TIME_TXTS_DROPS(p)        (0x144u + 8u * (uint32_t)(p))

/* Parser window. Receive context c is 2p for the express context of port p,
   2p + 1 for its preemptable context and 16 for the host. */
#define BF_PARSE_HWM_CLEAR           0x0000u
#define BF_PARSE_HWM_CLEAR_GO        (1u << 0)
#define BF_PARSE_REC_HWM(c)          (0x0100u + 4u * (uint32_t)(c))

/* VLAN and MAC tables window. The aging interval is in local ticks. */
#define BF_FDB_AGE_INTERVAL          0x0000u
#define BF_FDB_LEARNED               0x0004u
#define BF_FDB_MOVED                 0x0008u
#define BF_FDB_AGED                  0x000Cu

/* Buffer window, counts in cells */
#define BF_BUF_FREE_CELLS            0x0000u
#define BF_BUF_CELLS_IN_USE          0x0004u
#define BF_BUF_HIGH_WATER            0x0008u
#define BF_BUF_CELLS                 0x000Cu
#define BF_BUF_CT_START_CELLS        0x0010u
#define BF_BUF_CT_START_CELLS_MAX    4u

/* Queues and admission window, destination d 0 to 8, class c 0 to 7.
   Class thresholds may be 0. */
#define BF_QM_CLASS_MIN(d, c)        (0x100u * (uint32_t)(d) + 4u * (uint32_t)(c))
#define BF_QM_CLASS_MAX(d, c)        (0x020u + 0x100u * (uint32_t)(d) + 4u * (uint32_t)(c))
#define BF_QM_PORT_MAX(d)            (0x040u + 0x100u * (uint32_t)(d))
#define BF_QM_PORT_USED(d)           (0x044u + 0x100u * (uint32_t)(d))
#define BF_QM_ENTRIES_USED(d)        (0x048u + 0x100u * (uint32_t)(d))
#define BF_QM_CLASS_USED(d, c)       (0x060u + 0x100u * (uint32_t)(d) + 4u * (uint32_t)(c))
#define BF_QM_SHARED_SIZE            0x900u
#define BF_QM_SHARED_USED            0x904u

/* Stream filters and FRER windows */
#define BF_PSFP_STATUS        0x0000u
#define BF_FRER_STATUS        0x0000u

/* Stream filter entry, word 0 to 2 of the shadow data */
#define BF_FILTER_W0_VALID           (1u << 0)
#define BF_FILTER_W0_BLOCK_OVERSIZE  (1u << 1)
#define BF_FILTER_W0_BLOCKED         (1u << 2)
#define BF_FILTER_W0_PRIO_OVERRIDE   (1u << 3)
#define BF_FILTER_W0_PRIO(p)         (((uint32_t)(p) & 7u) << 4)
#define BF_FILTER_W0_MAX_SDU(n)      (((uint32_t)(n) & 0x7FFu) << 16)
#define BF_FILTER_W1_METER(m)        ((uint32_t)(m) & 0x3FFu)
#define BF_FILTER_W1_METER_ENABLE    (1u << 15)
#define BF_FILTER_W1_ATS(a)          (((uint32_t)(a) & 0x3FFu) << 16)
#define BF_FILTER_W1_ATS_ENABLE      (1u << 31)
#define BF_FILTER_W2_GATE(g)         ((uint32_t)(g) & 0x1Fu)
#define BF_FILTER_W2_GATE_ENABLE     (1u << 15)

/* Flow meter entry. Rates in 2^-14 bytes per tick, bursts in bytes. */
#define BF_METER_W0_CIR(r)           ((uint32_t)(r) & 0x3FFFFu)
#define BF_METER_W1_CBS(b)           ((uint32_t)(b) & 0x7FFFu)
#define BF_METER_W2_EIR(r)           ((uint32_t)(r) & 0x3FFFFu)
#define BF_METER_W3_EBS(b)           ((uint32_t)(b) & 0x7FFFu)
#define BF_METER_W4_COUPLING         (1u << 0)
#define BF_METER_W4_COLOR_AWARE      (1u << 1)
#define BF_METER_W4_DROP_YELLOW      (1u << 2)
#define BF_METER_W4_RED_ENABLE       (1u << 3)
#define BF_METER_W4_ALL_RED          (1u << 4)
#define BF_METER_W5_COMMITTED(w)     ((uint32_t)(w) & 0x1FFFFFFFu)
#define BF_METER_W6_EXCESS(w)        ((uint32_t)(w) & 0x1FFFFFFFu)
#define BF_METER_W7_LAST_TICK(w)     ((uint32_t)(w))
/* Rate units for r bits per second: r * 2^14 * 3.2e-9 / 8 */
#define BF_METER_RATE_UNITS(bps)     ((uint32_t)(((uint64_t)(bps) * 16384u * 2u) / 5000000000u))

/* ATS scheduler entry. Times in local ticks of 3.2 ns. */
#define BF_ATS_W0_VALID              (1u << 0)
#define BF_ATS_W0_GROUP(g)           (((uint32_t)(g) & 7u) << 1)
#define BF_ATS_W1_INVERSE_RATE(r)    ((uint32_t)(r) & 0xFFFFFFu)
#define BF_ATS_W2_CBS(b)             ((uint32_t)(b) & 0xFFFFu)
#define BF_ATS_W3_RESIDENCE(t)       ((uint32_t)(t) & 0xFFFFFFFu)
/* Inverse rate for r bits per second, in 2^-8 ticks per byte */
#define BF_ATS_INVERSE_RATE(bps)     ((uint32_t)((8ull * 256u * 312500000u) / (uint64_t)(bps)))

/* Stream gate list entry, index 32 g + 16 list + e */
#define BF_SGATE_INDEX(g, list, e)   (32u * (uint32_t)(g) + 16u * (uint32_t)(list) + (uint32_t)(e))
#define BF_SGATE_W0_OPEN             (1u << 0)
#define BF_SGATE_W0_IPV(p)           ((((uint32_t)(p) & 7u) << 1) | (1u << 4))
#define BF_SGATE_W1_INTERVAL(ns)     ((uint32_t)(ns))
#define BF_SGATE_W2_OCTETS(n)        ((uint32_t)(n))
#define BF_SGATE_MIN_INTERVAL        160u
#define BF_SGATE_MIN_CYCLE           160u

/* Stream gate registers of gate g in the PSFP window */
#define BF_SGATE_BASE(g)             (0x1000u + 0x40u * (uint32_t)(g))
#define BF_SGATE_CTRL                0x00u
#define BF_SGATE_STATUS              0x04u
#define BF_SGATE_ADMIN_BASE_LO       0x08u
#define BF_SGATE_ADMIN_BASE_HI       0x0Cu
#define BF_SGATE_ADMIN_CYCLE         0x10u
#define BF_SGATE_ADMIN_EXTENSION     0x14u
#define BF_SGATE_ADMIN_LENGTH        0x18u
#define BF_SGATE_DROPS               0x1Cu
#define BF_SGATE_OPER_BASE_LO        0x20u
#define BF_SGATE_OPER_BASE_HI        0x24u
#define BF_SGATE_OPER_CYCLE          0x28u
#define BF_SGATE_OPER_LENGTH         0x2Cu
#define BF_SGATE_CHANGE_LO           0x30u
#define BF_SGATE_CHANGE_HI           0x34u
#define BF_SGATE_CTRL_ENABLE         (1u << 0)
#define BF_SGATE_CTRL_INVALID_RX     (1u << 1)
#define BF_SGATE_CTRL_OCTETS         (1u << 2)
#define BF_SGATE_CTRL_ADMIN_OPEN     (1u << 8)
#define BF_SGATE_CTRL_CHANGE         (1u << 31)
#define BF_SGATE_STATUS_OPEN         (1u << 0)
#define BF_SGATE_STATUS_INVALID_RX   (1u << 1)
#define BF_SGATE_STATUS_OCTETS       (1u << 2)
#define BF_SGATE_STATUS_PENDING      (1u << 3)
#define BF_SGATE_STATUS_CONFIG_ERROR (1u << 4)
/* Scheduler window, port p 0 to 7, class c 0 to 7 */
#define BF_SCHED_PORT(p)               (0x100u * (uint32_t)(p))
#define BF_SCHED_CLASS_MAP(p)          (BF_SCHED_PORT(p) + 0x00u)
#define BF_SCHED_GCL_CONTROL(p)        (BF_SCHED_PORT(p) + 0x04u)
#define BF_SCHED_GCL_ARM               (1u << 0)
#define BF_SCHED_GCL_PENDING           (1u << 0)
#define BF_SCHED_GCL_TIME_VALID        (1u << 1)
#define BF_SCHED_GCL_RUNNING           (1u << 2)
#define BF_SCHED_GCL_STEP_HOLD         (1u << 3)
#define BF_SCHED_ADMIN_BASE_LO(p)      (BF_SCHED_PORT(p) + 0x08u)
#define BF_SCHED_ADMIN_BASE_HI(p)      (BF_SCHED_PORT(p) + 0x0Cu)
#define BF_SCHED_ADMIN_CYCLE(p)        (BF_SCHED_PORT(p) + 0x10u)
#define BF_SCHED_ADMIN_EXTENSION(p)    (BF_SCHED_PORT(p) + 0x14u)
#define BF_SCHED_ADMIN_LENGTH(p)       (BF_SCHED_PORT(p) + 0x18u)
#define BF_SCHED_OPER_BASE_LO(p)       (BF_SCHED_PORT(p) + 0x20u)
#define BF_SCHED_OPER_BASE_HI(p)       (BF_SCHED_PORT(p) + 0x24u)
#define BF_SCHED_OPER_CYCLE(p)         (BF_SCHED_PORT(p) + 0x28u)
#define BF_SCHED_OPER_EXTENSION(p)     (BF_SCHED_PORT(p) + 0x2Cu)
#define BF_SCHED_OPER_LENGTH(p)        (BF_SCHED_PORT(p) + 0x30u)
#define BF_SCHED_CHANGE_TIME_LO(p)     (BF_SCHED_PORT(p) + 0x34u)
#define BF_SCHED_CHANGE_TIME_HI(p)     (BF_SCHED_PORT(p) + 0x38u)
#define BF_SCHED_CHANGE_ERRORS(p)      (BF_SCHED_PORT(p) + 0x3Cu)
#define BF_SCHED_HOLD_ADVANCE(p)       (BF_SCHED_PORT(p) + 0x40u)
#define BF_SCHED_RELEASE_ADVANCE(p)    (BF_SCHED_PORT(p) + 0x44u)
#define BF_SCHED_CQF(p)                (BF_SCHED_PORT(p) + 0x48u)
#define BF_SCHED_CQF_ENABLE            (1u << 0)
#define BF_SCHED_CQF_CLASS_A(c)        (((uint32_t)(c) & 7u) << 4)
#define BF_SCHED_CQF_CLASS_B(c)        (((uint32_t)(c) & 7u) << 8)
#define BF_SCHED_GATE_STATUS(p)        (BF_SCHED_PORT(p) + 0x4Cu)
#define BF_SCHED_IDLE_SLOPE(p, c)      (BF_SCHED_PORT(p) + 0x60u + 4u * (uint32_t)(c))
#define BF_SCHED_IDLE_SLOPE_LIMIT      49152u
#define BF_SCHED_OVERRUN(p, c)         (BF_SCHED_PORT(p) + 0x80u + 4u * (uint32_t)(c))
#define BF_SCHED_CREDIT(p, c)          (BF_SCHED_PORT(p) + 0xA0u + 4u * (uint32_t)(c))
#define BF_SCHED_SR_CLASS_A_INTERVAL   0x0800u
#define BF_SCHED_SR_CLASS_B_INTERVAL   0x0804u

/* Gate control list entry e of port p, word 0 then word 1 */
#define BF_SCHED_ADMIN_ENTRY(p, e)     (0x8000u + 0x1000u * (uint32_t)(p) + 8u * (uint32_t)(e))
#define BF_SCHED_OPER_ENTRY(p, e)      (0x8800u + 0x1000u * (uint32_t)(p) + 8u * (uint32_t)(e))
#define BF_GATE_W0_STATES(s)           ((uint32_t)(s) & 0xFFu)
#define BF_GATE_W0_SET                 (0u << 8)
#define BF_GATE_W0_HOLD                (1u << 8)
#define BF_GATE_W0_RELEASE             (2u << 8)
#define BF_GATE_MIN_INTERVAL           64u
#define BF_GATE_MIN_CYCLE              128u

/* Egress edit window, port p 0 to 7, internal priority k 0 to 7 */
#define BF_EDIT_PCP_REMAP(p)         (4u * (uint32_t)(p))
#define BF_EDIT_PCP_REMAP_PCP(k, pcp) (((uint32_t)(pcp) & 7u) << (3u * (uint32_t)(k)))

/* Sequence generation entry, word 0 of the shadow data */
#define BF_FRER_GEN_W0_ENABLE        (1u << 0)
#define BF_FRER_GEN_W0_NEXT(s)       (((uint32_t)(s) & 0xFFFFu) << 16)

/* FRER window. Times in units of 4,096 core cycles (13.1072 us). */
#define BF_FRER_HISTORY_LENGTH       0x0004u
#define BF_FRER_RESET_TIMEOUT        0x0008u
#define BF_FRER_SCAN_INTERVAL        0x000Cu
#define BF_FRER_LATENT_TEST_PERIOD   0x0010u
#define BF_FRER_LATENT_RESET_PERIOD  0x0014u
#define BF_FRER_LATENT_PATHS         0x0018u
#define BF_FRER_LATENT_DIFFERENCE    0x001Cu
#define BF_FRER_IRQ_STATUS           0x0020u
#define BF_FRER_IRQ_MASK             0x0024u
#define BF_FRER_IRQ_LATENT           (1u << 0)
#define BF_FRER_LATENT_HANDLE        0x0028u
#define BF_FRER_LATENT_ERRORS        0x002Cu
#define BF_FRER_UNIT_CYCLES          4096u
#define BF_FRER_HISTORY_MAX          32u

/* Sequence recovery entry, words 0 to 3 of the shadow data. Configure an
   instance with take any set and the state words zero. */
#define BF_FRER_REC_W0_ENABLE        (1u << 0)
#define BF_FRER_REC_W0_MATCH         (1u << 1)
#define BF_FRER_REC_W0_TAKE_NO_SEQ   (1u << 2)
#define BF_FRER_REC_W0_STRIP         (1u << 3)
#define BF_FRER_REC_W0_LATENT        (1u << 4)
#define BF_FRER_REC_W0_TAKE_ANY      (1u << 5)
#define BF_FRER_REC_W0_RECOV_SEQ(w)  (((uint32_t)(w) >> 16) & 0xFFFFu)
#define BF_FRER_REC_W1_HISTORY(w)    ((uint32_t)(w))
#define BF_FRER_REC_W2_DIFFERENCE(w) ((int16_t)((uint32_t)(w) & 0xFFFFu))
#define BF_FRER_REC_W2_LATENT_ERRORS(w) (((uint32_t)(w) >> 16) & 0xFFFFu)
#define BF_FRER_REC_W3_LAST_PASS(w)  ((uint32_t)(w) & 0xFFFFFu)
#define BF_FRER_REC_W3_DEPTH(w)      (((uint32_t)(w) >> 20) & 0x3Fu)

#endif
