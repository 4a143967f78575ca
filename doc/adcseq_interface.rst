===========================================================
Marengo-PSN Monitor-Converter Sequencer Specification
===========================================================

.. sectnum::

Design
======

The monitor-converter sequencer ``mpsn_adcseq`` drives the optical engine's
shared monitor converters (SAR ADC macros) and their analog input
multiplexers, and serves the two blocks that need their samples. The
wavelength-lock controller asks for one conversion of a ring's monitor
photodiode per request on a tagged request and response port. The laser-array
safety monitor takes a stream of power and bias-current samples of every
laser, which the sequencer produces by a paced, repeating scan. For each
conversion the sequencer routes the logical input to a converter and a
multiplexer input, waits for the multiplexer to settle, starts and times the
conversion, averages, applies the input's offset and gain calibration and
returns the result on its client's port. The block needs none of the other
blocks' units, and its client ports connect directly to the wavelength-lock
controller's ADC port and to the safety monitor's sample port.

Every request ends exactly once. A converter that stops, a converter that
ends a conversion that was not asked for, a corrupted table entry and a stop
of the sequencer each end the affected requests with an error result, and
never with a wrong sample.

The block has one clock domain, ``clk_i`` at 450 MHz. The converter macros'
digital interfaces are synchronous to ``clk_i``, and each macro's own wrapper
retimes them.

Ports and Parameters
====================

Parameters
----------

The build parameters are listed below.

=================  =======  ==================================================
Parameter          Default  Function
=================  =======  ==================================================
``NumConv``        4        converters, 1 to 8
``MuxW``           5        multiplexer select width, 1 to 6
``NumChannels``    32       lock channels, 1 to 64
``NumLasers``      16       lasers, 1 to 64
``AdcW``           12       sample width in bits, 10 to 16, unsigned
``LockDepth``      16       lock queue entries per converter, 2 to 64
=================  =======  ==================================================

Ports
-----

The ports of ``mpsn_adcseq`` are listed below. Every input is sampled on the
rising edge of ``clk_i``, and every output except ``lock_req_ready_o`` is
driven by a flop. Converter ports are packed arrays with converter k in
element k.

======================  ===  ==============  =================================================
Port                    Dir  Width           Function
======================  ===  ==============  =================================================
``clk_i``               in   1               clock, 450 MHz
``rst_ni``              in   1               reset, active low, asynchronous assertion
``paddr_i``             in   12              APB4 address
``psel_i``              in   1               APB4 select
``penable_i``           in   1               APB4 enable
``pwrite_i``            in   1               APB4 write
``pwdata_i``            in   32              APB4 write data
``pstrb_i``             in   4               APB4 write strobes
``pprot_i``             in   3               APB4 protection, ignored
``prdata_o``            out  32              APB4 read data
``pready_o``            out  1               APB4 ready
``pslverr_o``           out  1               APB4 error
``lock_req_valid_i``    in   1               lock request valid
``lock_req_ready_o``    out  1               lock request ready
``lock_req_chan_i``     in   6               channel to convert
``lock_req_tag_i``      in   8               request tag
``lock_rsp_valid_o``    out  1               lock response valid, no ready
``lock_rsp_tag_o``      out  8               tag of the answered request
``lock_rsp_data_o``     out  ``AdcW``        calibrated sample, zero with the error flag
``lock_rsp_error_o``    out  1               the request failed, sample invalid
``safe_valid_o``        out  1               safety sample valid, no ready
``safe_laser_o``        out  6               laser of the sample
``safe_kind_o``         out  1               0 POWER, 1 CURRENT
``safe_data_o``         out  ``AdcW``        calibrated sample, zero with the error flag
``safe_error_o``        out  1               the conversion failed, sample invalid
``conv_sel_o``          out  NumConv x MuxW  multiplexer select of each converter
``conv_start_o``        out  NumConv         start of a conversion, one-cycle pulse
``conv_abort_o``        out  NumConv         abort of a conversion, one-cycle pulse
``conv_eoc_i``          in   NumConv         end of conversion, one-cycle pulse
``conv_data_i``         in   NumConv x AdcW  converter result, valid with ``conv_eoc_i``
``irq_o``               out  1               level interrupt
======================  ===  ==============  =================================================

The lock ports follow the wavelength-lock controller's ADC port. A request
transfers in a cycle where valid and ready are both high, and once valid is
raised the request is held until it transfers. Each transferred request gets
exactly one response, responses may come in any order, and the tag is
returned unchanged. The sequencer does not look into the tag. The safety
stream carries at most one sample a cycle, and ``lock_rsp_valid_o`` and
``safe_valid_o`` are never high in the same cycle.

A converter ends each conversion with one ``conv_eoc_i`` pulse, with its
result on ``conv_data_i`` in the same cycle. A converter that gets an abort
pulse stops its conversion and gives no end for it, but the sequencer does not
rely on this.

Resets
------

``rst_ni`` is asserted asynchronously and released through a reset
synchronizer of three flops, so the block leaves reset on the third rising
edge of ``clk_i`` after ``rst_ni`` rises. During reset ``lock_req_ready_o``,
``pready_o``, every valid, start and abort output and ``irq_o`` are low, every
select is zero, and ends of conversion are ignored.

A reset drops every job without a response or sample. The wavelength-lock
controller times its outstanding requests out, and the safety monitor sees a
gap in its sample stream.

After reset the block initializes the calibration table, one entry a cycle,
for 256 cycles, with ``STATUS.INIT`` high (section Calibration Window). Each
converter starts quiet and gives its first start no earlier than
``CONV_MAX`` cycles after the first cycle out of reset (section Quiet
Periods).

Sources, Routes and Calibration
===============================

Sources
-------

A source is a logical input of the sequencer. Each source has an 8-bit
source index, which selects its route entry and its calibration entry. The
source indices are given in the table below.

=============================  ==================  ===========================
Source                         Index               Present when
=============================  ==================  ===========================
lock channel c                 c                   c < ``NumChannels``
POWER of laser L               64 + L              L < ``NumLasers``
CURRENT of laser L             128 + L             L < ``NumLasers``
spare                          192 to 255          calibration entry only
=============================  ==================  ===========================

Route Entries
-------------

A route entry holds the fields below, and an even parity bit over them, so
that the entry with its parity bit has an even number of ones. Every present
source has a route entry in flops. Reset clears every entry (disabled,
converter 0, input 0, averaging 1, parity 0).

=========  =====  ==========================================================
Field      Width  Meaning
=========  =====  ==========================================================
ENABLE     1      the source can be converted
CONV       3      converter
MUX        6      multiplexer input, bits at and above ``MuxW`` are zero
AVG        2      averaging count 2 to the power AVG (1, 2, 4 or 8)
=========  =====  ==========================================================

A route is usable when its parity is good, ENABLE is 1 and CONV is below
``NumConv``.

Calibration Entries
-------------------

The calibration table holds 256 entries, one for each source index, with a
signed 16-bit offset in converter codes, an unsigned 16-bit gain in Q2.14 and
an even parity bit over both. After reset every entry holds offset 0 and gain
0x4000 (1.0) with good parity. Only conversion results read the table.

The calibrated sample of a mean m is computed bit for bit as below, with
every intermediate value exact.

#. d = m - offset, a signed 18-bit value (-32,767 to 98,303).
#. p = d x gain, a signed 34-bit product.
#. r = floor((p + 8,192) / 16,384), which rounds half up.
#. The sample is r clamped to 0 ... 2^``AdcW`` - 1.

A result whose r lies outside that range is clamped and counted in
``CLAMPS``. A clamped sample is a good sample.

Register Map
============

Access
------

The slave takes 32-bit word accesses. Every register and the route and scan
list windows answer without wait states, with ``pready_o`` high in the first
access-phase cycle while the block is out of reset. An access whose setup
phase falls in reset, so that its first access-phase cycle is the first
cycle after reset, gets one wait state. A calibration window read waits for the table's read
port, which the result pipeline keeps first, and ends within ``NumConv`` + 2
wait states. A calibration window write answers without wait states. Read
data is captured at the rising edge that ends the setup phase, so a read
returns the values that the registers held in the setup-phase cycle, and
the refusal rules below that depend on the block's state use the values of
that cycle too. A write takes effect at the edge that ends its access
phase, so a following access sees it.

An access ends with ``pslverr_o`` high, and has no effect, in each case
below. A read that ends with an error returns zero.

#. The address is unmapped or not word-aligned, names a converter at or
   above ``NumConv``, or names a route entry of a source that is not present.
#. A write names a register with no writable field (RO below).
#. A write has a strobe other than 0xF.
#. A write to a configuration register, the route window, the calibration
   window or the scan list window while ``CTRL.RUN`` is 1 or ``STATUS.IDLE``
   is 0. The configuration registers are ``SETTLE``, ``FAIL_LIMIT``,
   ``LOCK_SHARE``, ``CONV_MIN`` and ``CONV_MAX``.
#. A write to ``SCAN_LENGTH`` or ``SCAN_PERIOD`` while ``SCAN_CTRL.RUN`` is 1,
   unless ``CTRL.RUN`` is 0 and ``STATUS.IDLE`` is 1.
#. A write of ``SCAN_LENGTH`` above 128.
#. A calibration window access, or a write of 1 to ``CTRL.RUN``, while
   ``STATUS.INIT`` is 1.

``CTRL``, ``SCAN_CTRL``, ``COMMAND``, ``PARITY_FLIP``, ``EVENTS``,
``IRQ_ENABLE`` and the counters are always writable. Unused bits read as
zero and writes to them are ignored.

Global Registers
----------------

The global registers are listed below. Bits of converters at or above
``NumConv`` read as zero and are ignored on writes.

=======  ===================  ====  ===========  ===============================================================
Offset   Name                 Type  Reset        Fields
=======  ===================  ====  ===========  ===============================================================
0x000    ``ID``               RO    0x4153_0103  [31:16] block 0x4153, [15:8] major release, [7:0] minor release
0x004    ``BUILD``            RO    build        [3:0] ``NumConv``, [6:4] ``MuxW``, [14:8] ``NumChannels``,
                                                 [22:16] ``NumLasers``, [28:24] ``AdcW``
0x008    ``BUILD_DEPTH``      RO    build        [6:0] ``LockDepth``
0x010    ``CTRL``             RW    0            [0] RUN
0x014    ``STATUS``           RO    0x3          [0] IDLE, [1] INIT, [2] SCAN_ACTIVE, [15:8] BUSY per converter,
                                                 [23:16] FAILED per converter
0x018    ``COMMAND``          WO    0            [7:0] CONV_RESTART per converter, reads zero
0x01C    ``PARITY_FLIP``      RW    0            [0] ROUTE, [1] CAL
0x020    ``SCAN_CTRL``        RW    0            [0] RUN
0x024    ``SCAN_LENGTH``      RW    0            [7:0] entries of the scan list in a pass, 0 to 128
0x028    ``SCAN_PERIOD``      RW    45,000       [23:0] cycles from one pass start to the next, 0 acts as 1
0x030    ``SETTLE``           RW    16           [15:0] settling cycles after a select change
0x034    ``FAIL_LIMIT``       RW    4            [7:0] consecutive failed conversions to FAILED, 0 acts as 1
0x038    ``LOCK_SHARE``       RW    1            [7:0] lock jobs between safety jobs (section Job Choice)
0x040    ``EVENTS``           W1C   0            [7:0] TIMEOUT per converter, [15:8] FAILED per converter,
                                                 [16] SPURIOUS, [17] OVERRUN, [18] PARITY, [19] LOCK_ERROR,
                                                 [20] SCAN_ERROR
0x044    ``IRQ_ENABLE``       RW    0            [20:0] enables of ``EVENTS``
0x048    ``IRQ_PENDING``      RO    0            [20:0] ``EVENTS`` and ``IRQ_ENABLE``
0x060    ``TIMEOUTS``         RW    0            [15:0] conversions aborted at ``CONV_MAX``
0x064    ``SPURIOUS_ENDS``    RW    0            [15:0] spurious ends of conversion
0x068    ``OVERRUNS``         RW    0            [15:0] late passes
0x06C    ``PARITY_ERRORS``    RW    0            [15:0] route and calibration parity failures
0x070    ``LOCK_ERRORS``      RW    0            [15:0] lock responses with the error flag
0x074    ``SCAN_ERRORS``      RW    0            [15:0] safety samples with the error flag
0x078    ``CLAMPS``           RW    0            [15:0] clamped samples
0x080    ``CONV_MIN`` (k)     RW    20           [15:0] start of converter k's window, at 0x080 + 8k, below 20 acts as 20
0x084    ``CONV_MAX`` (k)     RW    4,000        [15:0] end of converter k's window, at 0x084 + 8k
=======  ===================  ====  ===========  ===============================================================

``STATUS.IDLE`` is 1 when no job is held anywhere in the block: none in the
intake's request register, a lock queue, the error queues, a safety slot, a
converter controller, a result register, the result pipeline or its output
registers. BUSY of converter k is 1 while its controller holds a job or a
full result register. ``SCAN_ACTIVE`` is 1 while a pass is in progress.
``STATUS`` reads 0x3 from reset until ``INIT`` falls, and 0x1 after it
while nothing runs.

The window of converter k runs from w_min = max(``CONV_MIN``, 20) to
w_max = max(``CONV_MAX``, w_min) cycles after a start. The registers read
back the values written.

A write of 1 to bit k of ``COMMAND`` is CONV_RESTART of converter k (section
Failures). ``PARITY_FLIP.ROUTE`` and ``PARITY_FLIP.CAL`` make every later
write of the route or calibration window store its entry with the parity bit
inverted, so that firmware can prove the checks in the field.

A write to a counter clears it, whatever the data. Counters saturate at
0xFFFF.

Windows
-------

The three windows are listed below. An entry is one word.

===============  ====================  ==================================================
Window           Offsets               Entry
===============  ====================  ==================================================
scan list        0x200 + 4i, i < 128   [5:0] LASER, [8] KIND (0 POWER, 1 CURRENT)
route table      0x400 + 4s, s < 192   [0] ENABLE, [6:4] CONV, [13:8] MUX, [17:16] AVG,
                                       [31] PARITY_BAD, read only
calibration      0x800 + 4s, s < 256   [15:0] OFFSET, signed, [31:16] GAIN, Q2.14
===============  ====================  ==================================================

Route window offsets of sources that are not present are unmapped.
``PARITY_BAD`` reads 1 when the stored entry fails its parity check. MUX bits
at and above ``MuxW`` are ignored on writes and read as zero. Every scan list
entry is accessible whatever ``SCAN_LENGTH`` is, and lasers at or above
``NumLasers`` can be written. A calibration read returns the stored offset
and gain, and a failed parity shows only in results.

Calibration Window
------------------

The calibration table sits on a one-read, one-write RAM. Its write port takes
host writes, which are possible only while the block is idle, and the reset
initialization. Its read port takes the result pipeline's reads first. A host
read takes the read port in the first cycle in which the pipeline does not
read, and its data returns one cycle later. Because only conversion results
read the table, and a converter ends at most one conversion in any 20
cycles, a host read ends within ``NumConv`` + 2 wait states.

Jobs
====

A job is one request for a sample: its source, its route, and its client
(LOCK with its tag, or SAFETY with laser and kind). Every job ends in exactly
one result, which leaves on its client's port. A lock job's result is a
response with its tag. A safety job's result is a sample with its laser and
kind.

Lock Intake
-----------

A transferred request is placed in the intake's request register, and is
decided in the next cycle by the checks below, in this order. The first check
that fails refuses the request, which leaves as an error response through the
intake's error queue (four entries).

#. ``CTRL.RUN`` is 1 in the decision cycle.
#. The channel is below ``NumChannels``.
#. The channel's route has good parity (a failure counts ``PARITY``).
#. The route is enabled.
#. The route's converter is below ``NumConv``.

A request that passes every check is a lock job of its route's converter. A
channel has at most one queued lock job. The queue of each converter holds
channel numbers in arrival order, and each channel's tag, multiplexer input
and averaging count sit in registers of its own.

#. If the channel has no queued job, the job is appended to its converter's
   queue.
#. If the channel's job is still queued and its converter does not take it in
   the decision cycle, the new request takes over that job's place and tag,
   and the request it replaces ends at once with an error response carrying
   the replaced tag. The wavelength-lock controller drops that response as
   unmatched, because it timed the replaced request out before asking again.
#. If the converter takes the channel's queued job in the decision cycle, the
   taken job keeps the old tag, and the new request is appended as in item 1.

A channel can therefore have one job converting and one queued, and a queue
never holds more entries than the channels routed to its converter.
``lock_req_ready_o`` is high in every cycle out of reset except while the
request register holds a request that cannot move on: one that needs a place
in a full lock queue, or one that is refused or replaces a job while the
error queue is full. A queue takes no new entry in a cycle in which it is
full, even when its converter takes its head in that cycle. With
``LockDepth`` at least the number of channels routed to a converter, a
request therefore waits for its queue only when it meets its converter
taking the same channel's job from a full queue, and then for one cycle.

Scan
----

The scan list holds up to 128 entries (laser, kind), of which the first
``SCAN_LENGTH`` make up a pass. The scan runs while ``CTRL.RUN`` and
``SCAN_CTRL.RUN`` are both 1. A pass starts when the scan starts to run, and
each later pass starts ``SCAN_PERIOD`` cycles after the start of the one
before. A pass that has not ended when its period runs out sets OVERRUN
(event and counter, once for the pass), and the next pass then starts in the
cycle after the late one ends. Passes never overlap.

Each entry of a pass goes to one of the following, by its laser and the
route of its source (POWER 64 + L or CURRENT 128 + L).

#. The scan error queue (four entries), as an error sample, when the laser
   is at or above ``NumLasers`` or the route is not usable. A route with bad
   parity counts ``PARITY`` each time its entry is dispatched.
#. The safety slot of its route's converter otherwise, as a safety job.

Each converter has one safety slot and takes its own entries of a pass in
list order. No converter's entries wait on another converter's slot, and the
error entries go in list order, waiting only on the error queue. An entry is
dispatched when it enters its slot or the error queue. A pass ends when
every entry of the pass has been dispatched and every slot has been emptied
by its converter. With ``SCAN_LENGTH`` 0 a pass ends at once.

The scan classifies the list entries in the background, one entry a cycle,
because the route of an entry cannot change while the block runs. A pass
therefore starts no earlier than 130 cycles after the last write to the
route table or the scan list.

When ``CTRL.RUN`` or ``SCAN_CTRL.RUN`` is cleared, the pass in progress
stops at once: entries not yet dispatched are neither converted nor
answered, and jobs already in a slot finish. When the scan runs again, a new
pass starts from the first entry.

Stopping
--------

Clearing ``CTRL.RUN`` refuses every lock request decided from then on with an
error response, and stops the scan at once. Every job already accepted
finishes. ``STATUS.IDLE`` rises once the last of them has left its output
register.

Converter Controller
====================

Each converter has a controller that takes jobs from its safety slot and its
lock queue, drives the converter's select, start and abort, times each
conversion against its window, averages, and places each ended job in its
result register. A result register holds one result until the result
pipeline takes it, so no result is ever overwritten.

Job Choice
----------

A controller that has ended its previous job and is not quiet picks its next
job. A waiting safety job goes first, unless lock jobs wait and fewer than
``LOCK_SHARE`` lock jobs have been picked since the last safety job. With
``LOCK_SHARE`` 0 a waiting safety job always goes first. The count of lock
jobs picked since the last safety job is zero after reset.

Settling and Conversion
-----------------------

When the job's multiplexer input differs from the current select,
``conv_sel_o`` changes to it, and the first start comes ``SETTLE`` cycles
after the select changed. When it is the same, no settling is added. The
select is held through settling and through every conversion of the job,
and stays until a later job changes it. It is zero after reset.

A job makes as many conversions as its averaging count, back to back, each
starting within two cycles of the previous end. A conversion started in
cycle s (``conv_start_o`` high in s) ends well with a ``conv_eoc_i`` pulse in
cycle s + d, where w_min <= d <= w_max. The job's mean is
(sum + count / 2) >> AVG, the sum of its samples rounded to the nearest
integer, half up, and the job ends with it in its result register.

Failures
--------

A conversion fails in two ways, and either ends the job at once with an error
result, so an averaging job keeps none of its samples.

#. An end before the window (d < w_min) is an early end. It counts as
   SPURIOUS.
#. With no end by d = w_max, the controller pulses ``conv_abort_o`` in cycle
   s + w_max + 1. It counts as TIMEOUT of the converter (event and counter).
   The job's error result is placed in the result register in cycle
   s + w_max, as a result of an end in that cycle would be.

Each failure starts a quiet period. An end of conversion in a cycle in which
the controller has no conversion in progress counts as SPURIOUS, in quiet,
idle, settling and FAILED states alike, and in the cycle of an abort. The
cycle of an abort is not quiet, and outside a quiet period such an end
neither starts a quiet period nor counts as a failed conversion.

The controller counts consecutive failed conversions: timeouts, early ends
and quiet periods restarted by an end of conversion. A good conversion
clears the count. When the count reaches ``FAIL_LIMIT`` the converter enters
FAILED and sets its FAILED event. A FAILED controller makes no conversion,
and every job that reaches it, from its queue or slot or newly arriving,
ends at once with an error result, one a cycle while its result register is
free, safety jobs first.

CONV_RESTART of a FAILED converter clears its count and returns it to
service through a quiet period. CONV_RESTART of a converter that is not
FAILED has no effect.

Quiet Periods
-------------

After an abort, an early end or a reset, the converter is quiet. A quiet
period ends after w_max consecutive cycles with no end of conversion,
counted from the cycle after the abort, early end or spurious end, or from
the first cycle out of reset, and the next start can come in the cycle after
it ends. Each end of conversion during a quiet period counts as SPURIOUS,
counts as a failed conversion and restarts the period.

A late end of an aborted conversion that comes before the window of the
next conversion opens is therefore never taken as a result. The next start
comes no earlier than s + 2 w_max + 2, so such an end must come more than
2 w_max + w_min + 1 cycles after its own start s to be taken. Two cases
cannot be told apart from good conversions: a spurious end inside a
window, and an end of an earlier conversion that falls inside a later
conversion's window. Each is taken as the conversion's result.

Result Pipeline
===============

The pipeline takes one result a cycle, round robin over the ``NumConv``
result registers, the intake's error queue and the scan error queue, in that
order, starting after the last one picked. A conversion result reads its
calibration entry, whose parity is checked, and goes through the arithmetic
of section Calibration Entries in pipeline stages. A result whose
calibration entry fails parity leaves as an error result and counts
``PARITY``. Error results skip the arithmetic and carry data zero.

Lock results leave on the lock response port and safety results on the
safety stream, each from output registers, valid for one cycle. Every error
result on the lock port counts ``LOCK_ERROR`` and every error sample on the
safety stream counts ``SCAN_ERROR``.

Error Cases
===========

Every error case and its outcome are listed below. A parity failure is
counted once for each job that meets it.

==========================================================  ==================================================================
Case                                                        Outcome
==========================================================  ==================================================================
lock request decided while ``CTRL.RUN`` is 0                error response
lock channel at or above ``NumChannels``                    error response
lock route with bad parity                                  error response, PARITY
lock route disabled                                         error response
lock route converter at or above ``NumConv``                error response
lock request of a channel whose job is queued               replaced request ends with an error response
scan entry laser at or above ``NumLasers``                  error sample
scan entry route with bad parity                            error sample, PARITY
scan entry route disabled or converter not present          error sample
early end                                                   error result, SPURIOUS, quiet period, failure count
no end by w_max                                             abort, error result, TIMEOUT of the converter, quiet period,
                                                            failure count
end during a quiet period                                   SPURIOUS, quiet period restarted, failure count
end with no conversion in progress, outside quiet           SPURIOUS
failure count reaching ``FAIL_LIMIT``                       FAILED, FAILED event of the converter
job at a FAILED converter                                   error result at once
calibration entry with bad parity                           error result, PARITY
pass not ended when its period runs out                     OVERRUN, next pass after it ends
result clamped                                              good sample, ``CLAMPS``
refused APB access                                          ``pslverr_o``, no effect (section Access)
==========================================================  ==================================================================

Events, Counters and Interrupt
==============================

Each event sets its bit in ``EVENTS``, which stays set until a write of 1 to
it clears it. ``IRQ_PENDING`` is ``EVENTS`` masked by ``IRQ_ENABLE``, and
``irq_o`` is high, from a flop, while ``IRQ_PENDING`` is not zero. Events and
counters are updated within three cycles of their cause. Every cause is
counted, including several in one cycle, and a counter saturates at 0xFFFF.

Meeting Rules
=============

The outcome of requests that meet on one resource is listed below.

=========================================================  ===================================================================
Meeting                                                    Outcome
=========================================================  ===================================================================
request of a queued channel and the converter taking it    the converter takes the old job and tag, the request is appended
event set and W1C clear in one cycle                       the event stays set
counter cause and counter clear in one cycle               the counter is cleared and then counts the cause
pipeline and host read of the calibration table            the pipeline reads first
safety slot and lock queue at a controller                 section Job Choice
``CTRL.RUN`` cleared while a request waits for its queue   the request is decided again each cycle and refused with RUN 0
CONV_RESTART and a job ending at a FAILED converter        the job ends with an error, the converter then leaves FAILED
=========================================================  ===================================================================

Budgets and Targets
===================

J is the longest time of a job: ``SETTLE`` plus the averaging count times
(t + 2), where t is the converter's conversion time, which lies between
w_min and w_max. The targets below are met by the design, and the bounds are
derived from the rules above.

==================  ==============================================================================================
Item                Target
==================  ==============================================================================================
Clock               ``clk_i`` 450 MHz at the ASAP7 slow corner, whole block laid out at the default size
Result pipeline     one result a cycle sustained, an end of conversion on its client port within 10 cycles
                    when no other result waits, and within ``NumConv`` + 11 always, host calibration reads included
Converter use       a converter with a job waiting starts it within 3 cycles of the previous job's end of
                    conversion, plus ``SETTLE`` when the select changes
Exactly once        every transferred lock request gets exactly one response and every dispatched scan entry
                    exactly one sample, through converter stops, spurious ends, parity errors, RUN changes
                    and failures
Timeout             a conversion with no end is aborted in cycle s + w_max + 1, and its error result leaves
                    within ``NumConv`` + 11 cycles of the abort
Wrong samples       no end of conversion outside its window or in a quiet period is delivered as a good sample
Lock latency        with ``LOCK_SHARE`` at least 1, a lock request with q lock jobs ahead of it at its converter
                    is answered within (q + 2 + ceil((q + 1) / ``LOCK_SHARE``)) J + ``NumConv`` + 14 cycles of
                    its transfer
Scan                a pass whose busiest converter has m entries dispatches them within
                    (m (``LOCK_SHARE`` + 1) + 1) J cycles of its start, and at the default size and register
                    values, with every lock channel requesting continuously, no pass is late
Calibration         every sample equals the formula of section Calibration Entries
APB                 no wait states on global registers, at most ``NumConv`` + 2 on calibration reads
==================  ==============================================================================================

A result waits from the cycle in which its job ends until it leaves on its
port. A job ends in the cycle of its last end of conversion, of its early
end or of d = w_max for an abort, and a refused or replaced request in the
cycle in which the intake decides it.

The lock latency bound counts, in job times, the job in progress, the q
jobs ahead, the request's own job, and the safety jobs that can go between
them, one for every ``LOCK_SHARE`` lock jobs. ``NumConv`` + 14 covers the
intake's two cycles, the restart of each job and the result pipeline. The
scan bound counts for each of the m entries the entry itself and up to
``LOCK_SHARE`` lock jobs before it, and one job in progress when the pass
starts.
