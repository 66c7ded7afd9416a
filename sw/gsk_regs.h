#ifndef GSK_REGS_H
#define GSK_REGS_H

/* byte offsets from the block's AXI4-Lite base, 32-bit registers */

/* global registers */
#define GSK_REG_ID            0x00000u
#define GSK_REG_VERSION       0x00004u
#define GSK_REG_CAPS          0x00008u
#define GSK_REG_CTRL          0x00010u
#define GSK_REG_STATUS        0x00014u
#define GSK_REG_IRQ_STATUS    0x00018u
#define GSK_REG_IRQ_MASK      0x0001Cu
#define GSK_REG_IP_TTL        0x00020u
#define GSK_REG_GEN_PERIOD    0x00024u
#define GSK_REG_ENTRY_RESERVE 0x00028u
#define GSK_REG_NS_LO         0x00030u
#define GSK_REG_NS_HI         0x00034u
#define GSK_REG_NS_INC        0x00038u

#define GSK_ID_VALUE          0x47534B54u
#define GSK_VERSION_VALUE     0x00010000u

/* reset values */
#define GSK_CTRL_RESET          0x00000030u
#define GSK_IRQ_MASK_RESET      0x000000FFu
#define GSK_IP_TTL_RESET        0x00000040u
#define GSK_GEN_PERIOD_RESET    0x12A05F20u
#define GSK_ENTRY_RESERVE_RESET 0x00000004u
#define GSK_NS_INC_RESET        0x33333333u
#define GSK_FEED_VLAN_RESET     0x00001000u
#define GSK_PORT_ENTRY_CAP_RESET 0x00000040u
#define GSK_QUANTUM_RESET       0x06000600u

/* CAPS */
#define GSK_CAPS_SESSIONS_SHIFT  0
#define GSK_CAPS_SESSIONS_MASK   0x000000FFu
#define GSK_CAPS_GROUPS_SHIFT    8
#define GSK_CAPS_GROUPS_MASK     0x0000FF00u
#define GSK_CAPS_TEMPLATES_SHIFT 16
#define GSK_CAPS_TEMPLATES_MASK  0x00FF0000u

/* CTRL */
#define GSK_CTRL_ENABLE      (1u << 0)
#define GSK_CTRL_SPEC_EN     (1u << 1)
#define GSK_CTRL_RAW_FWD_A   (1u << 2)
#define GSK_CTRL_RAW_FWD_B   (1u << 3)
#define GSK_CTRL_SENT_RPT_EN (1u << 4)
#define GSK_CTRL_COMPACT_RPT (1u << 5)
#define GSK_CTRL_RISK_EN     (1u << 6)
#define GSK_CTRL_RISK_KILL   (1u << 7)

/* STATUS */
#define GSK_STATUS_INIT_DONE     (1u << 0)
#define GSK_STATUS_CMD_BUSY      (1u << 1)
#define GSK_STATUS_GEN_TAG_SHIFT 2
#define GSK_STATUS_GEN_TAG_MASK  0x0000000Cu
#define GSK_STATUS_ERROR         (1u << 8)

/* IRQ_STATUS and IRQ_MASK */
#define GSK_IRQ_INIT_DONE      (1u << 0)
#define GSK_IRQ_CMD_DONE       (1u << 1)
#define GSK_IRQ_SESSION_EVENT  (1u << 2)
#define GSK_IRQ_HRX_DROP       (1u << 3)
#define GSK_IRQ_HTX_BAD        (1u << 4)
#define GSK_IRQ_OVERLOAD       (1u << 5)
#define GSK_IRQ_EXACT_OVERFLOW (1u << 6)
#define GSK_IRQ_ABORT          (1u << 7)
#define GSK_IRQ_ALL            0x000000FFu

#define GSK_IP_TTL_MASK        0x000000FFu
#define GSK_ENTRY_RESERVE_MASK 0x0000003Fu

/* NS_INC is 4.28 fixed point nanoseconds */
#define GSK_NS_INC_FRAC_BITS 28

/* feed settings, f = 0 for feed A, 1 for feed B */
#define GSK_REG_FEED_VLAN(f) (0x00100u + 0x10u * (unsigned)(f))

#define GSK_FEED_VLAN_ID_SHIFT     0
#define GSK_FEED_VLAN_ID_MASK      0x00000FFFu
#define GSK_FEED_VLAN_UNTAGGED_OK  (1u << 12)
#define GSK_FEED_VLAN_TAG_REQUIRED (1u << 13)

/* order port settings, p = 0 or 1 */
#define GSK_PORT_BASE(p)              (0x00180u + 0x40u * (unsigned)(p))
#define GSK_REG_LOCAL_MAC_LO(p)       (GSK_PORT_BASE(p) + 0x00u)
#define GSK_REG_LOCAL_MAC_HI(p)       (GSK_PORT_BASE(p) + 0x04u)
#define GSK_REG_LOCAL_IP(p)           (GSK_PORT_BASE(p) + 0x08u)
#define GSK_REG_NEXT_HOP_MAC_LO(p)    (GSK_PORT_BASE(p) + 0x0Cu)
#define GSK_REG_NEXT_HOP_MAC_HI(p)    (GSK_PORT_BASE(p) + 0x10u)
#define GSK_REG_PORT_VLAN(p)          (GSK_PORT_BASE(p) + 0x14u)
#define GSK_REG_PORT_ENTRY_CAP(p)     (GSK_PORT_BASE(p) + 0x18u)
#define GSK_REG_QUANTUM_0(p)          (GSK_PORT_BASE(p) + 0x1Cu)
#define GSK_REG_QUANTUM_1(p)          (GSK_PORT_BASE(p) + 0x20u)

#define GSK_MAC_HI_MASK            0x0000FFFFu

#define GSK_PORT_VLAN_ID_SHIFT     0
#define GSK_PORT_VLAN_ID_MASK      0x00000FFFu
#define GSK_PORT_VLAN_PCP_SHIFT    12
#define GSK_PORT_VLAN_PCP_MASK     0x00007000u
#define GSK_PORT_VLAN_TAG_EN       (1u << 15)

#define GSK_PORT_ENTRY_CAP_MASK    0x0000007Fu

#define GSK_QUANTUM_NEW_SHIFT      0
#define GSK_QUANTUM_NEW_MASK       0x00000FFFu
#define GSK_QUANTUM_RETX_SHIFT     16
#define GSK_QUANTUM_RETX_MASK      0x0FFF0000u
#define GSK_QUANTUM_ACK_SHIFT      0
#define GSK_QUANTUM_ACK_MASK       0x00000FFFu
#define GSK_QUANTUM_RAW_SHIFT      16
#define GSK_QUANTUM_RAW_MASK       0x0FFF0000u

/* statistics counter blocks, counter i at base + 4 * i */
#define GSK_CNT_FEED_BASE(f)     (0x00400u + 0x80u * (unsigned)(f))
#define GSK_CNT_DEDUP_BASE       0x00500u
#define GSK_CNT_EXACT_BASE       0x00580u
#define GSK_CNT_SCHED_BASE       0x00600u
#define GSK_CNT_BUILD_BASE       0x00680u
#define GSK_CNT_TCP_TX_BASE      0x00700u
#define GSK_CNT_RETX_BASE        0x00780u
#define GSK_CNT_PORT_RX_BASE(p)  (0x00800u + 0x80u * (unsigned)(p))
#define GSK_CNT_PORT_TX_BASE(p)  (0x00900u + 0x80u * (unsigned)(p))
#define GSK_CNT_HOST_BASE        0x00A00u
#define GSK_CNT_RISK_BASE        0x00A80u
#define GSK_CNT_REJECT(s)        (0x00B00u + 4u * (unsigned)(s))
#define GSK_CNT(base, i)         ((base) + 4u * (unsigned)(i))

/* feed counters */
#define GSK_FST_FRAMES        0
#define GSK_FST_TRIGGERS      1
#define GSK_FST_NOT_TRIGGER   2
#define GSK_FST_FCS_ERR       3
#define GSK_FST_ERR_CHAR      4
#define GSK_FST_PREAMBLE_ERR  5
#define GSK_FST_LONG          6
#define GSK_FST_SHORT         7
#define GSK_FST_VLAN_DROP     8
#define GSK_FST_IP_HDR_ERR    9
#define GSK_FST_IP_CSUM_ERR   10
#define GSK_FST_UDP_LEN_ERR   11
#define GSK_FST_UDP_CSUM_ERR  12
#define GSK_FST_MAC_MISMATCH  13
#define GSK_FST_NO_GROUP      14
#define GSK_FST_MALFORMED     15
#define GSK_FST_RAW_FWD       16
#define GSK_FST_SEQ_OS        17
#define GSK_FST_INIT_DROP     18
#define GSK_FST_BAD_VERDICT   19
#define GSK_FST_COUNT         20

/* dedup front counters */
#define GSK_DST_HEADERS       0
#define GSK_DST_NEW           1
#define GSK_DST_BLOOM_HIT     2
#define GSK_DST_ATTACH        3
#define GSK_DST_SAME_FEED     4
#define GSK_DST_DUP_COMPARE   5
#define GSK_DST_DUP_EXACT     6
#define GSK_DST_OVERLOAD      7
#define GSK_DST_TAKEOVER      8
#define GSK_DST_COMMIT        9
#define GSK_DST_RETIRE        10
#define GSK_DST_DROP          11
#define GSK_DST_SWAP          12
#define GSK_DST_EXACT_FULL    13
#define GSK_DST_POSSIBLE_DUP  14
#define GSK_DST_OVL_DROP      15
#define GSK_DST_COUNT         16

/* exact table counters */
#define GSK_XST_LOOKUP        0
#define GSK_XST_FOUND         1
#define GSK_XST_INSERT        2
#define GSK_XST_INSERT_FULL   3
#define GSK_XST_SCRUB         4
#define GSK_XST_COUNT         5

/* trigger scheduler counters */
#define GSK_SST_ENQ           0
#define GSK_SST_ISSUE         1
#define GSK_SST_HSEG_ISSUE    2
#define GSK_SST_COMMIT        3
#define GSK_SST_ROLLBACK      4
#define GSK_SST_BACKLOG       5
#define GSK_SST_STALE         6
#define GSK_SST_MALFORMED     7
#define GSK_SST_NO_SESSION    8
#define GSK_SST_TPL_DISABLED  9
#define GSK_SST_WND_BLOCK     10
#define GSK_SST_CAP_WAIT      11
#define GSK_SST_COUNT         12

/* order builder counters */
#define GSK_OST_ORDERS        0
#define GSK_OST_HSEGS         1
#define GSK_OST_TPL_REFUSED   2
#define GSK_OST_COUNT         3

/* tcp transmit counters */
#define GSK_CST_ACK_EVT       0
#define GSK_CST_ACK_OLD       1
#define GSK_CST_ACK_AHEAD     2
#define GSK_CST_DUP_ACK       3
#define GSK_CST_WND_UPD       4
#define GSK_CST_WND_BACK      5
#define GSK_CST_PURE_ACK      6
#define GSK_CST_COUNT         7

/* retransmit manager counters */
#define GSK_BST_SEGMENTS      0
#define GSK_BST_FREED         1
#define GSK_BST_ROLLBACK      2
#define GSK_BST_CAP_HIT       3
#define GSK_BST_COUNT         4

/* order port receive counters */
#define GSK_RST_FRAMES        0
#define GSK_RST_FCS_ERR       1
#define GSK_RST_IP_CSUM_ERR   2
#define GSK_RST_TCP_CSUM_ERR  3
#define GSK_RST_UNKNOWN       4
#define GSK_RST_NOT_TCP       5
#define GSK_RST_IN_ORDER      6
#define GSK_RST_OUT_OF_ORDER  7
#define GSK_RST_TRIMMED       8
#define GSK_RST_NO_ROOM       9
#define GSK_RST_SYN           10
#define GSK_RST_FIN           11
#define GSK_RST_RST           12
#define GSK_RST_INIT_DROP     13
#define GSK_RST_NOT_OURS      14
#define GSK_RST_BUF_FULL      15
#define GSK_RST_ACK_AHEAD     16
#define GSK_RST_COUNT         17

/* order port transmit counters */
#define GSK_TST_FRAMES        0
#define GSK_TST_BYTES         1
#define GSK_TST_ORDERS        2
#define GSK_TST_RETX          3
#define GSK_TST_ACKS          4
#define GSK_TST_RAW           5
#define GSK_TST_ABORTS        6
#define GSK_TST_UNDERRUN      7
#define GSK_TST_COUNT         8

/* host stream counters */
#define GSK_HST_RX_RECORDS     0
#define GSK_HST_RX_DROP_SENT   1
#define GSK_HST_RX_DROP_ABORT  2
#define GSK_HST_RX_DROP_RAW    3
#define GSK_HST_TX_RECORDS     4
#define GSK_HST_TX_BAD_TYPE    5
#define GSK_HST_TX_BAD_LENGTH  6
#define GSK_HST_TX_BAD_KEEP    7
#define GSK_HST_TX_BAD_SESSION 8
#define GSK_HST_COUNT          9

/* risk counters, the index of a reject reason's counter is its code */
#define GSK_PST_CHECKS         0
#define GSK_PST_KILL           1
#define GSK_PST_FIELDS         2
#define GSK_PST_BAND           3
#define GSK_PST_ORDER_QTY      4
#define GSK_PST_ORDER_NOTIONAL 5
#define GSK_PST_OPEN_QTY       6
#define GSK_PST_OPEN_NOTIONAL  7
#define GSK_PST_COUNT          8

/* group table, g = 0 to 63 */
#define GSK_NUM_GROUPS        64
#define GSK_REG_GROUP_IP(g)   (0x01000u + 8u * (unsigned)(g))
#define GSK_REG_GROUP_PORT(g) (0x01004u + 8u * (unsigned)(g))

#define GSK_GROUP_UDP_PORT_SHIFT 0
#define GSK_GROUP_UDP_PORT_MASK  0x0000FFFFu
#define GSK_GROUP_EN_A           (1u << 16)
#define GSK_GROUP_EN_B           (1u << 17)

/* session command and install staging */
#define GSK_REG_SESS_CMD      0x02000u
#define GSK_REG_S_PORTS       0x02010u
#define GSK_REG_S_REMOTE_IP   0x02014u
#define GSK_REG_S_SND_UNA     0x02018u
#define GSK_REG_S_SND_NXT     0x0201Cu
#define GSK_REG_S_SND_WND     0x02020u
#define GSK_REG_S_RCV_NXT     0x02024u
#define GSK_REG_S_RCV_WND     0x02028u
#define GSK_REG_S_MSS         0x0202Cu
#define GSK_REG_S_TOKEN       0x02030u
#define GSK_REG_S_DEADLINE    0x02034u
#define GSK_REG_S_RTO         0x02038u
#define GSK_REG_S_LIMITS      0x0203Cu

#define GSK_SESS_CMD_SESSION_SHIFT 0
#define GSK_SESS_CMD_SESSION_MASK  0x0000003Fu
#define GSK_SESS_CMD_OP_SHIFT      8
#define GSK_SESS_CMD_OP_MASK       0x00000300u
#define GSK_SESS_OP_INSTALL        0u
#define GSK_SESS_OP_REMOVE         1u
#define GSK_SESS_CMD(op, s) \
  ((((unsigned)(op) << GSK_SESS_CMD_OP_SHIFT) & GSK_SESS_CMD_OP_MASK) | \
   ((unsigned)(s) & GSK_SESS_CMD_SESSION_MASK))

#define GSK_S_PORTS_LOCAL_SHIFT    0
#define GSK_S_PORTS_LOCAL_MASK     0x0000FFFFu
#define GSK_S_PORTS_REMOTE_SHIFT   16
#define GSK_S_PORTS_REMOTE_MASK    0xFFFF0000u

#define GSK_S_WND_FIELD_SHIFT      0
#define GSK_S_WND_FIELD_MASK       0x0000FFFFu
#define GSK_S_WND_SCALE_SHIFT      16
#define GSK_S_WND_SCALE_MASK       0x000F0000u
#define GSK_S_WND_SCALE_MAX        14

#define GSK_S_MSS_SHIFT            0
#define GSK_S_MSS_MASK             0x0000FFFFu
#define GSK_S_MSS_PORT             (1u << 16)
#define GSK_S_MSS_MIN              256
#define GSK_S_MSS_MAX              1460

#define GSK_S_TOKEN_RATE_SHIFT     0
#define GSK_S_TOKEN_RATE_MASK      0x000000FFu
#define GSK_S_TOKEN_BURST_SHIFT    8
#define GSK_S_TOKEN_BURST_MASK     0x0000FF00u

#define GSK_S_DEADLINE_MASK        0x00FFFFFFu

#define GSK_S_RTO_INIT_SHIFT       0
#define GSK_S_RTO_INIT_MASK        0x0000FFFFu
#define GSK_S_RTO_MAX_SHIFT        16
#define GSK_S_RTO_MAX_MASK         0xFFFF0000u
#define GSK_RTO_TICK_CYCLES        1024

#define GSK_S_LIMITS_RETRY_SHIFT   0
#define GSK_S_LIMITS_RETRY_MASK    0x0000000Fu
#define GSK_S_LIMITS_ENTRY_SHIFT   8
#define GSK_S_LIMITS_ENTRY_MASK    0x00007F00u
#define GSK_S_LIMITS_BLOCK_SHIFT   16
#define GSK_S_LIMITS_BLOCK_MASK    0x0FFF0000u

/* session readback, s = 0 to 63 */
#define GSK_NUM_SESSIONS        64
#define GSK_SESS_R_BASE(s)      (0x03000u + 32u * (unsigned)(s))
#define GSK_REG_R_STATE(s)      (GSK_SESS_R_BASE(s) + 0x00u)
#define GSK_REG_R_SND_UNA(s)    (GSK_SESS_R_BASE(s) + 0x04u)
#define GSK_REG_R_SND_NXT(s)    (GSK_SESS_R_BASE(s) + 0x08u)
#define GSK_REG_R_SND_WND(s)    (GSK_SESS_R_BASE(s) + 0x0Cu)
#define GSK_REG_R_SND_WL1(s)    (GSK_SESS_R_BASE(s) + 0x10u)
#define GSK_REG_R_SND_WL2(s)    (GSK_SESS_R_BASE(s) + 0x14u)
#define GSK_REG_R_ACK_SENT(s)   (GSK_SESS_R_BASE(s) + 0x18u)
#define GSK_REG_R_RCV_NXT(s)    (GSK_SESS_R_BASE(s) + 0x1Cu)

#define GSK_R_STATE_INSTALLED   (1u << 0)

/* risk window */
#define GSK_REG_RISK_CMD            0x04000u
#define GSK_REG_RISK_KILL_LO        0x04004u
#define GSK_REG_RISK_KILL_HI        0x04008u
#define GSK_REG_L_ORDER_QTY         0x04010u
#define GSK_REG_L_ORDER_NOTIONAL_LO 0x04014u
#define GSK_REG_L_ORDER_NOTIONAL_HI 0x04018u
#define GSK_REG_L_OPEN_BUY          0x0401Cu
#define GSK_REG_L_OPEN_SELL         0x04020u
#define GSK_REG_L_OPEN_NOTIONAL_LO  0x04024u
#define GSK_REG_L_OPEN_NOTIONAL_HI  0x04028u
#define GSK_REG_D_CLASS             0x04030u
#define GSK_REG_D_PRICE_MIN         0x04034u
#define GSK_REG_D_PRICE_MAX         0x04038u
#define GSK_REG_X_BUY               0x04040u
#define GSK_REG_X_SELL              0x04044u
#define GSK_REG_X_NOTIONAL_LO       0x04048u
#define GSK_REG_X_NOTIONAL_HI       0x0404Cu
#define GSK_REG_A_AMOUNT_LO         0x04050u
#define GSK_REG_A_AMOUNT_HI         0x04054u

/* exposure readback, s = 0 to 63 */
#define GSK_RISK_E_BASE(s)          (0x04400u + 16u * (unsigned)(s))
#define GSK_REG_E_BUY(s)            (GSK_RISK_E_BASE(s) + 0x0u)
#define GSK_REG_E_SELL(s)           (GSK_RISK_E_BASE(s) + 0x4u)
#define GSK_REG_E_NOTIONAL_LO(s)    (GSK_RISK_E_BASE(s) + 0x8u)
#define GSK_REG_E_NOTIONAL_HI(s)    (GSK_RISK_E_BASE(s) + 0xCu)

/* RISK_CMD: a session or a template in the index, a counter for an adjust */
#define GSK_RISK_CMD_INDEX_SHIFT    0
#define GSK_RISK_CMD_INDEX_MASK     0x0000007Fu
#define GSK_RISK_CMD_OP_SHIFT       8
#define GSK_RISK_CMD_OP_MASK        0x00000700u
#define GSK_RISK_CMD_COUNTER_SHIFT  12
#define GSK_RISK_CMD_COUNTER_MASK   0x00003000u
#define GSK_RCMD_COMMIT_LIMITS      0u
#define GSK_RCMD_COMMIT_DESC        1u
#define GSK_RCMD_WRITE_EXP          2u
#define GSK_RCMD_ADJUST             3u
#define GSK_RCNT_BUY                0u
#define GSK_RCNT_SELL               1u
#define GSK_RCNT_NOTIONAL           2u
#define GSK_RISK_CMD(op, index, counter) \
  ((((unsigned)(op) << GSK_RISK_CMD_OP_SHIFT) & GSK_RISK_CMD_OP_MASK) | \
   (((unsigned)(counter) << GSK_RISK_CMD_COUNTER_SHIFT) & GSK_RISK_CMD_COUNTER_MASK) | \
   ((unsigned)(index) & GSK_RISK_CMD_INDEX_MASK))

/* D_CLASS */
#define GSK_D_CLASS_SHIFT           0
#define GSK_D_CLASS_MASK            0x00000003u
#define GSK_D_QTY_SLOT_SHIFT        4
#define GSK_D_QTY_SLOT_MASK         0x00000030u
#define GSK_D_PRICE_SLOT_SHIFT      8
#define GSK_D_PRICE_SLOT_MASK       0x00000300u
#define GSK_RCLASS_EXEMPT           0u
#define GSK_RCLASS_BUY              1u
#define GSK_RCLASS_SELL             2u

/* templates, t = 0 to 127 */
#define GSK_NUM_TEMPLATES       128
#define GSK_TPL_BYTES           256
#define GSK_NUM_SLOTS           4
#define GSK_TPL_BYTE_BASE(t)    (0x10000u + 256u * (unsigned)(t))
#define GSK_TPL_DESC_BASE(t)    (0x18000u + 16u * (unsigned)(t))
#define GSK_REG_TPL_LEN(t)      (GSK_TPL_DESC_BASE(t) + 0x0u)
#define GSK_REG_TPL_SLOT01(t)   (GSK_TPL_DESC_BASE(t) + 0x4u)
#define GSK_REG_TPL_SLOT23(t)   (GSK_TPL_DESC_BASE(t) + 0x8u)
#define GSK_REG_TPL_CTRL(t)     (GSK_TPL_DESC_BASE(t) + 0xCu)

#define GSK_TPL_LEN_MASK        0x000001FFu

/* each slot takes 16 bits of a slot word, slot n in word n / 2 at 16 * (n % 2) */
#define GSK_SLOT_OFFSET_SHIFT   0
#define GSK_SLOT_OFFSET_MASK    0x00FFu
#define GSK_SLOT_WIDTH_SHIFT    8
#define GSK_SLOT_WIDTH_MASK     0x0F00u
#define GSK_SLOT_EN             0x8000u
#define GSK_SLOT_SHIFT(n)       (16u * ((unsigned)(n) & 1u))
#define GSK_SLOT(offset, width, en) \
  ((((unsigned)(offset) << GSK_SLOT_OFFSET_SHIFT) & GSK_SLOT_OFFSET_MASK) | \
   (((unsigned)(width) << GSK_SLOT_WIDTH_SHIFT) & GSK_SLOT_WIDTH_MASK) | \
   ((en) ? GSK_SLOT_EN : 0u))

#define GSK_TPL_CTRL_ENABLE        (1u << 0)
#define GSK_TPL_CTRL_ENABLED       (1u << 0)
#define GSK_TPL_CTRL_IN_USE        (1u << 1)
#define GSK_TPL_CTRL_BASE_SUM_SHIFT 16
#define GSK_TPL_CTRL_BASE_SUM_MASK 0xFFFF0000u

/* host stream record header word */
#define GSK_REC_TYPE_SHIFT      28
#define GSK_REC_TYPE_MASK       0xF0000000u
#define GSK_REC_FLAGS_SHIFT     24
#define GSK_REC_FLAGS_MASK      0x0F000000u
#define GSK_REC_SOURCE_SHIFT    16
#define GSK_REC_SOURCE_MASK     0x00FF0000u
#define GSK_REC_LENGTH_SHIFT    0
#define GSK_REC_LENGTH_MASK     0x0000FFFFu
#define GSK_REC_HEADER(type, source, length) \
  ((((unsigned)(type) << GSK_REC_TYPE_SHIFT) & GSK_REC_TYPE_MASK) | \
   (((unsigned)(source) << GSK_REC_SOURCE_SHIFT) & GSK_REC_SOURCE_MASK) | \
   ((unsigned)(length) & GSK_REC_LENGTH_MASK))

/* record types */
#define GSK_REC_RAW_FEED        1u
#define GSK_REC_RAW_PORT        2u
#define GSK_REC_PAYLOAD         3u
#define GSK_REC_TRIG_FULL       4u
#define GSK_REC_TRIG_COMPACT    5u
#define GSK_REC_ABORT           6u
#define GSK_REC_SESSION_EVENT   7u
#define GSK_REC_UNACKED         8u

/* fixed record lengths, bytes after the header word */
#define GSK_REC_TRIG_FULL_LEN     32u
#define GSK_REC_TRIG_COMPACT_LEN  16u
#define GSK_REC_ABORT_LEN         24u
#define GSK_REC_SESSION_EVENT_LEN 12u

/* compact report: FLAGS bit 0 is the feed of the copy sent */
#define GSK_REC_COMPACT_FEED    (1u << 24)

/* INFO word of full trigger reports and abort reports */
#define GSK_INFO_OUTCOME_SHIFT  0
#define GSK_INFO_OUTCOME_MASK   0x0000000Fu
#define GSK_INFO_ABORT_SHIFT    0
#define GSK_INFO_ABORT_MASK     0x00000007u
#define GSK_INFO_VERDICT_SHIFT  4
#define GSK_INFO_VERDICT_MASK   0x000000F0u
#define GSK_INFO_FEED           (1u << 8)
#define GSK_INFO_PORT           (1u << 9)
#define GSK_INFO_RISK_SHIFT     12
#define GSK_INFO_RISK_MASK      0x00007000u

/* EVENT word of session events */
#define GSK_EVENT_KIND_MASK     0x00000007u

/* trigger outcomes */
#define GSK_OUT_SENT            0u
#define GSK_OUT_MALFORMED       1u
#define GSK_OUT_NO_SESSION      2u
#define GSK_OUT_TPL_DISABLED    3u
#define GSK_OUT_STALE           4u
#define GSK_OUT_BACKLOG         5u
#define GSK_OUT_CLOSING         6u
#define GSK_OUT_REMOVED         7u
#define GSK_OUT_OVERLOAD        8u
#define GSK_OUT_EXACT_FULL      9u
#define GSK_OUT_POSSIBLE_DUP    10u
#define GSK_OUT_RISK            11u

/* verdict reasons */
#define GSK_VRD_GOOD            0u
#define GSK_VRD_FCS             1u
#define GSK_VRD_ERR_CHAR        2u
#define GSK_VRD_PREAMBLE        3u
#define GSK_VRD_TRUNC           4u
#define GSK_VRD_LONG            5u
#define GSK_VRD_LEN             6u
#define GSK_VRD_UDP_CSUM        7u
#define GSK_VRD_RESET           8u

/* abort reasons */
#define GSK_ABORT_VERDICT       0u
#define GSK_ABORT_LATE          1u
#define GSK_ABORT_UNDERRUN      2u
#define GSK_ABORT_REMOVE        3u
#define GSK_ABORT_RISK          4u

/* reject reasons of the risk check, a lower code takes precedence */
#define GSK_RISK_NONE           0u
#define GSK_RISK_KILL           1u
#define GSK_RISK_FIELDS         2u
#define GSK_RISK_BAND           3u
#define GSK_RISK_ORDER_QTY      4u
#define GSK_RISK_ORDER_NOTIONAL 5u
#define GSK_RISK_OPEN_QTY       6u
#define GSK_RISK_OPEN_NOTIONAL  7u

/* session events */
#define GSK_SEV_SYN             0u
#define GSK_SEV_FIN             1u
#define GSK_SEV_RST             2u
#define GSK_SEV_RTO_HALT        3u
#define GSK_SEV_REMOVED         4u
#define GSK_SEV_WND_BACK        5u

/* transmit classes in deficit round robin order */
#define GSK_CLS_NEW             0u
#define GSK_CLS_RETX            1u
#define GSK_CLS_ACK             2u
#define GSK_CLS_RAW             3u

#endif
