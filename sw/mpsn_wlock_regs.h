/* =============================================================================
 * mpsn_wlock_regs.h : Wavelength-lock controller registers for software
 * ============================================================================= */

#ifndef MPSN_WLOCK_REGS_H
#define MPSN_WLOCK_REGS_H

/* ===========================================================================
 * Global registers
 * =========================================================================== */

#define WLOCK_ID                      0x000u
#define WLOCK_PARAMS                  0x004u
#define WLOCK_CTRL                    0x008u
#define WLOCK_SLOT_CYCLES             0x00Cu
#define WLOCK_ADC_TIMEOUT             0x010u
#define WLOCK_STATUS                  0x014u
#define WLOCK_IRQ_EVENT_MASK          0x018u
#define WLOCK_IRQ_PENDING_LO          0x020u
#define WLOCK_IRQ_PENDING_HI          0x024u
#define WLOCK_IRQ_ENABLE_LO           0x028u
#define WLOCK_IRQ_ENABLE_HI           0x02Cu
#define WLOCK_LOCKED_LO               0x030u
#define WLOCK_LOCKED_HI               0x034u
#define WLOCK_RSP_DROPPED             0x040u
#define WLOCK_RSP_FLAGGED             0x044u
#define WLOCK_ADC_TIMEOUTS            0x048u
#define WLOCK_SKIP_DAC                0x04Cu
#define WLOCK_SKIP_BUSY               0x050u
#define WLOCK_SKIP_PORT               0x054u
#define WLOCK_DISCARDED               0x058u

#define WLOCK_ID_VALUE                0x574C0103u
#define WLOCK_ID_BLOCK(v)             (((v) >> 16) & 0xFFFFu)
#define WLOCK_ID_MAJOR(v)             (((v) >> 8) & 0xFFu)
#define WLOCK_ID_MINOR(v)             ((v) & 0xFFu)

#define WLOCK_PARAMS_CHANNELS(v)      ((v) & 0x7Fu)
#define WLOCK_PARAMS_ADC_WIDTH(v)     (((v) >> 8) & 0x1Fu)

#define WLOCK_CTRL_RUN                (1u << 0)

#define WLOCK_SLOT_CYCLES_MIN         16u

#define WLOCK_STATUS_DAC_SKIPPED      (1u << 0)
#define WLOCK_STATUS_BUSY_SKIPPED     (1u << 1)
#define WLOCK_STATUS_PORT_SKIPPED     (1u << 2)
#define WLOCK_STATUS_HOLD             (1u << 8)
#define WLOCK_STATUS_DAC_WAITING      (1u << 9)
#define WLOCK_STATUS_INIT_DONE        (1u << 10)

/* ===========================================================================
 * Servo profiles
 * =========================================================================== */

#define WLOCK_PROFILES                4u
#define WLOCK_PROFILE(p, reg)         (0x100u + 0x40u * (unsigned)(p) + (reg))

#define WLOCK_PROF_GAIN_P             0x00u
#define WLOCK_PROF_GAIN_I             0x04u
#define WLOCK_PROF_DITHER             0x08u
#define WLOCK_PROF_LOCK               0x0Cu
#define WLOCK_PROF_UNLOCK             0x10u
#define WLOCK_PROF_LOSS               0x14u
#define WLOCK_PROF_MOTION             0x18u
#define WLOCK_PROF_SWEEP              0x1Cu
#define WLOCK_PROF_LIMITS             0x20u

/* Reset value of every profile */
#define WLOCK_PROF_GAIN_P_RESET       0x00000000u
#define WLOCK_PROF_GAIN_I_RESET       0x00003200u
#define WLOCK_PROF_DITHER_RESET       0x42210020u
#define WLOCK_PROF_LOCK_RESET         0x00040058u
#define WLOCK_PROF_UNLOCK_RESET       0x0003012Cu
#define WLOCK_PROF_LOSS_RESET         0x00080401u
#define WLOCK_PROF_MOTION_RESET       0x00080040u
#define WLOCK_PROF_SWEEP_RESET        0x01F40020u
#define WLOCK_PROF_LIMITS_RESET       0x00000803u

#define WLOCK_GAIN(gain, shift)       (((unsigned)(gain) & 0xFFFFu) | (((unsigned)(shift) & 0x1Fu) << 16))
#define WLOCK_DITHER(a, b, klog2, nlog2, err_shift)                 \
  (((unsigned)(a) & 0xFFFFu) | (((unsigned)(b) & 0xFu) << 16) |      \
   (((unsigned)(klog2) & 0x7u) << 20) | (((unsigned)(nlog2) & 0x7u) << 24) | \
   (((unsigned)(err_shift) & 0xFu) << 28))
#define WLOCK_THRESH_COUNT(thresh, count) \
  (((unsigned)(thresh) & 0xFFFFu) | (((unsigned)(count) & 0xFFu) << 16))
#define WLOCK_LOSS(loss_shift, loss_count, rail_count)                    \
  (((unsigned)(loss_shift) & 0xFu) | (((unsigned)(loss_count) & 0xFFu) << 8) | \
   (((unsigned)(rail_count) & 0xFFu) << 16))
#define WLOCK_MOTION(slew, move_step) \
  (((unsigned)(slew) & 0xFFFFu) | (((unsigned)(move_step) & 0xFFFFu) << 16))
#define WLOCK_SWEEP(sweep_step, min_peak) \
  (((unsigned)(sweep_step) & 0xFFFFu) | (((unsigned)(min_peak) & 0xFFFFu) << 16))
#define WLOCK_LIMITS(reacq_limit, miss_limit) \
  (((unsigned)(reacq_limit) & 0xFFu) | (((unsigned)(miss_limit) & 0xFFu) << 8))

#define WLOCK_MAX_K_LOG2              5u
#define WLOCK_MAX_N_LOG2              5u

/* ===========================================================================
 * Event registers
 * =========================================================================== */

#define WLOCK_EVENT(c)                (0x200u + 4u * (unsigned)(c))

#define WLOCK_EVENT_LOCKED            (1u << 0)
#define WLOCK_EVENT_UNLOCKED          (1u << 1)
#define WLOCK_EVENT_REACQUIRE         (1u << 2)
#define WLOCK_EVENT_FAULT             (1u << 3)

/* ===========================================================================
 * Channel window
 * =========================================================================== */

#define WLOCK_WINDOW(c, reg)          (0x400u + 0x40u * (unsigned)(c) + (reg))

#define WLOCK_CH_CFG                  0x00u
#define WLOCK_CH_SETPOINT             0x04u
#define WLOCK_CH_WINDOW               0x08u
#define WLOCK_CH_SWEEP                0x0Cu
#define WLOCK_CH_PARK                 0x10u
#define WLOCK_CH_COMMAND              0x14u
#define WLOCK_CH_STATE                0x18u
#define WLOCK_CH_BIAS                 0x1Cu
#define WLOCK_CH_INTEG_HI             0x20u
#define WLOCK_CH_INTEG_LO             0x24u
#define WLOCK_CH_ERROR                0x28u
#define WLOCK_CH_PEAK                 0x2Cu
#define WLOCK_CH_COUNTS               0x30u
#define WLOCK_CH_MISSES               0x34u
#define WLOCK_CH_PHASE                0x38u
#define WLOCK_CH_RUNS                 0x3Cu

#define WLOCK_CFG_THROUGH_PORT        (1u << 0)
#define WLOCK_CFG_PROFILE(p)          (((unsigned)(p) & 0x3u) << 4)
#define WLOCK_PAIR(low, high)         (((unsigned)(low) & 0xFFFFu) | (((unsigned)(high) & 0xFFFFu) << 16))

#define WLOCK_STATE_MODE(v)           ((v) & 0xFu)
#define WLOCK_STATE_RESUME(v)         (((v) >> 4) & 0xFu)
#define WLOCK_STATE_ASKER(v)          (((v) >> 8) & 0xFu)
#define WLOCK_STATE_FAULT(v)          (((v) >> 12) & 0x7u)
#define WLOCK_STATE_TOKEN             (1u << 15)
#define WLOCK_STATE_HOLD_CMD          (1u << 16)
#define WLOCK_STATE_HOLD_TAKEN        (1u << 17)
#define WLOCK_STATE_CAUSE(v)          (((v) >> 18) & 0x3u)
#define WLOCK_STATE_MINUS             (1u << 20)
#define WLOCK_STATE_REACQ_RUN(v)      (((v) >> 24) & 0xFFu)

/* Modes */
#define WLOCK_MODE_OFF                0u
#define WLOCK_MODE_QUEUED             1u
#define WLOCK_MODE_MOVE               2u
#define WLOCK_MODE_SWEEP              3u
#define WLOCK_MODE_LOCKING            4u
#define WLOCK_MODE_LOCKED             5u
#define WLOCK_MODE_HOLD               6u
#define WLOCK_MODE_MANUAL             7u
#define WLOCK_MODE_FAULT              8u

/* Fault reasons */
#define WLOCK_FAULT_NONE              0u
#define WLOCK_FAULT_NO_PEAK           1u
#define WLOCK_FAULT_RAIL              2u
#define WLOCK_FAULT_SIGNAL            3u
#define WLOCK_FAULT_ADC               4u

/* Commands */
#define WLOCK_CMD_ENABLE              1u
#define WLOCK_CMD_DISABLE             2u
#define WLOCK_CMD_HOLD                3u
#define WLOCK_CMD_RELEASE             4u
#define WLOCK_CMD_MANUAL              5u
#define WLOCK_CMD_RESTART             6u

#endif
