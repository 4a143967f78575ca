/* =============================================================================
 * mpsn_lsafe_regs.h : Laser-array safety monitor registers for software
 * ============================================================================= */

#ifndef MPSN_LSAFE_REGS_H
#define MPSN_LSAFE_REGS_H

/* ===========================================================================
 * Global registers
 * =========================================================================== */

#define LSAFE_ID                      0x000u
#define LSAFE_PARAMS                  0x004u
#define LSAFE_LOCK                    0x008u
#define LSAFE_TRIP_COUNT              0x00Cu
#define LSAFE_LOW_COUNT               0x010u
#define LSAFE_SAMPLE_TIMEOUT          0x014u
#define LSAFE_SETTLE                  0x018u
#define LSAFE_CLK_LIMIT               0x01Cu
#define LSAFE_REF_LIMIT               0x020u
#define LSAFE_GLOBAL_FAULT            0x030u
#define LSAFE_GLOBAL_COMMAND          0x034u
#define LSAFE_EVENTS                  0x040u
#define LSAFE_IRQ_ENABLE              0x044u
#define LSAFE_IRQ_PENDING             0x048u
#define LSAFE_FAULT_EVENTS_LO         0x050u
#define LSAFE_FAULT_EVENTS_HI         0x054u
#define LSAFE_WARN_EVENTS_LO          0x058u
#define LSAFE_WARN_EVENTS_HI          0x05Cu
#define LSAFE_FIRST_FAULT             0x060u
#define LSAFE_FIRST_SAMPLE            0x064u
#define LSAFE_FIRST_TIME              0x068u
#define LSAFE_TIMESTAMP               0x06Cu
#define LSAFE_FAULT_COUNT             0x070u
#define LSAFE_WARN_COUNT              0x074u
#define LSAFE_ERROR_COUNT             0x078u
#define LSAFE_DROP_COUNT              0x07Cu

#define LSAFE_ID_VALUE                0x4C530103u
#define LSAFE_ID_BLOCK(v)             (((v) >> 16) & 0xFFFFu)
#define LSAFE_ID_MAJOR(v)             (((v) >> 8) & 0xFFu)
#define LSAFE_ID_MINOR(v)             ((v) & 0xFFu)

#define LSAFE_PARAMS_LASERS(v)        ((v) & 0x7Fu)
#define LSAFE_PARAMS_ADC_WIDTH(v)     (((v) >> 8) & 0x1Fu)

/* Any other value written to LOCK closes it */
#define LSAFE_KEY                     0x5AFE4C53u
#define LSAFE_LOCK_OPEN               (1u << 0)

#define LSAFE_TRIP_COUNT_MASK         0xFFu
#define LSAFE_LOW_COUNT_MASK          0xFFu
#define LSAFE_SAMPLE_TIMEOUT_MASK     0xFFFFFFu
#define LSAFE_SETTLE_MASK             0xFFFFu
#define LSAFE_CLK_LIMIT_MASK          0xFFFFu
#define LSAFE_REF_LIMIT_MASK          0xFFFFu

#define LSAFE_TRIP_COUNT_RESET        1u
#define LSAFE_LOW_COUNT_RESET         4u
#define LSAFE_SAMPLE_TIMEOUT_RESET    450000u
#define LSAFE_SETTLE_RESET            10u
#define LSAFE_CLK_LIMIT_RESET         64u
#define LSAFE_REF_LIMIT_RESET         128u

/* Global causes, latched in [2:0] and live in [10:8] */
#define LSAFE_GLOBAL_INTERLOCK        (1u << 0)
#define LSAFE_GLOBAL_CLOCK            (1u << 1)
#define LSAFE_GLOBAL_REF_CLOCK        (1u << 2)
#define LSAFE_GLOBAL_LATCHED(v)       ((v) & 0x7u)
#define LSAFE_GLOBAL_LIVE(v)          (((v) >> 8) & 0x7u)

#define LSAFE_GLOBAL_CMD_CLEAR        (1u << 0)

#define LSAFE_COUNTER_MAX             0xFFFFu

/* ===========================================================================
 * Events and interrupt
 * =========================================================================== */

#define LSAFE_EVENT_INTERLOCK         (1u << 0)
#define LSAFE_EVENT_CLOCK             (1u << 1)
#define LSAFE_EVENT_REF_CLOCK         (1u << 2)
#define LSAFE_EVENT_FIRST             (1u << 3)

/* IRQ_ENABLE and IRQ_PENDING: the EVENTS bits, then the laser event groups */
#define LSAFE_IRQ_INTERLOCK           (1u << 0)
#define LSAFE_IRQ_CLOCK               (1u << 1)
#define LSAFE_IRQ_REF_CLOCK           (1u << 2)
#define LSAFE_IRQ_FIRST               (1u << 3)
#define LSAFE_IRQ_FAULT               (1u << 4)
#define LSAFE_IRQ_WARN                (1u << 5)

/* Laser n in the LO register below 32, in the HI register from 32 */
#define LSAFE_LASER_EVENTS(lo, n)     ((lo) + (((unsigned)(n) >> 5) << 2))
#define LSAFE_LASER_EVENT_BIT(n)      (1u << ((unsigned)(n) & 31u))

/* ===========================================================================
 * First-fault record
 * =========================================================================== */

#define LSAFE_FIRST_LASER(v)          ((v) & 0x3Fu)
#define LSAFE_FIRST_GLOBAL            (1u << 8)
#define LSAFE_FIRST_CAUSE(v)          (((v) >> 12) & 0xFu)
#define LSAFE_FIRST_SAMPLE_VALID      (1u << 16)
#define LSAFE_FIRST_VALID             (1u << 31)

/* ===========================================================================
 * Laser window
 * =========================================================================== */

#define LSAFE_LASERS_MAX              64u
#define LSAFE_WINDOW(n, reg)          (0x800u + 0x20u * (unsigned)(n) + (reg))

#define LSAFE_POWER_TRIP              0x00u
#define LSAFE_POWER_WARN              0x04u
#define LSAFE_POWER_LOW               0x08u
#define LSAFE_CURRENT_MAX             0x0Cu
#define LSAFE_CONFIG                  0x10u
#define LSAFE_STATUS                  0x14u
#define LSAFE_SAMPLES                 0x18u
#define LSAFE_COMMAND                 0x1Cu

#define LSAFE_CONFIG_VALUE(scope, group) \
  (((unsigned)(scope) & 0x3u) | (((unsigned)(group) & 0xFu) << 4))
#define LSAFE_CONFIG_SCOPE(v)         ((v) & 0x3u)
#define LSAFE_CONFIG_GROUP(v)         (((v) >> 4) & 0xFu)

#define LSAFE_STATUS_STATE(v)         ((v) & 0x3u)
#define LSAFE_STATUS_HELD             (1u << 4)
#define LSAFE_STATUS_LIMITS_OK        (1u << 5)
#define LSAFE_STATUS_PARITY_BAD       (1u << 6)
#define LSAFE_STATUS_TRIP_LIVE        (1u << 7)
#define LSAFE_STATUS_CAUSES(v)        (((v) >> 16) & 0x1FFu)

#define LSAFE_SAMPLES_POWER(v)        ((v) & 0xFFFFu)
#define LSAFE_SAMPLES_CURRENT(v)      (((v) >> 16) & 0xFFFFu)

#define LSAFE_COMMAND_VALUE(code)     ((unsigned)(code) & 0x7u)
#define LSAFE_INJECT_VALUE(limit)     (LSAFE_CMD_INJECT | (((unsigned)(limit) & 0x3u) << 4))

/* Scopes */
#define LSAFE_SCOPE_SELF              0u
#define LSAFE_SCOPE_GROUP             1u
#define LSAFE_SCOPE_ALL               2u

/* States, bit 0 is the laser's enable register */
#define LSAFE_STATE_OFF               0u
#define LSAFE_STATE_STARTING          1u
#define LSAFE_STATE_FAULT             2u
#define LSAFE_STATE_ON                3u

/* Commands */
#define LSAFE_CMD_ENABLE              1u
#define LSAFE_CMD_DISABLE             2u
#define LSAFE_CMD_CLEAR               3u
#define LSAFE_CMD_TEST                4u
#define LSAFE_CMD_INJECT              5u

/* Limits named by INJECT */
#define LSAFE_LIMIT_POWER_TRIP        0u
#define LSAFE_LIMIT_POWER_WARN        1u
#define LSAFE_LIMIT_POWER_LOW         2u
#define LSAFE_LIMIT_CURRENT_MAX       3u

/* Cause codes: bit numbers of STATUS causes, and FIRST_FAULT codes */
#define LSAFE_CAUSE_OVER_POWER        0u
#define LSAFE_CAUSE_OVER_CURRENT      1u
#define LSAFE_CAUSE_UNDER_POWER       2u
#define LSAFE_CAUSE_TRIP              3u
#define LSAFE_CAUSE_NO_SAMPLE         4u
#define LSAFE_CAUSE_CONFIG            5u
#define LSAFE_CAUSE_TEST              6u
#define LSAFE_CAUSE_GROUP             7u
#define LSAFE_CAUSE_GLOBAL            8u
#define LSAFE_CAUSE_INTERLOCK         9u
#define LSAFE_CAUSE_CLOCK             10u
#define LSAFE_CAUSE_REF_CLOCK         11u

#define LSAFE_CAUSE_BIT(c)            (1u << (unsigned)(c))

#endif
