/* Yellowlegs-TOE register map */

#ifndef YL_TOE_REGS_H
#define YL_TOE_REGS_H

/* Identifier, block code "YL" and release 1.0 */
#define YL_ID_VALUE                0x594C0100u
#define YL_ID_BLOCK                0x594Cu
#define YL_ID_MAJOR                1u
#define YL_ID_MINOR                0u
#define YL_ID_MAJOR_LSB            8u
#define YL_ID_BLOCK_LSB            16u
#define YL_ID_MINOR_W              8u
#define YL_ID_MAJOR_W              8u
#define YL_ID_BLOCK_W              16u

/* AXI4-Lite port */
#define YL_AXIL_ADDR_W             16u
#define YL_AXIL_DATA_W             32u

/* Global registers */
#define YL_REG_ID                  0x0000u
#define YL_REG_STATUS              0x0004u
#define YL_REG_LOCAL_MAC_LO        0x0008u
#define YL_REG_LOCAL_MAC_HI        0x000Cu
#define YL_REG_RCV_WND             0x0010u
#define YL_REG_IP_TTL              0x0014u
#define YL_REG_RTO_INIT            0x0018u
#define YL_REG_RTO_MAX             0x001Cu
#define YL_REG_RETRY_LIMIT         0x0020u
#define YL_REG_TIME_WAIT           0x0024u
#define YL_REG_RESV_LIMIT          0x0028u

/* Global status bits */
#define YL_STATUS_EVT_PEND_BIT     0u
#define YL_STATUS_ING_OPEN_BIT     1u
#define YL_STATUS_EGR_BUSY_BIT     2u

/* Receive window register */
#define YL_RCV_WND_SCALE_LSB       16u

/* Counters, read only, wrap at 2^32 */
#define YL_REG_CNT_BASE            0x0100u
#define YL_REG_CNT(index)          (YL_REG_CNT_BASE + 4u * (index))
#define YL_CNT_RX_FRAMES           0u
#define YL_CNT_TX_FRAMES           1u
#define YL_CNT_RX_DROP_BASE        2u
#define YL_CNT_ORDER_DROP_BASE     14u
#define YL_NUM_COUNTERS            18u

/* ARM_REFUSED counters, read only, reason 1 to YL_NUM_ARM_REFUSALS */
#define YL_REG_REFUSED_BASE        0x0180u
#define YL_REG_REFUSED(reason)     (YL_REG_REFUSED_BASE + 4u * ((reason) - 1u))
#define YL_NUM_ARM_REFUSALS        12u

/* Receive drop reasons, counter YL_CNT_RX_DROP_BASE + reason */
#define YL_RXDROP_FCS              0u
#define YL_RXDROP_ERROR            1u
#define YL_RXDROP_RUNT             2u
#define YL_RXDROP_LONG             3u
#define YL_RXDROP_MAC              4u
#define YL_RXDROP_NOT_IPV4         5u
#define YL_RXDROP_IP_CSUM          6u
#define YL_RXDROP_FRAGMENT         7u
#define YL_RXDROP_NOT_TCP          8u
#define YL_RXDROP_NO_MATCH         9u
#define YL_RXDROP_TCP_CSUM         10u
#define YL_RXDROP_MALFORM          11u
#define YL_NUM_RX_DROPS            12u

/* Order drop reasons, counter YL_CNT_ORDER_DROP_BASE + reason, event reason bit */
#define YL_ODROP_STATE             0u
#define YL_ODROP_SPEC              1u
#define YL_ODROP_ROOM              2u
#define YL_ODROP_OVERMSS           3u

/* Refusal reasons, also the ARM_REFUSED event reason */
#define YL_REFUSE_NONE             0u
#define YL_REFUSE_NOT_ESTAB        1u
#define YL_REFUSE_CLOSE_PEND       2u
#define YL_REFUSE_SPEC_BUSY        3u
#define YL_REFUSE_UNSENT           4u
#define YL_REFUSE_INGRESS_OPEN     5u
#define YL_REFUSE_TEMPLATE         6u
#define YL_REFUSE_WINDOW           7u
#define YL_REFUSE_ROOM             8u
#define YL_REFUSE_RETRANSMIT       9u
#define YL_REFUSE_NOT_ARMED        10u
#define YL_REFUSE_TOO_LATE         11u
#define YL_REFUSE_BAD_FIELD        12u

/* Session registers */
#define YL_NUM_SESSIONS            32u
#define YL_SESS_BASE               0x1000u
#define YL_SESS_STRIDE             64u
#define YL_SESS_REG(session, reg)  (YL_SESS_BASE + YL_SESS_STRIDE * (session) + (reg))
#define YL_SESS_REMOTE_MAC_LO      0x00u
#define YL_SESS_REMOTE_MAC_HI      0x04u
#define YL_SESS_LOCAL_IP           0x08u
#define YL_SESS_REMOTE_IP          0x0Cu
#define YL_SESS_PORTS              0x10u
#define YL_SESS_VLAN               0x14u
#define YL_SESS_MSS                0x18u
#define YL_SESS_ISS                0x1Cu
#define YL_SESS_CMD                0x20u
#define YL_SESS_STATE              0x24u
#define YL_SESS_ROOM               0x28u
#define YL_SESS_SND_UNA            0x2Cu
#define YL_SESS_SND_NXT            0x30u
#define YL_SESS_RCV_NXT            0x34u
#define YL_SESS_SND_WND            0x38u
#define YL_SESS_PEER               0x3Cu

/* Session field layouts */
#define YL_PORTS_REMOTE_LSB        16u
#define YL_VLAN_EN_BIT             16u
#define YL_ROOM_RECORDS_LSB        16u
#define YL_PEER_WSCALE_LSB         16u
#define YL_MSS_WSCALE_LSB          16u
#define YL_MSS_WSCALE_EN_BIT       20u

/* Session state register */
#define YL_STATE_ARMED_BIT         8u
#define YL_STATE_IN_FLIGHT_BIT     9u
#define YL_STATE_INGRESS_OPEN_BIT  10u
#define YL_STATE_CLOSE_PEND_BIT    11u
#define YL_STATE_EVT_PEND_BIT      12u
#define YL_STATE_OPEN_PEND_BIT     13u

/* Connection states in the session state register */
#define YL_TCP_CLOSED              0u
#define YL_TCP_SYN_SENT            1u
#define YL_TCP_ESTABLISHED         2u
#define YL_TCP_FIN_WAIT_1          3u
#define YL_TCP_FIN_WAIT_2          4u
#define YL_TCP_CLOSING             5u
#define YL_TCP_TIME_WAIT           6u
#define YL_TCP_CLOSE_WAIT          7u
#define YL_TCP_LAST_ACK            8u

/* Commands */
#define YL_CMD_OPEN                1u
#define YL_CMD_CLOSE               2u
#define YL_CMD_ABORT               3u

/* Event codes on the event stream */
#define YL_EVT_ESTABLISHED         0u
#define YL_EVT_PEER_CLOSED         1u
#define YL_EVT_RETRANSMIT          2u
#define YL_EVT_ARM_REFUSED         3u
#define YL_EVT_ORDER_DROPPED       4u
#define YL_EVT_CLOSED              5u
#define YL_EVT_RESET               6u

/* RETRANSMIT event reason bits */
#define YL_EVT_RTX_TIMEOUT_BIT     0u
#define YL_EVT_RTX_FAST_BIT        1u

/* Templates */
#define YL_NUM_TEMPLATES           16u
#define YL_TPL_DESC_BASE           0x3000u
#define YL_TPL_DESC_STRIDE         32u
#define YL_TPL_DESC_REG(tpl, reg)  (YL_TPL_DESC_BASE + YL_TPL_DESC_STRIDE * (tpl) + (reg))
#define YL_TPL_LEN                 0x00u
#define YL_TPL_FIELD0              0x04u
#define YL_TPL_FIELD_STRIDE        4u
#define YL_TPL_VALID               0x14u
#define YL_TPL_DATA_BASE           0x4000u
#define YL_TPL_DATA_STRIDE         256u
#define YL_TPL_DATA_REG(tpl, byte) (YL_TPL_DATA_BASE + YL_TPL_DATA_STRIDE * (tpl) + (byte))
#define YL_FIELD_OFFSET_LSB        0u
#define YL_FIELD_WIDTH_LSB         8u
#define YL_FIELD_EN_BIT            15u
#define YL_TPL_DESC_WORDS          6u

/* Field widths, each field starts at bit 0 or at its LSB above */
#define YL_MAC_HI_W                16u
#define YL_RCV_WND_W               16u
#define YL_RCV_WND_SCALE_W         4u
#define YL_IP_TTL_W                8u
#define YL_TIMER_W                 16u
#define YL_RETRY_LIMIT_W           4u
#define YL_PORT_W                  16u
#define YL_VLAN_TCI_W              16u
#define YL_MSS_W                   16u
#define YL_CMD_W                   2u
#define YL_STATE_CONN_W            4u
#define YL_ROOM_BYTES_W            13u
#define YL_ROOM_RECORDS_W          6u
#define YL_PEER_MSS_W              16u
#define YL_PEER_WSCALE_W           4u
#define YL_DESC_LEN_W              9u
#define YL_FIELD_OFFSET_W          8u
#define YL_FIELD_WIDTH_W           4u

/* Reset values */
#define YL_RESET_RCV_WND           65535u
#define YL_RESET_RCV_WSCALE        0u
#define YL_RESET_IP_TTL            64u
#define YL_RESET_RTO_INIT          1000u
#define YL_RESET_RTO_MAX           60000u
#define YL_RESET_RETRY_LIMIT       6u
#define YL_RESET_TIME_WAIT         60000u
#define YL_RESET_RESV_LIMIT        1u
#define YL_RESET_SESS_MSS          1460u

/* AXI4-Lite responses */
#define YL_RESP_OKAY               0u
#define YL_RESP_SLVERR             2u

#endif
