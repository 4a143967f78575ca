/* =============================================================================
 * mpsn_adcseq_regs.h : Monitor-converter sequencer registers for software
 * ============================================================================= */

#ifndef MPSN_ADCSEQ_REGS_H
#define MPSN_ADCSEQ_REGS_H

/* ===========================================================================
 * Global registers
 * =========================================================================== */

#define ADCSEQ_ID                     0x000u
#define ADCSEQ_BUILD                  0x004u
#define ADCSEQ_BUILD_DEPTH            0x008u
#define ADCSEQ_CTRL                   0x010u
#define ADCSEQ_STATUS                 0x014u
#define ADCSEQ_COMMAND                0x018u
#define ADCSEQ_PARITY_FLIP            0x01Cu
#define ADCSEQ_SCAN_CTRL              0x020u
#define ADCSEQ_SCAN_LENGTH            0x024u
#define ADCSEQ_SCAN_PERIOD            0x028u
#define ADCSEQ_SETTLE                 0x030u
#define ADCSEQ_FAIL_LIMIT             0x034u
#define ADCSEQ_LOCK_SHARE             0x038u
#define ADCSEQ_EVENTS                 0x040u
#define ADCSEQ_IRQ_ENABLE             0x044u
#define ADCSEQ_IRQ_PENDING            0x048u
#define ADCSEQ_TIMEOUTS               0x060u
#define ADCSEQ_SPURIOUS_ENDS          0x064u
#define ADCSEQ_OVERRUNS               0x068u
#define ADCSEQ_PARITY_ERRORS          0x06Cu
#define ADCSEQ_LOCK_ERRORS            0x070u
#define ADCSEQ_SCAN_ERRORS            0x074u
#define ADCSEQ_CLAMPS                 0x078u

/* Window of converter k */
#define ADCSEQ_CONV_MIN(k)            (0x080u + 8u * (unsigned)(k))
#define ADCSEQ_CONV_MAX(k)            (0x084u + 8u * (unsigned)(k))

#define ADCSEQ_ID_VALUE               0x41530103u
#define ADCSEQ_ID_BLOCK(v)            (((v) >> 16) & 0xFFFFu)
#define ADCSEQ_ID_MAJOR(v)            (((v) >> 8) & 0xFFu)
#define ADCSEQ_ID_MINOR(v)            ((v) & 0xFFu)

#define ADCSEQ_BUILD_CONV(v)          ((v) & 0xFu)
#define ADCSEQ_BUILD_MUX_WIDTH(v)     (((v) >> 4) & 0x7u)
#define ADCSEQ_BUILD_CHANNELS(v)      (((v) >> 8) & 0x7Fu)
#define ADCSEQ_BUILD_LASERS(v)        (((v) >> 16) & 0x7Fu)
#define ADCSEQ_BUILD_ADC_WIDTH(v)     (((v) >> 24) & 0x1Fu)
#define ADCSEQ_BUILD_LOCK_DEPTH(v)    ((v) & 0x7Fu)

#define ADCSEQ_CTRL_RUN               (1u << 0)
#define ADCSEQ_SCAN_CTRL_RUN          (1u << 0)

#define ADCSEQ_STATUS_IDLE            (1u << 0)
#define ADCSEQ_STATUS_INIT            (1u << 1)
#define ADCSEQ_STATUS_SCAN_ACTIVE     (1u << 2)
#define ADCSEQ_STATUS_BUSY(v)         (((v) >> 8) & 0xFFu)
#define ADCSEQ_STATUS_FAILED(v)       (((v) >> 16) & 0xFFu)

/* COMMAND bit k restarts converter k */
#define ADCSEQ_CONV_RESTART(k)        (1u << (unsigned)(k))

#define ADCSEQ_PARITY_FLIP_ROUTE      (1u << 0)
#define ADCSEQ_PARITY_FLIP_CAL        (1u << 1)

#define ADCSEQ_SCAN_LENGTH_MAX        128u
#define ADCSEQ_SCAN_PERIOD_MASK       0xFFFFFFu
#define ADCSEQ_SETTLE_MASK            0xFFFFu
#define ADCSEQ_FAIL_LIMIT_MASK        0xFFu
#define ADCSEQ_LOCK_SHARE_MASK        0xFFu
#define ADCSEQ_CONV_WINDOW_MASK       0xFFFFu

/* CONV_MIN below this acts as this value */
#define ADCSEQ_CONV_TIME_MIN          20u

#define ADCSEQ_SCAN_PERIOD_RESET      45000u
#define ADCSEQ_SETTLE_RESET           16u
#define ADCSEQ_FAIL_LIMIT_RESET       4u
#define ADCSEQ_LOCK_SHARE_RESET       1u
#define ADCSEQ_CONV_MIN_RESET         20u
#define ADCSEQ_CONV_MAX_RESET         4000u

#define ADCSEQ_COUNTER_MAX            0xFFFFu

/* ===========================================================================
 * Events and interrupt
 * =========================================================================== */

/* EVENTS, IRQ_ENABLE and IRQ_PENDING share these bits */
#define ADCSEQ_EVENT_TIMEOUT(k)       (1u << (unsigned)(k))
#define ADCSEQ_EVENT_FAILED(k)        (1u << (8u + (unsigned)(k)))
#define ADCSEQ_EVENT_SPURIOUS         (1u << 16)
#define ADCSEQ_EVENT_OVERRUN          (1u << 17)
#define ADCSEQ_EVENT_PARITY           (1u << 18)
#define ADCSEQ_EVENT_LOCK_ERROR       (1u << 19)
#define ADCSEQ_EVENT_SCAN_ERROR       (1u << 20)
#define ADCSEQ_EVENTS_MASK            0x1FFFFFu

/* ===========================================================================
 * Scan list window
 * =========================================================================== */

#define ADCSEQ_SCAN_ENTRIES           128u
#define ADCSEQ_SCAN_ENTRY(i)          (0x200u + 4u * (unsigned)(i))

#define ADCSEQ_KIND_POWER             0u
#define ADCSEQ_KIND_CURRENT           1u

#define ADCSEQ_SCAN_VALUE(laser, kind) \
  (((unsigned)(laser) & 0x3Fu) | (((unsigned)(kind) & 0x1u) << 8))
#define ADCSEQ_SCAN_LASER(v)          ((v) & 0x3Fu)
#define ADCSEQ_SCAN_KIND(v)           (((v) >> 8) & 0x1u)

/* ===========================================================================
 * Sources and route window
 * =========================================================================== */

#define ADCSEQ_SRC_LOCK(c)            ((unsigned)(c))
#define ADCSEQ_SRC_POWER(l)           (64u + (unsigned)(l))
#define ADCSEQ_SRC_CURRENT(l)         (128u + (unsigned)(l))

/* Offsets of absent sources answer with an error */
#define ADCSEQ_ROUTE(s)               (0x400u + 4u * (unsigned)(s))

#define ADCSEQ_ROUTE_ENABLE           (1u << 0)
#define ADCSEQ_ROUTE_PARITY_BAD       (1u << 31)

/* Averaging count is 1 << avg */
#define ADCSEQ_ROUTE_VALUE(enable, conv, mux, avg)                     \
  (((unsigned)(enable) & 0x1u) | (((unsigned)(conv) & 0x7u) << 4) |   \
   (((unsigned)(mux) & 0x3Fu) << 8) | (((unsigned)(avg) & 0x3u) << 16))
#define ADCSEQ_ROUTE_CONV(v)          (((v) >> 4) & 0x7u)
#define ADCSEQ_ROUTE_MUX(v)           (((v) >> 8) & 0x3Fu)
#define ADCSEQ_ROUTE_AVG(v)           (((v) >> 16) & 0x3u)

/* ===========================================================================
 * Calibration window
 * =========================================================================== */

#define ADCSEQ_CAL_ENTRIES            256u
#define ADCSEQ_CAL(s)                 (0x800u + 4u * (unsigned)(s))

/* Offset is signed converter codes, gain is unsigned Q2.14 */
#define ADCSEQ_GAIN_ONE               0x4000u
#define ADCSEQ_CAL_VALUE(offset, gain) \
  (((unsigned)(offset) & 0xFFFFu) | (((unsigned)(gain) & 0xFFFFu) << 16))
#define ADCSEQ_CAL_OFFSET(v)          ((int)(((v) & 0xFFFFu) ^ 0x8000u) - 0x8000)
#define ADCSEQ_CAL_GAIN(v)            (((v) >> 16) & 0xFFFFu)

#endif
