/* ==========================================================================
 * hmk_regs.h
 * Hummock-RTR register offsets and fields
 * ========================================================================== */

#ifndef HMK_REGS_H
#define HMK_REGS_H

/* --------------------------------------------------------------------------
 * Global registers
 * -------------------------------------------------------------------------- */

#define HMK_ID                          0x0000u
#define HMK_VERSION                     0x0004u
#define HMK_BUILD                       0x0008u
#define HMK_IRQ_STATUS                  0x0010u
#define HMK_IRQ_ENABLE                  0x0014u
#define HMK_VOTE_CORRECTED              0x0018u
#define HMK_INBAND_STATUS               0x0020u
#define HMK_INBAND_REQUESTS             0x0024u
#define HMK_INBAND_DISCARDS             0x0028u

#define HMK_ID_VALUE                    0x484D4B52u

#define HMK_VERSION_MINOR_SHIFT         0u
#define HMK_VERSION_MINOR_MASK          0x0000FFFFu
#define HMK_VERSION_MAJOR_SHIFT         16u
#define HMK_VERSION_MAJOR_MASK          0xFFFF0000u

#define HMK_BUILD_PORTS_SHIFT           0u
#define HMK_BUILD_PORTS_MASK            0x000000FFu
#define HMK_BUILD_VCS_SHIFT             8u
#define HMK_BUILD_VCS_MASK              0x00000F00u
#define HMK_BUILD_COPIES_SHIFT          12u
#define HMK_BUILD_COPIES_MASK           0x0000F000u
#define HMK_BUILD_ROWS_SHIFT            16u
#define HMK_BUILD_ROWS_MASK             0xFFFF0000u

/* Interrupt causes, in IRQ_STATUS and IRQ_ENABLE */
#define HMK_IRQ_LINK_DEATH              (1u << 0)
#define HMK_IRQ_PORT_MASKED             (1u << 1)
#define HMK_IRQ_FLUSH                   (1u << 2)
#define HMK_IRQ_UNCORRECTABLE           (1u << 3)
#define HMK_IRQ_TRUNCATION              (1u << 4)
#define HMK_IRQ_TABLE_DONE              (1u << 5)
#define HMK_IRQ_CLONE_DONE              (1u << 6)
#define HMK_IRQ_ALL                     0x0000007Fu

#define HMK_INBAND_STATUS_PRESENT       (1u << 0)
#define HMK_INBAND_STATUS_BUSY          (1u << 1)

/* --------------------------------------------------------------------------
 * Configuration
 * -------------------------------------------------------------------------- */

#define HMK_PORT_ENABLE                 0x0100u
#define HMK_EDGE_PORT                   0x0104u
#define HMK_PACKET_TIMEOUT              0x0108u
#define HMK_HEARTBEAT_PERIOD            0x010Cu
#define HMK_ESCAPE_WAIT                 0x0110u
#define HMK_COST_SHIFT                  0x0114u
#define HMK_NONMINIMAL_BIAS             0x0118u
#define HMK_SCRUB_INTERVAL              0x011Cu
#define HMK_MAINT_WAIT                  0x0120u
#define HMK_ACTIVE_EPOCH                0x0124u
#define HMK_VC0_HOLD                    0x0128u
#define HMK_LINK_GROUP(p)               (0x0180u + 4u * (unsigned)(p))

#define HMK_PACKET_TIMEOUT_MASK         0x0000FFFFu
#define HMK_HEARTBEAT_PERIOD_MASK       0x000000FFu
#define HMK_ESCAPE_WAIT_MASK            0x0000FFFFu
#define HMK_COST_SHIFT_MASK             0x00000007u
#define HMK_NONMINIMAL_BIAS_MASK        0x000000FFu
#define HMK_SCRUB_INTERVAL_MASK         0x0000FFFFu
#define HMK_MAINT_WAIT_MASK             0x000000FFu
#define HMK_ACTIVE_EPOCH_MASK           0x00000001u
#define HMK_VC0_HOLD_MASK               0x00000001u
#define HMK_LINK_GROUP_MASK             0x0000001Fu

#define HMK_PACKET_TIMEOUT_DEFAULT      2048u
#define HMK_HEARTBEAT_PERIOD_DEFAULT    64u
#define HMK_ESCAPE_WAIT_DEFAULT         64u
#define HMK_COST_SHIFT_DEFAULT          1u
#define HMK_NONMINIMAL_BIAS_DEFAULT     8u
#define HMK_SCRUB_INTERVAL_DEFAULT      1024u
#define HMK_MAINT_WAIT_DEFAULT          16u

/* --------------------------------------------------------------------------
 * Route table access
 * -------------------------------------------------------------------------- */

#define HMK_TABLE_ROW                   0x0200u
#define HMK_TABLE_ENTRY                 0x0204u
#define HMK_TABLE_MINIMAL               0x0208u
#define HMK_TABLE_NONMINIMAL            0x020Cu
#define HMK_TABLE_CMD                   0x0210u
#define HMK_TABLE_STATUS                0x0214u

#define HMK_TABLE_ROW_ROW_SHIFT         0u
#define HMK_TABLE_ROW_ROW_MASK          0x00000FFFu
#define HMK_TABLE_ROW_EPOCH_SHIFT       16u
#define HMK_TABLE_ROW_EPOCH_MASK        0x00010000u
#define HMK_TABLE_ROW_COPY_SHIFT        24u
#define HMK_TABLE_ROW_COPY_MASK         0x03000000u

#define HMK_TABLE_ENTRY_VC0_SHIFT       0u
#define HMK_TABLE_ENTRY_VC0_MASK        0x0000001Fu
#define HMK_TABLE_ENTRY_ESCAPE_SHIFT    8u
#define HMK_TABLE_ENTRY_ESCAPE_MASK     0x00001F00u
#define HMK_TABLE_ENTRY_VALID_SHIFT     31u
#define HMK_TABLE_ENTRY_VALID_MASK      0x80000000u

#define HMK_TABLE_CMD_NONE              0u
#define HMK_TABLE_CMD_READ              1u
#define HMK_TABLE_CMD_WRITE             2u
#define HMK_TABLE_CMD_CLONE             3u
#define HMK_TABLE_CMD_MASK              0x00000003u

#define HMK_TABLE_STATUS_BUSY           (1u << 0)
#define HMK_TABLE_STATUS_DONE           (1u << 1)
#define HMK_TABLE_STATUS_CORRECTED      (1u << 2)
#define HMK_TABLE_STATUS_UNCORRECTABLE  (1u << 3)
#define HMK_TABLE_STATUS_REJECTED       (1u << 4)
#define HMK_TABLE_STATUS_CLONE_ACTIVE   (1u << 8)

/* Table counters of copy g */
#define HMK_TABLE_COUNTERS(g)           (0x0280u + 16u * (unsigned)(g))
#define HMK_TC_LOOKUP_CORRECTED         0x0u
#define HMK_TC_SCRUB_CORRECTED          0x4u
#define HMK_TC_SCRUB_UNCORRECTABLE      0x8u
#define HMK_TC_CLONE_DONE               0xCu

/* --------------------------------------------------------------------------
 * Epoch counters, wrapping modulo 2^32
 * -------------------------------------------------------------------------- */

#define HMK_EPOCH_COUNTERS(e)           (0x0300u + 16u * (unsigned)(e))
#define HMK_EC_STAMPED_VC0              0x0u
#define HMK_EC_STAMPED_ALL              0x4u
#define HMK_EC_LEFT_VC0                 0x8u
#define HMK_EC_LEFT_ALL                 0xCu

/* --------------------------------------------------------------------------
 * Port registers
 * -------------------------------------------------------------------------- */

#define HMK_PORT_BASE(p)                (0x1000u + 128u * (unsigned)(p))
#define HMK_PORT_REG(p,                 offset)         (HMK_PORT_BASE(p) + (offset))

#define HMK_PORT_CTRL                   0x00u
#define HMK_PORT_STATUS                 0x04u
#define HMK_PORT_LINK_CRC_ERROR         0x08u
#define HMK_PORT_LINK_REPLAY            0x0Cu
#define HMK_PORT_LINK_DEATH             0x10u
#define HMK_PORT_LINK_RETRAIN           0x14u
#define HMK_PORT_LINK_REPLAY_TRUNCATED  0x18u
#define HMK_PORT_LINK_ECC_CORRECTED     0x1Cu
#define HMK_PORT_LINK_ECC_UNCORRECTABLE 0x20u
#define HMK_PORT_LINK_PROTOCOL_ERROR    0x24u
#define HMK_PORT_IN_ECC_CORRECTED       0x28u
#define HMK_PORT_IN_HEAD_DISCARD        0x2Cu
#define HMK_PORT_IN_BODY_ERROR          0x30u
#define HMK_PORT_IN_FLUSH               0x34u
#define HMK_PORT_IN_CREDIT_VIOLATION    0x38u
#define HMK_PORT_IN_PROTOCOL_ERROR      0x3Cu
#define HMK_PORT_IN_LINK_CLOSE          0x40u
#define HMK_PORT_IN_TRUNCATION          0x44u
#define HMK_PORT_IN_FLITS               0x48u
#define HMK_PORT_IN_PACKETS             0x4Cu
#define HMK_PORT_DROP_RANGE             0x50u
#define HMK_PORT_DROP_INVALID           0x54u
#define HMK_PORT_DROP_UNCORRECTABLE     0x58u
#define HMK_PORT_DROP_NO_PORT           0x5Cu
#define HMK_PORT_OUT_ECC_CORRECTED      0x60u
#define HMK_PORT_OUT_XBAR_ERROR         0x64u
#define HMK_PORT_OUT_ERROR_END          0x68u
#define HMK_PORT_OUT_FLITS              0x6Cu
#define HMK_PORT_OUT_PACKETS            0x70u
#define HMK_PORT_OUT_LEAVE              0x74u
#define HMK_PORT_LINK_REPLAY_UNKNOWN    0x78u
#define HMK_PORT_LINK_REPLAY_UNRESOLVED 0x7Cu

#define HMK_PORT_CTRL_RESTART           (1u << 0)
#define HMK_PORT_CTRL_REENABLE          (1u << 1)

#define HMK_PORT_STATUS_LIVE            (1u << 0)
#define HMK_PORT_STATUS_LINK_UP         (1u << 1)
#define HMK_PORT_STATUS_MASKED          (1u << 2)
#define HMK_PORT_STATUS_DEAD            (1u << 3)
#define HMK_PORT_STATUS_RESTARTING      (1u << 4)

#define HMK_PORT_REPLAY_UNKNOWN_MASK    0x000000FFu
#define HMK_PORT_RX_EXPECTED_SHIFT      8u
#define HMK_PORT_RX_EXPECTED_MASK       0x0000FF00u
#define HMK_PORT_RESOLVE_KNOWN          (1u << 16)
#define HMK_PORT_RX_KEPT                (1u << 16)
#define HMK_PORT_WINDOW_GEN_SHIFT       20u
#define HMK_PORT_WINDOW_GEN_MASK        0x00F00000u

/* --------------------------------------------------------------------------
 * In-band request and response flits (64-bit words)
 * -------------------------------------------------------------------------- */

#define HMK_MSG_HEADER_SHIFT            32u
#define HMK_MSG_OPCODE_SHIFT            28u
#define HMK_MSG_OPCODE_MASK             0xF0000000u
#define HMK_MSG_TAG_SHIFT               20u
#define HMK_MSG_TAG_MASK                0x0FF00000u
#define HMK_MSG_STATUS_SHIFT            18u
#define HMK_MSG_STATUS_MASK             0x000C0000u
#define HMK_MSG_OFFSET_SHIFT            0u
#define HMK_MSG_OFFSET_MASK             0x0000FFFFu

#define HMK_MSG_OP_READ                 1u
#define HMK_MSG_OP_WRITE                2u

#define HMK_MSG_STATUS_DONE             0u
#define HMK_MSG_STATUS_SLVERR           1u
#define HMK_MSG_STATUS_BAD_OP           2u

#endif /* HMK_REGS_H */
