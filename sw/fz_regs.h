#ifndef FZ_REGS_H
#define FZ_REGS_H

/* Register map of the Fuzhou-PTP register unit: byte addresses on the 16-bit AXI4-Lite bus,
 * 32-bit registers. Field macros give the bit position (_SHIFT) and the mask in place (_MASK). */

#include <stdint.h>

#define FZ_NUM_TIME_BASES 4u
#define FZ_MAX_PORTS 8u

/* global registers */
#define FZ_ID 0x0000u
#define FZ_ID_VALUE 0x465A0100u
#define FZ_BUILD 0x0004u
#define FZ_BUILD_NUM_PORTS_MASK 0x000000FFu
#define FZ_BUILD_USE_TC (1u << 8)
#define FZ_BUILD_USE_P2P (1u << 9)
#define FZ_BUILD_USE_IPV6 (1u << 10)
#define FZ_BUILD_TIME_BASES_SHIFT 16
#define FZ_BUILD_TIME_BASES_MASK 0x000F0000u
#define FZ_CONTROL 0x0008u
#define FZ_CONTROL_CLEAR_COUNTERS (1u << 0)
#define FZ_DRAIN_STATUS 0x000Cu
#define FZ_DRAIN_STATUS_ALL (1u << 0)
#define FZ_DRAIN_STATUS_TB(t) (1u << (4 + (t)))
#define FZ_IRQ_STATUS 0x0010u
#define FZ_IRQ_ENABLE 0x0014u
#define FZ_IRQ_PENDING 0x0018u
#define FZ_CLOCK_ID_HI 0x0020u
#define FZ_CLOCK_ID_LO 0x0024u
#define FZ_AGE 0x0028u
#define FZ_AGE_TICK_SHIFT 0
#define FZ_AGE_TICK_MASK 0x0000FFFFu
#define FZ_AGE_LIMIT_SHIFT 16
#define FZ_AGE_LIMIT_MASK 0x000F0000u
#define FZ_DRAIN_CYCLES 0x002Cu
#define FZ_FOLLOW_UP_TIMEOUT 0x0030u
#define FZ_PPS_IN_CTRL 0x0034u
#define FZ_PPS_IN_CTRL_PPS_IN_ENABLE (1u << 0)
#define FZ_PPS_IN_CTRL_EVENT_ENABLE_SHIFT 1
#define FZ_PPS_IN_CTRL_EVENT_ENABLE_MASK 0x00000006u
#define FZ_PPS_IN_CTRL_PPS_FILTER_SHIFT 8
#define FZ_PPS_IN_CTRL_PPS_FILTER_MASK 0x0000FF00u
#define FZ_PPS_WINDOW 0x0038u
#define FZ_PPS_WINDOW_MASK 0x3FFFFFFFu
#define FZ_PPS_IN_DELAY 0x003Cu
#define FZ_TB_COMMAND 0x0040u
#define FZ_TB_COMMAND_SET_TIME(t) (1u << (t))
#define FZ_TB_COMMAND_STEP(t) (1u << (4 + (t)))
#define FZ_TB_COMMAND_RATE(t) (1u << (8 + (t)))
#define FZ_TB_COMMAND_SLEW(t) (1u << (12 + (t)))
#define FZ_TB_COMMAND_SNAPSHOT (1u << 16)
#define FZ_TB_STATUS 0x0044u
#define FZ_TB_STATUS_LOCKED(t) (1u << (t))
#define FZ_TB_STATUS_HOLDOVER(t) (1u << (4 + (t)))
#define FZ_TB_STATUS_EPOCH_SHIFT(t) (8 + 2 * (t))
#define FZ_TB_STATUS_EPOCH_MASK(t) (3u << (8 + 2 * (t)))
#define FZ_SNAP_FREE_SEC_HI 0x0050u
#define FZ_SNAP_FREE_SEC_LO 0x0054u
#define FZ_SNAP_FREE_NS 0x0058u
#define FZ_SNAP_FREE_FRAC 0x005Cu
#define FZ_SNAP_COUNT_NS_HI 0x0060u
#define FZ_SNAP_COUNT_NS_LO 0x0064u
#define FZ_SNAP_COUNT_FRAC 0x0068u
#define FZ_SWQ_DATA 0x0080u
#define FZ_SWQ_STATUS 0x0084u
#define FZ_SWQ_STATUS_AVAILABLE (1u << 0)
#define FZ_SWQ_META_WORDS 8u
#define FZ_SWQ_META_EPOCH_HI 6u
#define FZ_SWQ_META_EPOCH_LO 7u
#define FZ_SWTX_SEND 0x0100u
#define FZ_SWTX_SEND_LENGTH_SHIFT 0
#define FZ_SWTX_SEND_LENGTH_MASK 0x000003FFu
#define FZ_SWTX_SEND_BUFFER (1u << 12)
#define FZ_SWTX_SEND_PORT_SHIFT 16
#define FZ_SWTX_SEND_PORT_MASK 0x00070000u
#define FZ_SWTX_SEND_PENDING (1u << 31)
#define FZ_SWTX_STATUS 0x0104u
#define FZ_SWTX_STATUS_BUSY(b) (1u << (b))

/* interrupt bits of FZ_IRQ_STATUS, FZ_IRQ_ENABLE and FZ_IRQ_PENDING */
#define FZ_IRQ_SWQ (1u << 0)
#define FZ_IRQ_SW_TS (1u << 1)
#define FZ_IRQ_INPUT_TS (1u << 2)
#define FZ_IRQ_SWTX_DONE (1u << 3)
#define FZ_IRQ_TS_OVERFLOW (1u << 4)
#define FZ_IRQ_SW_QUEUE_DROP (1u << 5)
#define FZ_IRQ_SERVO_CMD_DROPPED (1u << 6)
#define FZ_IRQ_NOTE_OVERFLOW (1u << 7)
#define FZ_IRQ_SW_TS_OVERFLOW (1u << 8)
#define FZ_IRQ_PPS_REJECTED (1u << 9)
#define FZ_IRQ_EVENT_REJECTED (1u << 10)
#define FZ_IRQ_DRAIN_DONE (1u << 11)
#define FZ_IRQ_LOCKED(t) (1u << (12 + (t)))
#define FZ_IRQ_LOCK_LOST(t) (1u << (16 + (t)))
#define FZ_IRQ_HOLDOVER(t) (1u << (20 + (t)))
#define FZ_IRQ_STEPPED(t) (1u << (24 + (t)))

/* software transmit timestamp record, the last word pops it */
#define FZ_SW_TS(w) (0x0090u + 4u * (w))
#define FZ_SW_TS_WORDS 11u
#define FZ_SW_TS_LAST FZ_SW_TS(10)
#define FZ_SW_TS_EPOCH_HI FZ_SW_TS(7)
#define FZ_SW_TS_EPOCH_LO FZ_SW_TS(8)
#define FZ_SW_TS_COUNT_HI FZ_SW_TS(9)
#define FZ_SW_TS_COUNT_LO FZ_SW_TS(10)
#define FZ_SW_TS_VALID (1u << 31)
#define FZ_SW_TS_PORT_SHIFT 28
#define FZ_SW_TS_PORT_MASK 0x70000000u
#define FZ_SW_TS_TX (1u << 27)
#define FZ_SW_TS_EVENT_SHIFT 25
#define FZ_SW_TS_EVENT_MASK 0x06000000u
#define FZ_SW_TS_TB_SHIFT 23
#define FZ_SW_TS_TB_MASK 0x01800000u
#define FZ_SW_TS_EPOCH_SHIFT 21
#define FZ_SW_TS_EPOCH_MASK 0x00600000u
#define FZ_SW_TS_TC_EDIT (1u << 20)
#define FZ_SW_TS_SEQUENCE_MASK 0x0000FFFFu

/* 1PPS and event timestamp record, the last word pops it */
#define FZ_INPUT_TS(w) (0x0140u + 4u * (w))
#define FZ_INPUT_TS_WORDS 21u
#define FZ_INPUT_TS_LAST FZ_INPUT_TS(20)
#define FZ_INPUT_TS_VALID (1u << 31)
#define FZ_INPUT_TS_SOURCE_MASK 0x00000003u
#define FZ_INPUT_TS_FRAC_SEC_HI(t) FZ_INPUT_TS(1 + 3 * (t))
#define FZ_INPUT_TS_SEC_LO(t) FZ_INPUT_TS(2 + 3 * (t))
#define FZ_INPUT_TS_NS(t) FZ_INPUT_TS(3 + 3 * (t))
#define FZ_INPUT_TS_EPOCH_HI(t) FZ_INPUT_TS(13 + 2 * (t))
#define FZ_INPUT_TS_EPOCH_LO(t) FZ_INPUT_TS(14 + 2 * (t))

/* time base t */
#define FZ_TB(t) (0x0400u + 0x80u * (t))
#define FZ_TB_MAP(t) (FZ_TB(t) + 0x00u)
#define FZ_TB_MAP_DOMAIN_MASK 0x000000FFu
#define FZ_TB_MAP_VALID (1u << 8)
#define FZ_TB_TC_MODE(t) (FZ_TB(t) + 0x04u)
#define FZ_TB_TC_MODE_OFF 0u
#define FZ_TB_TC_MODE_E2E 1u
#define FZ_TB_TC_MODE_P2P 2u
#define FZ_TB_SERVO_CTRL(t) (FZ_TB(t) + 0x08u)
#define FZ_TB_SERVO_CTRL_ENABLE (1u << 0)
#define FZ_TB_SERVO_CTRL_SOURCE_PPS (1u << 1)
#define FZ_TB_SERVO_CTRL_SOURCE_PORT_SHIFT 4
#define FZ_TB_SERVO_CTRL_SOURCE_PORT_MASK 0x00000070u
#define FZ_TB_SERVO_CTRL_WINDOW_SHIFT 8
#define FZ_TB_SERVO_CTRL_WINDOW_MASK 0x00007F00u
#define FZ_TB_SERVO_CTRL_INTERVAL_LOG2_SHIFT 16
#define FZ_TB_SERVO_CTRL_INTERVAL_LOG2_MASK 0x001F0000u
#define FZ_TB_SERVO_GAIN(t) (FZ_TB(t) + 0x0Cu)
#define FZ_TB_SERVO_GAIN_KP_SHIFT 0
#define FZ_TB_SERVO_GAIN_KP_MASK 0x0000FFFFu
#define FZ_TB_SERVO_GAIN_KI_SHIFT 16
#define FZ_TB_SERVO_GAIN_KI_MASK 0xFFFF0000u
#define FZ_TB_SERVO_GATE(t) (FZ_TB(t) + 0x10u)
#define FZ_TB_STEP_THRESHOLD(t) (FZ_TB(t) + 0x14u)
#define FZ_TB_SLEW_THRESHOLD(t) (FZ_TB(t) + 0x18u)
#define FZ_TB_LOCK_THRESHOLD(t) (FZ_TB(t) + 0x1Cu)
#define FZ_TB_HOLDOVER_TIMEOUT(t) (FZ_TB(t) + 0x20u)
#define FZ_TB_SLEW_BOUND(t) (FZ_TB(t) + 0x24u)
#define FZ_TB_PPS_CTRL(t) (FZ_TB(t) + 0x28u)
#define FZ_TB_PPS_CTRL_ENABLE (1u << 0)
#define FZ_TB_PPS_COMPENSATION(t) (FZ_TB(t) + 0x2Cu)
#define FZ_TB_PPS_WIDTH(t) (FZ_TB(t) + 0x30u)
#define FZ_TB_EPOCH_LO(t) (FZ_TB(t) + 0x34u)
#define FZ_TB_EPOCH_HI(t) (FZ_TB(t) + 0x38u)
#define FZ_TB_SET_SEC_HI(t) (FZ_TB(t) + 0x40u)
#define FZ_TB_SET_SEC_LO(t) (FZ_TB(t) + 0x44u)
#define FZ_TB_SET_NS(t) (FZ_TB(t) + 0x48u)
#define FZ_TB_SET_FRAC(t) (FZ_TB(t) + 0x4Cu)
#define FZ_TB_STEP_SEC_HI(t) (FZ_TB(t) + 0x50u)
#define FZ_TB_STEP_SEC_HI_NEG (1u << 31)
#define FZ_TB_STEP_SEC_LO(t) (FZ_TB(t) + 0x54u)
#define FZ_TB_STEP_NS(t) (FZ_TB(t) + 0x58u)
#define FZ_TB_STEP_FRAC(t) (FZ_TB(t) + 0x5Cu)
#define FZ_TB_RATE(t) (FZ_TB(t) + 0x60u)
#define FZ_TB_SLEW_HI(t) (FZ_TB(t) + 0x64u)
#define FZ_TB_SLEW_LO(t) (FZ_TB(t) + 0x68u)
#define FZ_TB_SNAP_SEC_HI(t) (FZ_TB(t) + 0x70u)
#define FZ_TB_SNAP_SEC_LO(t) (FZ_TB(t) + 0x74u)
#define FZ_TB_SNAP_NS(t) (FZ_TB(t) + 0x78u)
#define FZ_TB_SNAP_FRAC(t) (FZ_TB(t) + 0x7Cu)

/* port p */
#define FZ_PORT(p) (0x0800u + 0x80u * (p))
#define FZ_PORT_CTRL(p) (FZ_PORT(p) + 0x00u)
#define FZ_PORT_CTRL_ENABLE (1u << 0)
#define FZ_PORT_CTRL_SW_TIMESTAMPS (1u << 1)
#define FZ_PORT_CTRL_PEER_ENABLE (1u << 2)
#define FZ_PORT_CTRL_PEER_TWO_STEP (1u << 3)
#define FZ_PORT_PDELAY_INTERVAL(p) (FZ_PORT(p) + 0x04u)
#define FZ_PORT_RX_LATENCY(p) (FZ_PORT(p) + 0x08u)
#define FZ_PORT_TX_LATENCY(p) (FZ_PORT(p) + 0x0Cu)
#define FZ_PORT_ASYMMETRY(p) (FZ_PORT(p) + 0x10u)
#define FZ_PORT_RATE_LIMIT(p) (FZ_PORT(p) + 0x14u)
#define FZ_PORT_RATE_LIMIT_PERIOD_SHIFT 0
#define FZ_PORT_RATE_LIMIT_PERIOD_MASK 0x00FFFFFFu
#define FZ_PORT_RATE_LIMIT_BURST_SHIFT 24
#define FZ_PORT_RATE_LIMIT_BURST_MASK 0xFF000000u
#define FZ_TPL_CTRL(p) (FZ_PORT(p) + 0x18u)
#define FZ_TPL_CTRL_ENCAP_SHIFT 0
#define FZ_TPL_CTRL_ENCAP_MASK 0x00000003u
#define FZ_TPL_CTRL_ENCAP_NONE 0u
#define FZ_TPL_CTRL_ENCAP_L2 1u
#define FZ_TPL_CTRL_ENCAP_IPV4 2u
#define FZ_TPL_CTRL_ENCAP_IPV6 3u
#define FZ_TPL_CTRL_VLANS_SHIFT 2
#define FZ_TPL_CTRL_VLANS_MASK 0x0000000Cu
#define FZ_TPL_CTRL_DSCP_SHIFT 4
#define FZ_TPL_CTRL_DSCP_MASK 0x000003F0u
#define FZ_TPL_CTRL_TTL_SHIFT 16
#define FZ_TPL_CTRL_TTL_MASK 0x00FF0000u
#define FZ_TPL_OUTER_TAG(p) (FZ_PORT(p) + 0x1Cu)
#define FZ_TPL_OUTER_TAG_TCI_MASK 0x0000FFFFu
#define FZ_TPL_OUTER_TAG_TPID_SHIFT 16
#define FZ_TPL_OUTER_TAG_TPID_MASK 0xFFFF0000u
#define FZ_TPL_INNER_TCI(p) (FZ_PORT(p) + 0x20u)
#define FZ_TPL_SRC_MAC_HI(p) (FZ_PORT(p) + 0x24u)
#define FZ_TPL_SRC_MAC_LO(p) (FZ_PORT(p) + 0x28u)
#define FZ_TPL_DST_MAC_HI(p) (FZ_PORT(p) + 0x2Cu)
#define FZ_TPL_DST_MAC_LO(p) (FZ_PORT(p) + 0x30u)
#define FZ_TPL_PEER_MAC_HI(p) (FZ_PORT(p) + 0x34u)
#define FZ_TPL_PEER_MAC_LO(p) (FZ_PORT(p) + 0x38u)
#define FZ_TPL_IPV4_SRC(p) (FZ_PORT(p) + 0x3Cu)
#define FZ_TPL_IPV4_DST(p) (FZ_PORT(p) + 0x40u)
#define FZ_TPL_IPV4_PEER(p) (FZ_PORT(p) + 0x44u)
/* word k holds address bits 127 - 32k down to 96 - 32k */
#define FZ_TPL_IPV6_SRC(p, k) (FZ_PORT(p) + 0x48u + 4u * (k))
#define FZ_TPL_IPV6_DST(p, k) (FZ_PORT(p) + 0x58u + 4u * (k))
#define FZ_TPL_IPV6_PEER(p, k) (FZ_PORT(p) + 0x68u + 4u * (k))
#define FZ_PORT_PEER_STATUS(p) (FZ_PORT(p) + 0x78u)
#define FZ_PORT_PEER_STATUS_VALID (1u << 0)
#define FZ_PORT_PEER_STATUS_SATURATED (1u << 1)
#define FZ_PORT_PEER_STATUS_COUNT_SHIFT 8
#define FZ_PORT_PEER_STATUS_COUNT_MASK 0x0000FF00u
#define FZ_PORT_PEER_STATUS_DELAY_HI_SHIFT 24
#define FZ_PORT_PEER_STATUS_DELAY_HI_MASK 0xFF000000u
#define FZ_PORT_LINK_DELAY(p) (FZ_PORT(p) + 0x7Cu)

/* context of port p and time base t */
#define FZ_CTX(p, t) (0x0C00u + 0x20u * (4u * (p) + (t)))
#define FZ_CTX_ROLE(p, t) (FZ_CTX(p, t) + 0x00u)
#define FZ_CTX_ROLE_DISABLED 0u
#define FZ_CTX_ROLE_MASTER 1u
#define FZ_CTX_ROLE_SLAVE 2u
#define FZ_CTX_CTRL(p, t) (FZ_CTX(p, t) + 0x04u)
#define FZ_CTX_CTRL_TWO_STEP (1u << 0)
#define FZ_CTX_CTRL_LOG_SYNC_SHIFT 8
#define FZ_CTX_CTRL_LOG_SYNC_MASK 0x0000FF00u
#define FZ_CTX_CTRL_LOG_DELAY_REQ_SHIFT 16
#define FZ_CTX_CTRL_LOG_DELAY_REQ_MASK 0x00FF0000u
#define FZ_CTX_CTRL_PENDING_LIMIT_SHIFT 24
#define FZ_CTX_CTRL_PENDING_LIMIT_MASK 0x0F000000u
#define FZ_CTX_SYNC_INTERVAL(p, t) (FZ_CTX(p, t) + 0x08u)
#define FZ_CTX_SYNC_PHASE(p, t) (FZ_CTX(p, t) + 0x0Cu)
#define FZ_CTX_DELAY_REQ_INTERVAL(p, t) (FZ_CTX(p, t) + 0x10u)
#define FZ_CTX_PARENT_CLOCK_HI(p, t) (FZ_CTX(p, t) + 0x14u)
#define FZ_CTX_PARENT_CLOCK_LO(p, t) (FZ_CTX(p, t) + 0x18u)
#define FZ_CTX_PARENT_PORT(p, t) (FZ_CTX(p, t) + 0x1Cu)

/* counters, 32 bits, wrapping, not cleared by a read */
#define FZ_PORT_COUNTER(p, k) (0x1000u + 0x80u * (p) + 4u * (k))
#define FZ_GLOBAL_COUNTER(k) (0x1400u + 4u * (k))

/* store status, read only: entries in use in the timestamp store bank of port p */
#define FZ_STORE_OCCUPANCY(p) (0x1480u + 4u * (p))
#define FZ_STORE_OCCUPANCY_MASK 0x000000FFu

enum fz_port_counter {
  FZ_CNT_DROP_NONE = 0,
  FZ_CNT_DROP_XGMII = 1,
  FZ_CNT_DROP_FCS = 2,
  FZ_CNT_DROP_VERSION = 3,
  FZ_CNT_DROP_LEN_FRAME = 4,
  FZ_CNT_DROP_LEN_TYPE = 5,
  FZ_CNT_DROP_DOMAIN = 6,
  FZ_CNT_DROP_IPV4_OPT = 7,
  FZ_CNT_DROP_IPV4_FRAG = 8,
  FZ_CNT_DROP_UDP_LEN = 9,
  FZ_CNT_DROP_IPV6_EXT = 10,
  FZ_CNT_TS_DUPLICATE = 11,
  FZ_CNT_TS_OVERFLOW = 12,
  FZ_CNT_TS_AGED = 13,
  FZ_CNT_SW_RATE_DROP = 14,
  FZ_CNT_SW_QUEUE_DROP = 15,
  FZ_CNT_CPU_MALFORMED = 16,
  FZ_CNT_TX_NO_TRAILER = 17,
  FZ_CNT_TX_DRAINED = 18,
  FZ_CNT_PDELAY_RESP_LOST = 19,
  FZ_CNT_PDELAY_RESP_LATE = 20,
  FZ_CNT_PDELAY_RESP_DUPLICATE = 21,
  FZ_CNT_PDELAY_FU_LOST = 22,
  FZ_CNT_PDELAY_FU_LATE = 23,
  FZ_CNT_PDELAY_FU_DUPLICATE = 24,
  FZ_CNT_PDELAY_FOREIGN = 25,
  FZ_CNT_PDELAY_BODY_DISCARD = 26,
  FZ_CNT_RX_EDIT_REFUSED = 27,
  FZ_CNT_TX_EDIT_REFUSED = 28,
  FZ_PORT_COUNTERS = 29
};

enum fz_global_counter {
  FZ_CNT_SERVO_CMD_DROPPED = 0,
  FZ_CNT_EPOCH_DISCARD = 1,
  FZ_CNT_IDENTITY_DISCARD = 2,
  FZ_CNT_NS_RANGE_DISCARD = 3,
  FZ_CNT_FOLLOW_UP_TIMEOUT = 4,
  FZ_CNT_NOTE_OVERFLOW = 5,
  FZ_CNT_SW_TS_OVERFLOW = 6,
  FZ_CNT_PPS_REJECTED = 7,
  FZ_CNT_EVENT_REJECTED = 8,
  FZ_CNT_SYNC_NO_TS = 9,
  FZ_CNT_DELAY_REQ_NO_TS = 10,
  FZ_GLOBAL_COUNTERS = 11
};

/* software transmit buffer: word k of buffer b, frame octets 4k to 4k + 3, the first in bits 7:0 */
#define FZ_SWTX_WORD(b, k) (0x8000u + 0x200u * (b) + 4u * (k))
#define FZ_SWTX_BUFFER_BYTES 512u

#endif
