==========================================================
Marengo-PSN Wavelength-Lock Controller Specification
==========================================================

.. sectnum::

Design
======

The wavelength-lock controller ``mpsn_wlock`` keeps the resonance of each
microring of an optical engine on its laser line. For every channel it
dithers the heater code by a square wave, demodulates the monitor
photodiode samples synchronously with the dither and moves the heater bias
through a fixed-point proportional-integral servo. It is a block of its own
and needs none of the instrument network's units. The management core
reaches it through an APB4 slave, and it drives two converter ports: a
request and response port toward a monitor ADC shared by all channels, and a
write port toward the heater DACs.

The block has one clock domain, given in the table below.

==========  ==========  =========  ==============================================
Domain      Clock       Frequency  Contents
==========  ==========  =========  ==============================================
core        ``clk_i``   450 MHz    the whole block, ``hold_i`` is synchronized in
==========  ==========  =========  ==============================================

Every channel runs the same loop. The scheduler gives each channel one slot
of a fixed time-division frame, in which the channel is sampled once. Each
sample passes through the engine, a pipeline over the channel context RAM
that accumulates the demodulated error, runs the servo at the end of each
update and decides the channel mode. Heater codes go to a code table, which
drains them to the DAC port. Host accesses to a channel run through the same
pipeline.

Ports and Parameters
====================

Parameters
----------

The build parameters are listed below.

================  =======  =====================================================
Parameter         Default  Function
================  =======  =====================================================
``NumChannels``   32       channels, 1 to 64
``AdcW``          12       ADC sample width in bits, 10 to 16, unsigned
================  =======  =====================================================

Heater codes are unsigned 16-bit values. Channel fields on the ports are six
bits wide whatever ``NumChannels`` is.

Ports
-----

The ports of ``mpsn_wlock`` are listed below. Every input is sampled and every
output is driven on the rising edge of ``clk_i``, except ``rst_ni`` and
``hold_i``.

=====================  ===  ===========  ===========================================
Port                   Dir  Width        Function
=====================  ===  ===========  ===========================================
``clk_i``              in   1            core clock
``rst_ni``             in   1            reset, active low, asynchronous assert
``paddr_i``            in   13           APB4 byte address
``psel_i``             in   1            APB4 select
``penable_i``          in   1            APB4 enable
``pwrite_i``           in   1            APB4 write
``pwdata_i``           in   32           APB4 write data
``pstrb_i``            in   4            APB4 write strobes
``pprot_i``            in   3            APB4 protection, ignored
``prdata_o``           out  32           APB4 read data
``pready_o``           out  1            APB4 ready
``pslverr_o``          out  1            APB4 slave error
``adc_req_valid_o``    out  1            ADC request valid
``adc_req_ready_i``    in   1            ADC request ready
``adc_req_chan_o``     out  6            channel to convert
``adc_req_tag_o``      out  8            request tag
``adc_rsp_valid_i``    in   1            ADC response valid, always accepted
``adc_rsp_tag_i``      in   8            tag of the answered request
``adc_rsp_data_i``     in   ``AdcW``     sample
``adc_rsp_error_i``    in   1            conversion failed, sample invalid
``dac_valid_o``        out  1            DAC write valid
``dac_ready_i``        in   1            DAC write ready
``dac_chan_o``         out  6            channel of the code
``dac_code_o``         out  16           heater code
``hold_i``             in   1            asynchronous, freezes every channel
``locked_o``           out  NumChannels  channel c is LOCKED
``irq_o``              out  1            level interrupt
=====================  ===  ===========  ===========================================

The ADC request and DAC write ports transfer in a cycle where valid and
ready are both high. Once valid is raised, it stays high and the channel,
tag and code stay stable until the transfer. The ADC may answer requests in
any order and answers each at most once. The tag of a request is the channel
in bits 7:2 and a two-bit request count in bits 1:0, which counts the
requests of that channel. A sample is unsigned and right-aligned, and the
block takes it as a 16-bit value with the upper bits zero.

Register Map
============

Access
------

The slave takes 32-bit word accesses. Global registers, profiles and event
registers answer without wait states, with ``pready_o`` high in the first
cycle of the access phase. A read of a global register returns the value
that the register holds in that cycle. A channel window access holds
``pready_o`` low until its operation has left the engine, at most 24 cycles
from the first cycle of the access phase when no more than one ADC response
arrives in any ``SLOT_CYCLES`` cycles. The first window access after a
reset can take ``NumChannels`` cycles more, while the engine initializes the
contexts.

An access ends with ``pslverr_o`` high, and has no effect, in each case
below. A read that ends with an error returns zero. A refused access is
answered without wait states, also in the channel window.

#. The address is unmapped, not word-aligned, or names a channel at or above
   ``NumChannels`` (event register or channel window).
#. A write names a register with no writable field (RO below).
#. A write has a strobe other than 0xF.
#. A write to ``SLOT_CYCLES`` or ``ADC_TIMEOUT`` while ``CTRL.RUN`` is 1.
#. A profile write with a K or N exponent above 5, or with ``MOVE_STEP`` or
   ``SWEEP_STEP`` zero.
#. A command write with a code that is not in the command table.

Unused bits of a register read as zero, and writes to them are ignored.

Global Registers
----------------

The global registers are listed below. W1C bits are cleared by writing one.

======  ===================  ====  ============  =============================================================
Offset  Name                 Type  Reset         Fields
======  ===================  ====  ============  =============================================================
0x000   ``ID``               RO    0x574C_0103   [31:16] block 0x574C, [15:8] major release, [7:0] minor release
0x004   ``PARAMS``           RO    build         [6:0] ``NumChannels``, [12:8] ``AdcW``
0x008   ``CTRL``             RW    0             [0] ``RUN``, the frame runs
0x00C   ``SLOT_CYCLES``      RW    16            [15:0] cycles per slot, a write below 16 stores 16
0x010   ``ADC_TIMEOUT``      RW    0xFFFF        [15:0] request timeout in cycles, reads the value in use
0x014   ``STATUS``           RW    0             [0] ``DAC_SKIPPED`` W1C, [1] ``BUSY_SKIPPED`` W1C, [2] ``PORT_SKIPPED`` W1C, [8] ``HOLD`` RO, [9] ``DAC_WAITING`` RO, [10] ``INIT_DONE`` RO
0x018   ``IRQ_EVENT_MASK``   RW    0xF           [3:0] event bits that make a channel pending
0x020   ``IRQ_PENDING_LO``   RO    0             pending channels 31 to 0
0x024   ``IRQ_PENDING_HI``   RO    0             pending channels 63 to 32
0x028   ``IRQ_ENABLE_LO``    RW    0             interrupt enable of channels 31 to 0
0x02C   ``IRQ_ENABLE_HI``    RW    0             interrupt enable of channels 63 to 32
0x030   ``LOCKED_LO``        RO    0             ``locked_o`` of channels 31 to 0
0x034   ``LOCKED_HI``        RO    0             ``locked_o`` of channels 63 to 32
0x040   ``RSP_DROPPED``      RW    0             responses dropped as unmatched, late or duplicate
0x044   ``RSP_FLAGGED``      RW    0             matched responses with the error flag
0x048   ``ADC_TIMEOUTS``     RW    0             requests ended by timeout
0x04C   ``SKIP_DAC``         RW    0             slots skipped because a code was not yet accepted
0x050   ``SKIP_BUSY``        RW    0             slots skipped because an operation of the channel was in flight
0x054   ``SKIP_PORT``        RW    0             slots skipped because an earlier request still waited for ready
0x058   ``DISCARDED``        RW    0             requests ended without an event by a command
======  ===================  ====  ============  =============================================================

The seven counters at 0x040 to 0x058 are 32 bits, hold at 0xFFFF_FFFF, and
are cleared by a write of any value. An event that is counted in the cycle
of the clearing write is lost. A skip that is counted in the cycle of a
write clearing its ``STATUS`` bit leaves the bit set. Bits of
``IRQ_ENABLE`` and ``IRQ_PENDING`` above ``NumChannels`` read as zero. The
``ADC_TIMEOUT`` value in use is the written value limited to the range 1 to
F-1, where F is the frame length ``NumChannels`` x ``SLOT_CYCLES``.
``STATUS.HOLD`` is the synchronized ``hold_i`` that the scheduler uses,
``STATUS.DAC_WAITING`` is high while a code is offered on the DAC port and
not taken, and ``STATUS.INIT_DONE`` rises when the contexts are initialized
after a reset. A write of ``RUN`` = 1 while ``RUN`` is 1 has no effect on the
frame.

Servo Profiles
--------------

Profile p (0 to 3) lies at 0x100 + 0x40 x p. Its registers are listed below,
with the reset value of every profile. All are RW, and offsets 0x24 to 0x3C
are unmapped.

======  =============  ============  ===================================================================================
Offset  Name           Reset         Fields
======  =============  ============  ===================================================================================
0x00    ``GAIN_P``     0x0000_0000   [15:0] ``KP`` signed, [20:16] ``KP_SHIFT``
0x04    ``GAIN_I``     0x0000_3200   [15:0] ``KI`` signed, [20:16] ``KI_SHIFT``
0x08    ``DITHER``     0x4221_0020   [15:0] ``A``, [19:16] ``B``, [22:20] ``K_LOG2``, [26:24] ``N_LOG2``, [31:28] ``ERR_SHIFT``
0x0C    ``LOCK``       0x0004_0058   [15:0] ``LOCK_THRESH``, [23:16] ``LOCK_COUNT``
0x10    ``UNLOCK``     0x0003_012C   [15:0] ``UNLOCK_THRESH``, [23:16] ``UNLOCK_COUNT``
0x14    ``LOSS``       0x0008_0401   [3:0] ``LOSS_SHIFT``, [15:8] ``LOSS_COUNT``, [23:16] ``RAIL_COUNT``
0x18    ``MOTION``     0x0008_0040   [15:0] ``SLEW``, [31:16] ``MOVE_STEP``
0x1C    ``SWEEP``      0x01F4_0020   [15:0] ``SWEEP_STEP``, [31:16] ``MIN_PEAK``
0x20    ``LIMITS``     0x0000_0803   [7:0] ``REACQ_LIMIT``, [15:8] ``MISS_LIMIT``
======  =============  ============  ===================================================================================

K = 2^``K_LOG2`` and N = 2^``N_LOG2``. A count of zero in ``LOCK_COUNT``,
``UNLOCK_COUNT``, ``LOSS_COUNT`` or ``RAIL_COUNT`` acts as one. A run is
compared with ``REACQ_LIMIT`` and ``MISS_LIMIT`` by "exceeds", and runs hold
at 255, so a limit of 255 turns its check off.
The reset profile gives A = 32, B = 1, K = 4, N = 4 and an update of
F = 2N(B+K) = 40 samples of each channel, one a frame. Its ``LOSS_SHIFT`` of
1 sets the loss limit at half the peak power. On the ring of the Targets
section the mean power over a dither period falls below half the peak at a
detuning of about FWHM/2, so a channel whose resonance has moved much
further than that from its bias cannot stay LOCKED.

The following limits must be kept by software, because the block does not
check them. With the 5 % thermal crosstalk between neighbouring rings, a
neighbour that moves or sweeps must not outrun a locked channel, so
0.05 x ``MOVE_STEP`` x F and 0.1 x N x ``SWEEP_STEP`` must each stay below
``SLEW``/2, with F in frames. The reset profile gives 16 and 12.8 against 32.
A sweep moves each neighbour's resonance by 0.05 x (``SWEEP_STOP`` -
``SWEEP_START``), so the sweep range of a channel must stay below 20 times
the margin of each locked neighbour's resonance to its window edges. The
reset sweep range is the whole code range and is meant to be narrowed by
software to the expected resonance.

Event Registers
---------------

The event register of channel c lies at 0x200 + 4 x c. Its bits are sticky,
set by the engine and cleared by writing one.

===  ===============  ====================================================
Bit  Name             Set when
===  ===============  ====================================================
0    ``LOCKED``       the channel enters LOCKED
1    ``UNLOCKED``     a loss of lock, where the channel leaves LOCKED
                      other than by a command or by hold
2    ``REACQUIRE``    a re-acquisition starts or a sweep fails
3    ``FAULT``        the channel enters FAULT
===  ===============  ====================================================

Channel c is pending while any of its event bits is set in
``IRQ_EVENT_MASK``. ``irq_o`` is high while a pending channel has its
enable bit set. A bit set by the engine in the cycle of a clearing write
stays set.

Channel Window
--------------

The window of channel c lies at 0x400 + 0x40 x c, 16 registers. Every access
runs as an operation of the engine. The registers are listed below.

======  ===================  ====  ======================================================================
Offset  Name                 Type  Fields
======  ===================  ====  ======================================================================
0x00    ``CFG``              RW    [0] ``POLARITY`` (0 drop port, 1 through port), [5:4] ``PROFILE``
0x04    ``SETPOINT``         RW    [15:0] error setpoint, signed
0x08    ``WINDOW``           RW    [15:0] ``MIN``, [31:16] ``MAX``
0x0C    ``SWEEP``            RW    [15:0] ``SWEEP_START``, [31:16] ``SWEEP_STOP``
0x10    ``PARK``             RW    [15:0] park code, [31:16] manual target
0x14    ``COMMAND``          WO    [2:0] command, reads zero
0x18    ``STATE``            RO    [3:0] mode, [7:4] resume mode, [11:8] move asker, [14:12] fault reason, [15] sweep token, [16] HOLD command, [17] ``hold_i`` taken, [19:18] cause, [20] minus phase, [31:24] re-acquisition run
0x1C    ``BIAS``             RO    [15:0] bias, [31:16] target
0x20    ``INTEG_HI``         RO    integrator bits 33:16, sign-extended
0x24    ``INTEG_LO``         RO    [15:0] integrator bits 15:0, [31:16] last code written
0x28    ``ERROR``            RO    [15:0] last error e, signed, [31:16] last mean power
0x2C    ``PEAK``             RO    [15:0] peak power, [31:16] peak code
0x30    ``COUNTS``           RO    [15:0] lock losses, [31:16] re-acquisitions
0x34    ``MISSES``           RO    [15:0] missing samples, [23:16] consecutive missing samples
0x38    ``PHASE``            RO    [5:0] samples in the phase, [13:8] period, [23:16] lock run, [31:24] unlock run
0x3C    ``RUNS``             RO    [7:0] loss run, [15:8] rail run, [31:16] move destination
======  ===================  ====  ======================================================================

The reset context of every channel is mode OFF with every state field zero,
``CFG`` 0, ``SETPOINT`` 0, ``MIN`` 0, ``MAX`` 0xFFFF, ``SWEEP_START`` 0,
``SWEEP_STOP`` 0xFFFF, park code 0 and manual target 0. The three totals of
``COUNTS`` and ``MISSES`` hold at 0xFFFF, the runs at 0xFF.

The mode, fault reason and command codes are given below.

=====  ===========  ============  ===========
Code   Mode         Fault reason  Command
=====  ===========  ============  ===========
0      OFF          none          (refused)
1      QUEUED       NO_PEAK       ENABLE
2      MOVE         RAIL          DISABLE
3      SWEEP        SIGNAL        HOLD
4      LOCKING      ADC           RELEASE
5      LOCKED                     MANUAL
6      HOLD                       RESTART
7      MANUAL                     (refused)
8      FAULT
=====  ===========  ============  ===========

The cause field is 0 none, 1 loss of power, 2 rail.

Scheduling
==========

Frame
-----

While ``CTRL.RUN`` is 1 the scheduler runs a frame of ``NumChannels`` slots
of ``SLOT_CYCLES`` cycles. Slot c belongs to channel c. The frame starts at
slot 0 in the second cycle after the access phase of the write that sets
``RUN``, and stops when ``RUN`` is cleared. Requests and operations already
started still end as below.

At the start of its slot a channel is served as its mode asks. Whether a
channel is to be served is decided in the first cycle of its slot, and a
channel that comes to need service later in the slot waits for its next
slot. The class of each mode is given below.

=================================  ================================
Mode                               Served at its slot by
=================================  ================================
SWEEP, LOCKING, LOCKED             an ADC request
MOVE                               a tick
QUEUED                             a tick that may grant the token
OFF, HOLD, MANUAL, FAULT           nothing
=================================  ================================

A channel whose synchronized ``hold_i`` differs from the value its last
request or tick carried gets a tick instead, in any mode. Every request and
tick carries the synchronized ``hold_i`` of the cycle in which it is
issued.

A channel that is to be served is served in the first cycle of its slot in
which none of the conditions below holds, and it is tried again in every
cycle of its slot until then, each time with the state of that cycle. It
stops being tried when it no longer needs to be served. If a condition
still holds in the last cycle of the slot, the slot is skipped and counted
in the first counter that applies in that cycle. A skipped slot makes no
event.

#. ``SKIP_BUSY``: an operation of the channel is in the engine or waits in
   the event FIFO, a request of the channel is outstanding, or a window
   operation of the channel enters the engine in that cycle.
#. ``SKIP_DAC``: a code of the channel waits in the code table, in the
   second output register or on the DAC port.
#. ``SKIP_PORT`` (requests only): an earlier request is offered and is not
   transferred in that cycle.

Each skip also sets the ``STATUS`` bit of its reason.

ADC Requests
------------

A request is outstanding from the cycle it is issued until it ends. The timeout
counts from the cycle in which the request is transferred. A response is
matched when its tag names an outstanding request by channel and count. The
outcomes are listed below, where T is the ``ADC_TIMEOUT`` in use and t the
transfer cycle.

=====================================================  ======================================================
Case                                                   Outcome
=====================================================  ======================================================
matched response in cycle t+1 to t+T-1, flag low       request ends, sample event
matched response in cycle t+1 to t+T-1, flag high      request ends, missing-sample event, ``RSP_FLAGGED``
no matched response by cycle t+T                       request ends in cycle t+T, missing-sample event, ``ADC_TIMEOUTS``
response that matches no outstanding request           dropped, ``RSP_DROPPED``
=====================================================  ======================================================

A late, duplicate or unknown response, one with a channel at or above
``NumChannels``, or one sampled in or before the cycle of its request's
transfer, matches nothing. Every request therefore ends exactly once,
and a channel never has two requests outstanding. A response that arrives
while the block is in reset, or in the cycle its reset is released, is
ignored.

The request count of every channel is zero after reset and increments with
every request, discarded ones included. A tag therefore returns after four
requests of a channel, so the ADC must answer within three frames of a
request or never. A response to a request made before a reset of the block
can match a request made after it, so the ADC must drop its outstanding
requests when the block is reset. The timeout of a request is the T in
force when it is transferred.

Events
------

Sample events, missing-sample events and ticks wait in the event FIFO and
enter the engine in order, one a cycle, each as soon as no operation of its
channel is in the engine. A channel has at most one event in the FIFO, so a
FIFO of ``NumChannels`` entries never overflows. Window operations enter only when the event FIFO
is empty and no operation of their channel is in the engine. Two operations
of one channel are never in the engine together.

A request is outstanding from the cycle in which it is issued until the end
of the cycle in which its event is placed in the FIFO (cycle t+1 for a response sampled in
cycle t, cycle t+T for a timeout). A command (a write to ``COMMAND``) that
enters the engine in a cycle in which a request of its channel is
outstanding marks that request discarded. The request then
ends as above but makes no event and is counted in ``DISCARDED`` in place of
its own counter. ``RSP_FLAGGED`` and ``ADC_TIMEOUTS`` do not count it.

Sweep Token
-----------

Only the channel that holds the sweep token sweeps. A QUEUED channel gets
the token in a tick at its slot when no channel holds it and its ``hold_i``
is unchanged, so the token passes in slot order. A token released at the
write-back in cycle w is free from cycle w+1. The holder keeps it through the
move to the sweep start, the sweep and the move to the peak, and releases it
as it leaves that path for any other mode. A grant that the channel does not
use, because it is no longer QUEUED or enters HOLD in the same operation,
releases the token at once.

Code Table
----------

The code table holds the latest code of each channel and a pending bit. An
engine operation that changes a channel's output code writes the new code
there at once, replacing a pending one. Pending codes leave the table one
a cycle, in round-robin order of channel number starting after the channel
last taken, into a pair of output registers. The port register drives the
DAC port, and a second register behind it holds one code while the port
waits.

The table gives up a code in every cycle in which the second register is
empty and a code is pending, whatever ``dac_ready_i`` is. The code goes to
the port register when that register is empty or transfers in the same
cycle, and to the second register otherwise. A transfer while the second
register is full moves its code to the port register. With ``dac_ready_i``
held high the port therefore transfers a code in every cycle while codes
are pending, and ``dac_ready_i`` never decides which code leaves the table.

A code offered on the port stays there until taken. While the port waits,
the second register holds the code that the table gave up in the first
cycle of the wait in which a code was pending. That is the first pending
channel after the channel on the port, with the code it held in that cycle.
A newer code of a channel whose code is on the port or in the second
register stays pending in the table and is offered after it. At most two
codes have left the table and are not yet transferred. The table never
overflows and the engine never waits for it. A stalled DAC port therefore
only skips slots, by rule 2 of the skip list, and never counts as a missing
sample.

Engine
======

Output Code
-----------

The output code of a channel follows its mode, as below. An operation that
leaves a channel with an output code different from its last code written
writes the new code to the code table. After a reset the last code of
every channel is unknown, so its first output code is always written.

=================================  =====================================
Mode                               Output code
=================================  =====================================
OFF                                none, the last code stays, except in
                                   the operation where a move arrives
                                   in OFF, which writes the bias
QUEUED, MOVE, SWEEP, HOLD,         bias
MANUAL, FAULT
LOCKING, LOCKED                    bias + A in the plus phase,
                                   bias - A in the minus phase
=================================  =====================================

Dither and Demodulation
-----------------------

An update is N dither periods, each a plus phase and a minus phase. A phase
is B blanked samples followed by K kept samples. Only good samples are
counted. A missing sample (timeout or error flag) is not counted, so both
halves of an update always hold exactly K x N kept samples. The amplitude A,
B, K, N and ``ERR_SHIFT`` are latched from the channel's profile at the
start of each update.

A good sample s in LOCKING or LOCKED is taken as follows, with i the count
of good samples already in the phase.

#. If i >= B, s is added to the power accumulator, and added to the error
   accumulator in the plus phase or subtracted in the minus phase.
#. If i = B + K - 1 the phase ends. A plus phase is followed by the minus
   phase of the same period. A minus phase is followed by the plus phase of
   the next period, or ends the update after period N - 1.
#. Otherwise i is incremented.

The consecutive-missing-sample run is cleared by a good sample in any
sampling mode. A missing sample in a sampling mode increments the total and
the run of missing samples, and when the run exceeds ``MISS_LIMIT`` the
channel enters FAULT with reason ADC.

The accumulators are 27 bits, the error accumulator signed, which holds
2 x 32 x 32 samples of 16 bits.

Update Start
------------

An update starts when a channel enters LOCKING, leaves HOLD into LOCKING,
or ends an update and stays in LOCKING or LOCKED. At the start A, B, K,
N and ``ERR_SHIFT`` are latched, the phase counts and accumulators are cleared and the
plus phase begins. The window is then formed from the channel's ``MIN``
and ``MAX`` and the latched A:

- lo = ``MIN`` + A and hi = ``MAX`` - A, computed without wrap.

If lo > hi the window is empty and the channel enters FAULT with reason
RAIL. Otherwise the bias is limited to [lo, hi].

Servo
-----

At the end of an update the servo runs in the arithmetic below. Every
right shift is arithmetic and rounds toward minus infinity. sat(x, n) limits
x to the signed n-bit range, and clamp(x, a, b) limits x to [a, b]. The
window lo and hi are formed as at the update start, from the ``MIN`` and
``MAX`` of that time. If the window is then empty the channel enters FAULT
with reason RAIL and the results below are not stored.

::

   d      = acc_err >>> ERR_SHIFT                  27 bits signed
   d      = -d when POLARITY is 1                   28 bits signed
   e      = sat(d - SETPOINT, 16)
   power  = acc_pwr >> (K_LOG2 + N_LOG2 + 1)        16 bits
   pi     = (KI x e) >>> KI_SHIFT                   32 bits signed
   I1     = sat(I + pi, 34)
   I'     = clamp(I1, lo x 2^16, hi x 2^16)
   pp     = (KP x e) >>> KP_SHIFT                   32 bits signed
   t      = sat(I' + pp, 34)
   target = clamp(t >>> 16, lo, hi)
   u      = sat(I1 + pp, 34)
   rail   = (u >>> 16) < lo or (u >>> 16) > hi
   step   = clamp(target - bias, -SLEW, SLEW)
   bias'  = bias + step

The integrator I is signed 34 bits with 16 fraction bits (Q18.16), in
heater-code units, so it holds every 16-bit code with room for the
saturation check. The rail test takes the sum before the anti-windup
clamp (u), so it is set while the servo asks for a code outside the window
and not for a resonance just inside its edge. The last error, mean power,
integrator, target and bias are stored, then the mode checks below run. ``|e|`` is the absolute value of e
as a 17-bit number.

Mode Checks at an Update End
----------------------------

The checks below run in order in LOCKING and LOCKED, with the profile
selected at the update end.

#. The loss run is incremented when power < (peak power >> ``LOSS_SHIFT``),
   else cleared. The rail run is incremented when rail, else cleared.
#. A loss run at ``LOSS_COUNT`` starts a re-acquisition with cause loss.
#. Otherwise a rail run at ``RAIL_COUNT`` starts a re-acquisition with
   cause rail.
#. Otherwise, in LOCKING, the lock run is incremented when
   ``|e|`` <= ``LOCK_THRESH``, else cleared. A lock run at ``LOCK_COUNT``
   enters LOCKED, sets the LOCKED event, and clears the re-acquisition run,
   the cause, the lock run and the unlock run.
#. Otherwise, in LOCKED, the unlock run is incremented when
   ``|e|`` > ``UNLOCK_THRESH``, else cleared. An unlock run at ``UNLOCK_COUNT``
   enters LOCKING, a loss of lock, and clears the lock and unlock runs.
#. A channel still in LOCKING or LOCKED starts its next update.

A re-acquisition sets the REACQUIRE event, increments the re-acquisition
total and run, sets the cause and clears the loss, rail, lock and unlock
runs. When the run then exceeds ``REACQ_LIMIT`` the channel enters FAULT
with reason SIGNAL for cause loss or RAIL for cause rail. Otherwise it
enters QUEUED. A re-acquisition from LOCKED is a loss of lock.

Loss of Lock
------------

Every exit from LOCKED in the operation of a sample or missing-sample event
is a loss of lock, whatever mode follows. These exits are listed below.

- The unlock rule, into LOCKING.
- A re-acquisition, into QUEUED or FAULT.
- FAULT with reason RAIL, for a window found empty by the servo at the
  update end or by the start of the next update.
- FAULT with reason ADC, for a missing-sample run above ``MISS_LIMIT``.

A loss of lock sets the UNLOCKED event and increments the lock losses by
one, in the operation of the exit and beside that exit's own events
(REACQUIRE, FAULT). An exit asked for by a command (DISABLE, HOLD, MANUAL)
or by ``hold_i`` (HOLD entered at a tick) is not a loss of lock and does
neither. No other operation sets UNLOCKED or counts a lock loss.

Sweep
-----

A sweep starts when the move to ``SWEEP_START`` arrives, at the code the move
arrived at. The peak power, both accumulators, the phase count and the
period are cleared, the plus phase is set, the peak code is set to that
code, and A, B, K and N latched. At each step the bias is held for B + K
good samples, of which the last K are added to the power accumulator. The
step ends with its last good sample, and the operation of that sample
decides the whole step end as follows, where p is the step power and P the
peak power held before the step.

#. p is the power accumulator >> ``K_LOG2``, and the accumulator is
   cleared.
#. If p > P, p becomes the peak power and the bias the peak code. The peak
   code is therefore the bias of the first step that reached the highest
   power, and a later step of equal power does not move it.
#. The sweep ends at the first resonance when P >= ``MIN_PEAK`` and
   p < (P >> 1), both with ``MIN_PEAK`` of the channel's profile in that
   operation. Half the peak is P shifted right by one bit, rounded down,
   and the comparison is strict, so with P = 3,000 the sweep ends at the
   first step whose power is 1,499 or less. The bias of that step is not
   stepped further.
#. Otherwise the bias moves up by ``SWEEP_STEP``, unless that passes
   ``SWEEP_STOP`` or 0xFFFF, which ends the sweep at the range end.

A sweep that ends at the first resonance has a peak power of at least
``MIN_PEAK`` and a peak code below the bias, so the move back to the peak
spans about one resonance width and not the rest of the sweep range. At
the end of a sweep, by either rule, a peak power of at least ``MIN_PEAK``
starts a move to the peak code in the same operation, which ends in
LOCKING. Otherwise the sweep has failed. A
failed sweep sets the REACQUIRE event, increments the re-acquisition total
and run and releases the token. When the run exceeds ``REACQ_LIMIT`` the
channel enters FAULT with reason SIGNAL for cause loss, RAIL for cause rail
and NO_PEAK otherwise. Otherwise it enters QUEUED for a new attempt.

Move
----

A move has a destination and the mode it ends in (the asker). Starting a
move whose destination equals the bias arrives at once, in the same
operation. Otherwise the channel enters MOVE, and each tick moves the bias
toward the destination by ``MOVE_STEP``, never past it. The tick that reaches
the destination enters the asker mode, as below.

=========  ===============================================================
Asker      On arrival
=========  ===============================================================
SWEEP      the sweep starts
LOCKING    the integrator is preset to bias x 2^16 after the update start
           limits the bias, the lock and unlock runs are cleared, the
           token is released and the update starts
MANUAL     MANUAL
OFF        OFF
=========  ===============================================================

Commands
--------

A command changes the mode at once, in its own engine operation, and writes
any code that follows to the code table at once. The effect of each command
is given below. Commands other than DISABLE, HOLD and RELEASE have no effect
in HOLD.

==========  ==========================================================================
Command     Effect
==========  ==========================================================================
ENABLE      from OFF, MANUAL, or MOVE to OFF or MANUAL: QUEUED, with the re-acquisition
            run, cause and fault reason cleared; otherwise none
DISABLE     from any mode but OFF: the HOLD command is cleared, the token released,
            and a move to the park code starts with asker OFF; from OFF none
HOLD        the HOLD command is set, and a holdable channel enters HOLD
RELEASE     the HOLD command is cleared, and a channel in HOLD whose ``hold_i`` taken
            is low leaves HOLD
MANUAL      the token is released and a move to the manual target starts with asker
            MANUAL
RESTART     from FAULT: QUEUED, with the re-acquisition run, cause and fault reason
            cleared; otherwise none
==========  ==========================================================================

Hold
----

A channel is holdable in QUEUED, SWEEP, LOCKING, LOCKED and MOVE with an
asker other than OFF. It is held while its HOLD command is set or the
``hold_i`` it has taken is high, and it takes a change of ``hold_i`` only at
a tick. A tick whose ``hold_i`` differs from the value taken stores it, and
does nothing else. Then a holdable channel that is held enters HOLD, and a
channel in HOLD that is no longer held leaves it. ``hold_i`` therefore
reaches each channel at its next slot while ``RUN`` is 1, within one frame.
The hold rule is also applied at the end of every other operation, so a
channel that becomes holdable while it is held (by ENABLE or RESTART, or a
MANUAL move, with ``hold_i`` taken high) enters HOLD in that operation.
Entering HOLD removes the dither at once (output code bias) and sets the
resume mode below. The token is released if held.

==================================  ====================================================
Mode when held                      Resumes in
==================================  ====================================================
QUEUED, SWEEP, MOVE to SWEEP or     QUEUED, so a sweep restarts from its start
LOCKING
MOVE to MANUAL                      MOVE to MANUAL, toward the same destination
LOCKING, LOCKED                     LOCKING with a new update, integrator kept
==================================  ====================================================

The other modes take the ``hold_i`` value and do nothing else. A channel in
HOLD keeps every counter and the bias. A laser switched off while
``hold_i`` is high therefore costs no lock.

Other Transitions
-----------------

Every transition not named above is listed here.

- FAULT entered for any reason releases the token and sets the FAULT event.
- A tick with a grant to a QUEUED channel starts a move to ``SWEEP_START``
  with asker SWEEP.
- A tick to a channel in MOVE (with ``hold_i`` unchanged) steps the move. A
  tick in any other mode has no effect beyond the hold rule.
- A sample or missing-sample event that finds its channel in a mode that
  does not sample has no effect.
- ``locked_o[c]`` is high exactly while channel c is in LOCKED.

Operation Order
===============

Operations of one channel take effect in the order in which they enter the
engine, and each sees the context left by the one before. The cases where
a host operation meets other activity on one channel are listed below.

=========================================================  =======================================================
Meeting                                                    Outcome
=========================================================  =======================================================
window access and a sample event of the same channel       the event goes first if it is in the event FIFO when the
                                                           access would enter, else the access goes first
command while a request of the channel is outstanding      the command is applied, and the request is discarded
configuration write during an update                       A, B, K, N and ``ERR_SHIFT`` apply from the next update
                                                           start, every other field at the next update end or use
profile write during an update                             as for a configuration write, for every channel using it
park code or manual target written during a move           the move keeps its destination, the new value applies
                                                           at its next use
two window accesses                                        APB serializes them
write and engine update of an event bit in one cycle       the bit stays set
clearing write of a counter and a count in one cycle       the count is lost
``RUN`` cleared with requests outstanding                  they end normally, and their events are applied
=========================================================  =======================================================

A read of the window returns the context as left by every operation that
entered the engine before it. An operation that enters the engine in cycle
a uses the profile registers as they are in cycle a+1.

Cycle Timing
============

The cycle rules below fix when each operation happens, so that the skip
counts, the order of operations and every output can be predicted. Cycle x
is the clock cycle at whose closing rising edge an input is sampled or a
register loads. An APB access phase starts in the cycle in which ``psel_i``
and ``penable_i`` are first both high.

#. ``hold_i`` passes a two-stage synchronizer. The value that the scheduler
   uses in cycle x is ``hold_i`` as sampled at the end of cycle x-2.
#. A write that sets ``RUN`` with its access phase in cycle p starts slot 0
   in cycle p+2. Slot k of a frame then starts ``SLOT_CYCLES`` x k cycles
   after slot 0, and the next frame follows at once. A write that clears
   ``RUN`` in cycle p lets no slot start after cycle p. It also ends the
   slot in progress. Its channel is not tried after cycle p, and the slot
   counts a skip only when cycle p is its last cycle.
#. A request or tick is issued in the first cycle s of the slot in which
   the channel can be served, by the state of cycle s. A request is then
   offered from cycle s+1 until it is transferred. A tick is placed in the
   event FIFO at the end of cycle s.
#. A response sampled in cycle t is placed in the event FIFO at the end of
   cycle t+1. A request transferred in cycle t with no response by then ends
   in cycle t+T, and its missing-sample event is placed in the FIFO at the
   end of that cycle.
#. Events placed in one cycle are ordered response, timeout, tick.
#. The head of the event FIFO enters the engine in the first cycle in which
   no operation of its channel is in the engine and the contexts are
   initialized. A window operation whose
   access phase starts in cycle p can enter in cycle p+1 at the earliest,
   and enters in the first cycle from then in which the FIFO is empty, no
   operation of its channel is in the engine, and the contexts are
   initialized. Nothing enters in a cycle where the FIFO head waits.
#. An operation that enters the engine in cycle a writes back in cycle a+8,
   and its channel is in the engine from cycle a to a+8.
#. A channel is busy, in the sense of ``SKIP_BUSY``, from the cycle in which
   its request or tick is issued until the write-back of the operation that ends it,
   and for a discarded request until it ends. A window operation makes its
   channel busy from its entering cycle to its write-back.
#. A code written at write-back w is pending from cycle w+1. In every
   cycle x in which the second output register is empty and a code is
   pending, the table gives up the first pending channel after the one last
   taken, in channel order and wrapping from the last channel to channel 0,
   by the pending bits and codes of cycle x. Its pending bit is clear from
   cycle x+1 unless the channel is written at write-back x. The code is
   offered from cycle x+1 if the port is empty in cycle x or transfers in
   cycle x. Otherwise it waits in the second register, the table gives up
   no further code meanwhile, and the code is offered from the cycle after
   the transfer of the code on the port. A code pending in
   cycle w+1 with an idle port is therefore offered from cycle w+2, and a
   transfer in cycle t is followed by the next code from cycle t+1 when a
   code is pending in cycle t or waits in the second register. After reset
   both registers are empty and the search starts at channel 0.
#. An event of one of the seven counters, or a skip for its ``STATUS`` bit,
   is counted in cycle x+1, and a read returns it from cycle x+2 on. Cycle
   x is the last cycle of the slot for a skip, cycle t+1 for a dropped
   response sampled in cycle t, and the cycle in which the request ends
   (t+1 for a response sampled in cycle t, t+T for a timeout) for the other
   counters. ``DISCARDED`` counts at most one request a cycle, in the order
   in which the requests end, so a discarded request that ends together
   with or behind others not yet counted is counted one cycle later for
   each of them.

The output latencies are listed below, counted from the write-back cycle w.

=========================================  ============================
Output                                     Latency
=========================================  ============================
``locked_o``, event bits, ``IRQ_PENDING``  from cycle w+1
``irq_o``                                  from cycle w+2
``pready_o`` of a window access            high in cycle w+1
=========================================  ============================

Reset
=====

``rst_ni`` is asserted asynchronously and released through a two-stage
reset synchronizer, so the block leaves reset at the second rising edge of
``clk_i`` after ``rst_ni`` rises. While in reset every output is low
(``pready_o`` included, so no APB access completes), and no ADC response
is taken. A reset of the block in mid-traffic ends every outstanding
request without an event and forgets every pending code. The DAC keeps the
codes it has, and the block writes the first output code of every channel
after the reset, whatever its value.

After reset every register holds its reset value, ``CTRL.RUN`` is 0, and the
engine writes the reset context to every channel in its first
``NumChannels`` cycles. A global register access in the first cycle after
reset is answered at once. A window access then waits until the contexts
are written. A response to a request made before the reset matches nothing
and is counted in ``RSP_DROPPED``.

Targets
=======

The block targets are given below. The closed-loop targets hold for the
testbench's ring model with the reset profile: a Lorentzian drop-port
response of FWHM 512 heater codes and a peak of 3,000 ADC codes, ADC noise of
2 codes r.m.s., a heater thermal time constant of a quarter frame, and 5 %
thermal crosstalk to each neighbour.

=================  ==============================================================================
Item               Target
=================  ==============================================================================
Clock              450 MHz at the ASAP7 slow corner, whole block laid out
Engine throughput  one operation a cycle, every slot served at ``SLOT_CYCLES`` 16 with all
                   channels active and no DAC backpressure
APB                global registers without wait states, channel window within 24 cycles under
                   full sample load (at most one ADC response in any ``SLOT_CYCLES`` cycles)
Acquisition        all 32 channels LOCKED, each within 32 updates of the end of its own sweep
Accuracy           while LOCKED, mean detuning within FWHM/32 and every update within FWHM/8
Tracking           a resonance drift of FWHM/64 per update causes no unlock
Step               a step of FWHM/4 returns within FWHM/32 in 40 updates, neighbours stay LOCKED
Hold               no bias change while held, and lock regained without a sweep after a hold in
                   which the resonance moved less than FWHM/8
Range              lock and the accuracy target with the resonance 128 codes from each end of
                   the code range, and at 32,768
Neighbours         a channel disabled and re-enabled between two locked neighbours leaves both
                   LOCKED
Jump               a LOCKED channel whose resonance jumps by more than FWHM/2 from its bias
                   leaves LOCKED with the UNLOCKED event and locks again. A jump of more than
                   7/8 FWHM leaves by a re-acquisition within ``LOSS_COUNT`` + 1 updates of
                   the jump and is LOCKED within 32 updates of the end of its new sweep. A
                   smaller jump can be pulled back by the servo before the loss run is full,
                   and then leaves by the unlock rule within 10 updates of the jump and is
                   LOCKED again within 16 updates of leaving, without a sweep
=================  ==============================================================================
