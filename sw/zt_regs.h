/* =============================================================================
 * zt_regs.h : Zanzibar-TSN register offsets and fields
 * ============================================================================= */

#ifndef ZT_REGS_H
#define ZT_REGS_H

#include <stdint.h>

/* =============================================================================
 * Global registers
 * ============================================================================= */

#define ZT_ID                       0x0000u
#define ZT_CTRL                     0x0004u
#define ZT_STATUS                   0x0008u
#define ZT_IRQ_STATUS               0x000Cu
#define ZT_IRQ_ENABLE               0x0010u
#define ZT_AGE_PERIOD               0x0014u
#define ZT_TC_MODE                  0x0020u
#define ZT_GEN_ACTION               0x0024u
#define ZT_RR_EPS                   0x0028u
#define ZT_CLOCK_ID_LO              0x002Cu
#define ZT_CLOCK_ID_HI              0x0030u
#define ZT_CNT_CTRL                 0x0034u
#define ZT_VERSION                  0x0038u
#define ZT_BUF_FREE                 0x0040u
#define ZT_BUF_LOW                  0x0044u

#define ZT_ID_VALUE                 0x5A540001u

#define ZT_CTRL_AGE_EN              (1u << 0)

#define ZT_STATUS_INIT_DONE         (1u << 0)

/* IRQ_STATUS and IRQ_ENABLE */
#define ZT_IRQ_CAP0                 (1u << 0)
#define ZT_IRQ_CAP1                 (1u << 1)
#define ZT_IRQ_TSF_NONEMPTY         (1u << 2)
#define ZT_IRQ_GCL                  (1u << 8)
#define ZT_IRQ_PDLY                 (1u << 9)
#define ZT_IRQ_SERVO                (1u << 10)
#define ZT_IRQ_TS                   (1u << 11)
#define ZT_IRQ_PSF                  (1u << 12)

#define ZT_AGE_PERIOD_RESET         0x3B9ACA00u

#define ZT_TC_MODE_P2P              (1u << 0)
#define ZT_TC_MODE_TWO_STEP         (1u << 1)
#define ZT_TC_MODE_RR_AUTO          (1u << 2)
#define ZT_TC_MODE_GM_PORT_SHIFT    8
#define ZT_TC_MODE_GM_PORT_MASK     (0xFu << 8)

#define ZT_CNT_CTRL_CLEAR_ON_READ   (1u << 0)

#define ZT_VERSION_VALUE            0x00000100u
#define ZT_VERSION_MINOR_SHIFT      0
#define ZT_VERSION_MINOR_MASK       (0xFFu << 0)
#define ZT_VERSION_MAJOR_SHIFT      8
#define ZT_VERSION_MAJOR_MASK       (0xFFu << 8)

/* BUF_FREE and BUF_LOW */
#define ZT_BUF_CELLS_MASK           0x00000FFFu
#define ZT_BUF_RESET                0x00000800u

/* GEN_ACTION fields and values */
#define ZT_GEN_ACTION_ANNOUNCE_SHIFT    0
#define ZT_GEN_ACTION_ANNOUNCE_MASK     (0x3u << 0)
#define ZT_GEN_ACTION_SIGNALING_SHIFT   2
#define ZT_GEN_ACTION_SIGNALING_MASK    (0x3u << 2)
#define ZT_GEN_ACTION_MANAGEMENT_SHIFT  4
#define ZT_GEN_ACTION_MANAGEMENT_MASK   (0x3u << 4)

#define ZT_GEN_ACT_FORWARD          0u
#define ZT_GEN_ACT_COPY             1u
#define ZT_GEN_ACT_TRAP             2u
#define ZT_GEN_ACT_DROP             3u

/* =============================================================================
 * Time base registers
 * ============================================================================= */

#define ZT_TOD_NS                   0x0100u
#define ZT_TOD_SEC_LO               0x0104u
#define ZT_TOD_SEC_HI               0x0108u
#define ZT_RC_NS                    0x010Cu
#define ZT_RC_SEC_LO                0x0110u
#define ZT_RC_SEC_HI                0x0114u
#define ZT_SET_NS                   0x0118u
#define ZT_SET_SEC_LO               0x011Cu
#define ZT_SET_SEC_HI               0x0120u
#define ZT_TIME_CMD                 0x0124u
#define ZT_ADDEND_NS                0x0128u
#define ZT_ADDEND_FRAC              0x012Cu
#define ZT_SLEW                     0x0130u
#define ZT_PPS_WIDTH                0x0134u
#define ZT_CAP0_NS                  0x0138u
#define ZT_CAP0_SEC_LO              0x013Cu
#define ZT_CAP0_SEC_HI              0x0140u
#define ZT_CAP1_NS                  0x0144u
#define ZT_CAP1_SEC_LO              0x0148u
#define ZT_CAP1_SEC_HI              0x014Cu

/* Capture i at ZT_CAP0_* + ZT_CAP_STRIDE * i */
#define ZT_CAP_STRIDE               0x000Cu

#define ZT_NS_MASK                  0x3FFFFFFFu
#define ZT_SEC_HI_MASK              0x0000FFFFu

#define ZT_TIME_CMD_SET             (1u << 0)
#define ZT_TIME_CMD_STEP            (1u << 1)
#define ZT_TIME_CMD_NEG             (1u << 2)

#define ZT_ADDEND_NS_MASK           0x000000FFu
#define ZT_ADDEND_NS_RESET          16u
#define ZT_PPS_WIDTH_RESET          0x000F4240u

/* =============================================================================
 * Host timestamp FIFO
 * ============================================================================= */

#define ZT_TSF_STATUS               0x0180u
#define ZT_TSF_INFO                 0x0184u
#define ZT_TSF_SEC_LO               0x0188u
#define ZT_TSF_SEC_HI               0x018Cu
#define ZT_TSF_NS                   0x0190u

#define ZT_TSF_DEPTH                16u

#define ZT_TSF_STATUS_ENTRIES_SHIFT 0
#define ZT_TSF_STATUS_ENTRIES_MASK  (0x1Fu << 0)
#define ZT_TSF_STATUS_OVERFLOW      (1u << 8)

#define ZT_TSF_INFO_PORT_SHIFT      0
#define ZT_TSF_INFO_PORT_MASK       (0xFu << 0)
#define ZT_TSF_INFO_TAG_SHIFT       8
#define ZT_TSF_INFO_TAG_MASK        (0xFFu << 8)

/* =============================================================================
 * Forwarding table access
 * ============================================================================= */

#define ZT_FDB_CMD                  0x0200u
#define ZT_FDB_MAC_LO               0x0204u
#define ZT_FDB_MAC_HI               0x0208u
#define ZT_FDB_DATA                 0x020Cu
#define ZT_FDB_INDEX                0x0210u

#define ZT_FDB_CMD_OP_SHIFT         0
#define ZT_FDB_CMD_OP_MASK          (0x7u << 0)
#define ZT_FDB_CMD_FOUND            (1u << 30)
#define ZT_FDB_CMD_FAIL             (1u << 31)

#define ZT_FDB_OP_INSERT            1u
#define ZT_FDB_OP_LOOKUP            2u
#define ZT_FDB_OP_DELETE            3u
#define ZT_FDB_OP_READ              4u

/* FDB_MAC_LO holds address bytes 2 to 5, byte 5 in bits 7:0 */
#define ZT_FDB_MAC_HI_MAC_SHIFT     0
#define ZT_FDB_MAC_HI_MAC_MASK      (0xFFFFu << 0)
#define ZT_FDB_MAC_HI_VID_SHIFT     16
#define ZT_FDB_MAC_HI_VID_MASK      (0xFFFu << 16)

#define ZT_FDB_DATA_PORT_MASK_SHIFT 0
#define ZT_FDB_DATA_PORT_MASK_MASK  (0x1FFu << 0)
#define ZT_FDB_DATA_STATIC          (1u << 16)
#define ZT_FDB_DATA_VALID           (1u << 17)
#define ZT_FDB_DATA_SH_VALID        (1u << 18)
#define ZT_FDB_DATA_AGE_SHIFT       20
#define ZT_FDB_DATA_AGE_MASK        (0xFu << 20)
#define ZT_FDB_DATA_SH_SHIFT        24
#define ZT_FDB_DATA_SH_MASK         (0xFFu << 24)

#define ZT_FDB_INDEX_WAY_SHIFT      0
#define ZT_FDB_INDEX_WAY_MASK       (0x3u << 0)
#define ZT_FDB_INDEX_SET_SHIFT      2
#define ZT_FDB_INDEX_SET_MASK       (0x3FFu << 2)

/* =============================================================================
 * Global counters
 * ============================================================================= */

#define ZT_GCOUNTER(i)              (0x0300u + 4u * (uint32_t)(i))

#define ZT_GCNT_LEARN_REFUSED       0
#define ZT_GCNT_LEARN_NEW           1
#define ZT_GCNT_AGE_REMOVED         2
#define ZT_GCNT_TS_SET_FULL         3
#define ZT_GCNT_TS_AGED             4
#define ZT_GCNT_RR_UPDATE           5
#define ZT_NUM_GCOUNTERS            6

/* =============================================================================
 * Queue configuration
 * ============================================================================= */

#define ZT_NUM_QUEUES               65
#define ZT_HOST_QUEUE               64
#define ZT_QUEUE(port, tc)          (8u * (uint32_t)(port) + (uint32_t)(tc))
#define ZT_QCFG(q)                  (0x0400u + 4u * (uint32_t)(q))

#define ZT_QCFG_RESERVE_SHIFT       0
#define ZT_QCFG_RESERVE_MASK        (0xFFFu << 0)
#define ZT_QCFG_LIMIT_SHIFT         16
#define ZT_QCFG_LIMIT_MASK          (0xFFFu << 16)
#define ZT_QCFG_RESET               0x07FF0000u

#define ZT_QDEPTH(q)                (0x0600u + 4u * (uint32_t)(q))
#define ZT_QDEPTH_MASK              0x00001FFFu

/* =============================================================================
 * Port registers
 * ============================================================================= */

#define ZT_NUM_PORTS                9
#define ZT_HOST_PORT                8
#define ZT_PORT_BASE(p)             (0x1000u + 0x100u * (uint32_t)(p))

#define ZT_PORT_CTRL                0x00u
#define ZT_PORT_MAX_LEN             0x04u
#define ZT_PORT_VLAN                0x08u
#define ZT_PORT_PTP_TC              0x0Cu
#define ZT_PORT_FLOOD_MASK          0x10u
#define ZT_PORT_RX_PHY_LAT          0x14u
#define ZT_PORT_TX_PHY_LAT          0x18u
#define ZT_PORT_LINK_DELAY          0x1Cu
#define ZT_PORT_COUNTER(i)          (0x40u + 4u * (uint32_t)(i))
#define ZT_PORT_RX_BYTES_HI         0xE4u
#define ZT_PORT_TX_BYTES_HI         0xE8u

#define ZT_PORT_REG(p, off)         (ZT_PORT_BASE(p) + (off))

#define ZT_PORT_CTRL_RX_EN          (1u << 0)
#define ZT_PORT_CTRL_TX_EN          (1u << 1)
#define ZT_PORT_CTRL_LEARN_EN       (1u << 2)
#define ZT_PORT_CTRL_RESET          0x7u

#define ZT_PORT_MAX_LEN_MASK        0x7FFu
#define ZT_PORT_MAX_LEN_MIN         64u
#define ZT_PORT_MAX_LEN_MAX         2000u

#define ZT_PORT_VLAN_PVID_SHIFT     0
#define ZT_PORT_VLAN_PVID_MASK      (0xFFFu << 0)
#define ZT_PORT_VLAN_DEF_TC_SHIFT   16
#define ZT_PORT_VLAN_DEF_TC_MASK    (0x7u << 16)
#define ZT_PORT_VLAN_RESET          0x00000001u

#define ZT_PORT_PTP_TC_MASK         0x7u
#define ZT_PORT_PTP_TC_RESET        7u

#define ZT_PORT_FLOOD_MASK_MASK     0x1FFu
#define ZT_PORT_FLOOD_MASK_RESET    0x0FFu

#define ZT_PORT_PHY_LAT_MASK        0xFFFFu

/* Port counter indices */
#define ZT_CNT_RX_FRAME             0
#define ZT_CNT_RX_FCS               1
#define ZT_CNT_RX_RUNT              2
#define ZT_CNT_RX_JABBER            3
#define ZT_CNT_RX_PHY               4
#define ZT_CNT_RX_RESET             5
#define ZT_CNT_DROP_NO_CELL         6
#define ZT_CNT_DROP_DEST            7
#define ZT_CNT_TX_FRAME             8
#define ZT_CNT_TX_BAD_FCS           9
#define ZT_CNT_TX_UNDERRUN          10
#define ZT_CNT_TX_TRUNC             11
#define ZT_CNT_PTP_CORRECTED        12
#define ZT_CNT_PTP_UNCORRECTED      13
#define ZT_CNT_PTP_DISCARDED        14
#define ZT_CNT_TS_MISS              15
#define ZT_CNT_DROP_SGATE           16
#define ZT_CNT_DROP_METER           17
#define ZT_CNT_DROP_SDU             18
#define ZT_CNT_GB_HOLD              19
#define ZT_CNT_TX_OVERRUN           20
#define ZT_CNT_PDLY_EXCHANGE        21
#define ZT_CNT_PDLY_DISCARD         22
#define ZT_CNT_TX_CLASS(tc)         (23 + (tc))
#define ZT_CNT_DROP_CLASS(tc)       (31 + (tc))
/* RX_BYTES and TX_BYTES are 64 bits wide. A read of the low word latches the
 * upper word into RX_BYTES_HI or TX_BYTES_HI. */
#define ZT_CNT_RX_BYTES             39
#define ZT_CNT_TX_BYTES             40
#define ZT_NUM_PORT_COUNTERS        41

/* =============================================================================
 * Unit register windows, 4 KiB each
 * ============================================================================= */

#define ZT_WIN_GCL                  0x2000u
#define ZT_WIN_PDLY                 0x3000u
#define ZT_WIN_SERVO                0x4000u
#define ZT_WIN_TS                   0x5000u
#define ZT_WIN_PSF                  0x6000u
#define ZT_WIN_SIZE                 0x1000u

#define ZT_WIN_REG(base, off)       ((base) + (off))

/* =============================================================================
 * Host stream sideband
 * ============================================================================= */

/* Host transmit tuser */
#define ZT_HTX_TAG_SHIFT            0
#define ZT_HTX_TAG_MASK             (0xFFu << 0)
#define ZT_HTX_TS_REQ               (1u << 8)
#define ZT_HTX_TC_SHIFT             9
#define ZT_HTX_TC_MASK              (0x7u << 9)
#define ZT_HTX_PORT_MASK_SHIFT      12
#define ZT_HTX_PORT_MASK_MASK       (0xFFu << 12)
#define ZT_HTX_LOOKUP               (1u << 20)

/* Host receive tuser, 88 bits, as bit positions */
#define ZT_HRX_NS_LSB               0
#define ZT_HRX_SEC_LSB              32
#define ZT_HRX_REASON_LSB           80
#define ZT_HRX_IN_PORT_LSB          84

#define ZT_REASON_FLOOD             1u
#define ZT_REASON_FDB               2u
#define ZT_REASON_PTP_TRAP          3u
#define ZT_REASON_PTP_COPY          4u

#endif /* ZT_REGS_H */
