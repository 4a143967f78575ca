/* =============================================================================
 * mpsn_regs.h : Marengo-PSN controller registers for software
 * ============================================================================= */

#ifndef MPSN_REGS_H
#define MPSN_REGS_H

/* ===========================================================================
 * Address map
 * =========================================================================== */

#define MPSN_CSR_BASE              0x00000000u
#define MPSN_CSR_SIZE              0x00001000u
#define MPSN_WINDOW_BASE           0x80000000u
#define MPSN_WINDOW_SIZE           0x40000000u

#define MPSN_WINDOW_RING_SHIFT     24u
#define MPSN_WINDOW_RING_MASK      0x03000000u
#define MPSN_WINDOW_NODE_SHIFT     18u
#define MPSN_WINDOW_NODE_MASK      0x00FC0000u
#define MPSN_WINDOW_REG_SHIFT      2u
#define MPSN_WINDOW_REG_MASK       0x0003FFFCu

#define MPSN_WINDOW_ADDR(ring, node, reg)                                   \
  (MPSN_WINDOW_BASE |                                                       \
   (((unsigned)(ring) << MPSN_WINDOW_RING_SHIFT) & MPSN_WINDOW_RING_MASK) | \
   (((unsigned)(node) << MPSN_WINDOW_NODE_SHIFT) & MPSN_WINDOW_NODE_MASK) | \
   (((unsigned)(reg) << MPSN_WINDOW_REG_SHIFT) & MPSN_WINDOW_REG_MASK))

/* ===========================================================================
 * Register offsets
 * =========================================================================== */

#define MPSN_ID                    0x000u
#define MPSN_BUILD                 0x004u
#define MPSN_RING_CTRL             0x008u
#define MPSN_DESC_OP               0x010u
#define MPSN_DESC_ADDR             0x014u
#define MPSN_DESC_DATA             0x018u
#define MPSN_DESC_MASK             0x01Cu
#define MPSN_DESC_POLL             0x020u
#define MPSN_DESC_PUSH             0x024u
#define MPSN_TICKET                0x028u
#define MPSN_CPL_HEAD              0x030u
#define MPSN_CPL_DATA              0x034u
#define MPSN_CPL_LEVEL             0x038u
#define MPSN_ATTEMPT_TIME          0x040u
#define MPSN_RETRY_LIMIT           0x044u
#define MPSN_QUARANTINE_TIME       0x048u
#define MPSN_FAIL_LIMIT            0x04Cu
#define MPSN_RMW_LIMIT             0x050u
#define MPSN_TICK_DIV              0x054u
#define MPSN_IDLE_MIN              0x058u
#define MPSN_FLUSH_LEN             0x05Cu
#define MPSN_DELIN                 0x060u
#define MPSN_DOWN_TIME             0x064u
#define MPSN_NODE_COUNT            0x070u
#define MPSN_RING_STATUS(r)        (0x080u + 4u * (unsigned)(r))
#define MPSN_FAILED_LO(r)          (0x100u + 8u * (unsigned)(r))
#define MPSN_FAILED_HI(r)          (0x104u + 8u * (unsigned)(r))
#define MPSN_RESERVED_LO(r)        (0x120u + 8u * (unsigned)(r))
#define MPSN_RESERVED_HI(r)        (0x124u + 8u * (unsigned)(r))
#define MPSN_BCAST_MAP_LO(r)       (0x180u + 8u * (unsigned)(r))
#define MPSN_BCAST_MAP_HI(r)       (0x184u + 8u * (unsigned)(r))
#define MPSN_COUNT(r, k)           (0x200u + 0x20u * (unsigned)(r) + 4u * (unsigned)(k))
#define MPSN_IRQ_STATUS            0x300u
#define MPSN_IRQ_MASK              0x304u
#define MPSN_FAULT_HEAD            0x308u
#define MPSN_FAULT_OVERFLOW        0x30Cu
#define MPSN_SEQ_BASE              0x400u

/* ===========================================================================
 * Reset values
 * =========================================================================== */

#define MPSN_ID_VALUE              0x4D500103u
#define MPSN_ATTEMPT_TIME_RESET    0x00001000u
#define MPSN_RETRY_LIMIT_RESET     3u
#define MPSN_QUARANTINE_TIME_RESET 0x00001000u
#define MPSN_FAIL_LIMIT_RESET      4u
#define MPSN_RMW_LIMIT_RESET       4u
#define MPSN_TICK_DIV_RESET        450u
#define MPSN_IDLE_MIN_RESET        16u
#define MPSN_FLUSH_LEN_RESET       32u
#define MPSN_DELIN_RESET           0x00000607u
#define MPSN_DOWN_TIME_RESET       0x00010000u
#define MPSN_NODE_COUNT_RESET      0x40404040u

/* ===========================================================================
 * Fields
 * =========================================================================== */

/* BUILD */
#define MPSN_BUILD_TAP             0x00000001u
#define MPSN_BUILD_SEQ             0x00000002u
#define MPSN_BUILD_BCAST           0x00000004u
#define MPSN_BUILD_RINGS_SHIFT     4u
#define MPSN_BUILD_RINGS_MASK      0x000000F0u
#define MPSN_BUILD_TAGS_SHIFT      8u
#define MPSN_BUILD_TAGS_MASK       0x0000FF00u

/* RING_CTRL */
#define MPSN_RING_CTRL_RESYNC(r)   (1u << (unsigned)(r))

/* DESC_OP */
#define MPSN_DESC_OP_OP_SHIFT      0u
#define MPSN_DESC_OP_OP_MASK       0x00000007u
#define MPSN_DESC_OP_RING_SHIFT    4u
#define MPSN_DESC_OP_RING_MASK     0x00000030u
#define MPSN_DESC_OP_NODE_SHIFT    8u
#define MPSN_DESC_OP_NODE_MASK     0x00003F00u
#define MPSN_DESC_OP_ACKS_SHIFT    16u
#define MPSN_DESC_OP_ACKS_MASK     0x007F0000u

/* DESC_ADDR */
#define MPSN_DESC_ADDR_MASK        0x0000FFFFu

/* DESC_POLL */
#define MPSN_DESC_POLL_INTERVAL_SHIFT 0u
#define MPSN_DESC_POLL_INTERVAL_MASK  0x0000FFFFu
#define MPSN_DESC_POLL_TIMEOUT_SHIFT  16u
#define MPSN_DESC_POLL_TIMEOUT_MASK   0xFFFF0000u

/* TICKET */
#define MPSN_TICKET_MASK           0x000000FFu

/* CPL_HEAD */
#define MPSN_CPL_HEAD_VALID        0x80000000u
#define MPSN_CPL_HEAD_DATA         0x40000000u
#define MPSN_CPL_HEAD_CODE_SHIFT   24u
#define MPSN_CPL_HEAD_CODE_MASK    0x0F000000u
#define MPSN_CPL_HEAD_RING_SHIFT   20u
#define MPSN_CPL_HEAD_RING_MASK    0x00300000u
#define MPSN_CPL_HEAD_TICKET_SHIFT 0u
#define MPSN_CPL_HEAD_TICKET_MASK  0x000000FFu

/* CPL_LEVEL */
#define MPSN_CPL_LEVEL_HELD_SHIFT     0u
#define MPSN_CPL_LEVEL_HELD_MASK      0x000000FFu
#define MPSN_CPL_LEVEL_RESERVED_SHIFT 8u
#define MPSN_CPL_LEVEL_RESERVED_MASK  0x0000FF00u
#define MPSN_CPL_DEPTH                128u

/* Field widths of the timing registers */
#define MPSN_TIME_MASK             0x00FFFFFFu
#define MPSN_LIMIT_MASK            0x0000000Fu
#define MPSN_TICK_DIV_MASK         0x00000FFFu
#define MPSN_IDLE_MIN_MASK         0x0000001Fu
#define MPSN_FLUSH_LEN_MASK        0x000000FFu

/* DELIN */
#define MPSN_DELIN_ALPHA_SHIFT     0u
#define MPSN_DELIN_ALPHA_MASK      0x0000000Fu
#define MPSN_DELIN_DELTA_SHIFT     8u
#define MPSN_DELIN_DELTA_MASK      0x00000F00u

/* NODE_COUNT */
#define MPSN_NODE_COUNT_SHIFT(r)   (8u * (unsigned)(r))
#define MPSN_NODE_COUNT_MASK(r)    (0xFFu << MPSN_NODE_COUNT_SHIFT(r))

/* RING_STATUS */
#define MPSN_RING_STATUS_DELIN_SHIFT 0u
#define MPSN_RING_STATUS_DELIN_MASK  0x00000003u
#define MPSN_RING_STATUS_DOWN        0x00000010u
#define MPSN_RING_STATUS_RESYNC      0x00000020u
#define MPSN_RING_STATUS_TAGS_SHIFT  8u
#define MPSN_RING_STATUS_TAGS_MASK   0x00001F00u

/* COUNT */
#define MPSN_COUNT_MASK            0x0000FFFFu

/* IRQ_STATUS and IRQ_MASK */
#define MPSN_IRQ_RING_DOWN(r)      (1u << (unsigned)(r))
#define MPSN_IRQ_NODE_FAILED(r)    (1u << (4u + (unsigned)(r)))
#define MPSN_IRQ_FAULT_RECORD      0x00000100u
#define MPSN_IRQ_FAULT_OVERFLOW    0x00000200u
#define MPSN_IRQ_SEQ_DONE          0x00000400u
#define MPSN_IRQ_ALL               0x000007FFu

/* FAULT_HEAD */
#define MPSN_FAULT_HEAD_VALID      0x80000000u
#define MPSN_FAULT_HEAD_RING_SHIFT 24u
#define MPSN_FAULT_HEAD_RING_MASK  0x03000000u
#define MPSN_FAULT_HEAD_NODE_SHIFT 16u
#define MPSN_FAULT_HEAD_NODE_MASK  0x003F0000u
#define MPSN_FAULT_HEAD_TAG_SHIFT  8u
#define MPSN_FAULT_HEAD_TAG_MASK   0x00000F00u
#define MPSN_FAULT_HEAD_CAUSE_SHIFT 0u
#define MPSN_FAULT_HEAD_CAUSE_MASK 0x0000000Fu

/* FAULT_OVERFLOW */
#define MPSN_FAULT_OVERFLOW_MASK   0x0000FFFFu

/* ===========================================================================
 * Codes
 * =========================================================================== */

/* Operations in DESC_OP */
#define MPSN_OP_READ               0u
#define MPSN_OP_WRITE              1u
#define MPSN_OP_RMW                2u
#define MPSN_OP_POLL               3u
#define MPSN_OP_BROADCAST          4u
#define MPSN_OP_RESERVE            5u
#define MPSN_OP_RELEASE            6u

/* Completion codes in CPL_HEAD */
#define MPSN_CPL_OK                0u
#define MPSN_CPL_CONFLICT          1u
#define MPSN_CPL_TIMEOUT           2u
#define MPSN_CPL_NOT_SENT          3u
#define MPSN_CPL_BUSY              4u
#define MPSN_CPL_BRIDGE_TIMEOUT    5u
#define MPSN_CPL_INST_RESET        6u
#define MPSN_CPL_NO_RECORD         7u
#define MPSN_CPL_BAD_REG           8u
#define MPSN_CPL_RESERVED          9u
#define MPSN_CPL_NODE_FAILED       10u
#define MPSN_CPL_RING_DOWN         11u
#define MPSN_CPL_POLL_TIMEOUT      12u
#define MPSN_CPL_PARTIAL           13u
#define MPSN_CPL_UNSUPPORTED       14u
#define MPSN_CPL_CORE_RESET        15u

/* Ring counters, index k of MPSN_COUNT */
#define MPSN_COUNT_HEC             0u
#define MPSN_COUNT_CRC             1u
#define MPSN_COUNT_STALE           2u
#define MPSN_COUNT_DUPLICATE       3u
#define MPSN_COUNT_UNSERVED        4u
#define MPSN_COUNT_RETRANSMIT      5u
#define MPSN_COUNT_PHASE_TIMEOUT   6u
#define MPSN_COUNT_SYNC_LOST       7u

/* Delineation states in RING_STATUS */
#define MPSN_DELIN_HUNT            0u
#define MPSN_DELIN_PRESYNC         1u
#define MPSN_DELIN_SYNC            2u

/* Node-local registers, reached through the window with bit 15 set */
#define MPSN_NODE_INFO             0x8000u
#define MPSN_NODE_GROUP_MASK       0x8001u
#define MPSN_NODE_DELIN            0x8002u
#define MPSN_NODE_BRIDGE_TIMEOUT   0x8003u
#define MPSN_NODE_INSERT_LIMIT     0x8004u
#define MPSN_NODE_HEC_ERRORS       0x8005u
#define MPSN_NODE_CRC_ERRORS       0x8006u
#define MPSN_NODE_INSERT_DROPS     0x8007u
#define MPSN_NODE_STATUS           0x8008u
#define MPSN_NODE_RECORD(h)        (0x8010u + (unsigned)(h))
#define MPSN_NODE_BCAST_RECORD(h)  (0x8014u + (unsigned)(h))

#endif /* MPSN_REGS_H */
