==========================================================
Marengo-PSN Laser-Array Safety Monitor Specification
==========================================================

.. sectnum::

Design
======

The laser-array safety monitor ``mpsn_lsafe`` keeps every laser of an optical
engine's laser array inside its safe operating limits and turns a laser off
when it leaves them. It checks a stream of monitor-photodiode power and
bias-current samples against per-laser limits, watches a trip line per laser
from an analog over-power comparator and an external interlock, and drives
the enable line of each laser driver. A fault keeps its laser off until the
management core clears it, and no laser ever restarts on its own. The block
needs none of the instrument network's or the wavelength-lock controller's
units.

The block is fail-safe. A reset, a stopped core clock, a stopped reference
clock, a laser whose samples stop arriving and a corrupted limit each turn
lasers off. A trip line or the interlock turns a laser off through logic that
needs no clock edge.

The block has two clock domains, given in the table below.

==========  ===============  ===============  =================================================
Domain      Clock            Frequency        Contents
==========  ===============  ===============  =================================================
core        ``clk_i``        450 MHz          registers, checker, laser control, catcher views
reference   ``ref_clk_i``    25 to 112.5 MHz  watch of ``clk_i``, CLOCK latch, ``CLK_LIMIT`` copy
==========  ===============  ===============  =================================================

Ports and Parameters
====================

Parameters
----------

The build parameters are listed below.

================  =======  =====================================================
Parameter         Default  Function
================  =======  =====================================================
``NumLasers``     16       lasers, 1 to 64
``AdcW``          12       sample width in bits, 10 to 16, unsigned
``TickCycles``    450      ``clk_i`` cycles of the settle tick, 2 to 1023
================  =======  =====================================================

Laser fields on the ports are six bits wide whatever ``NumLasers`` is. With
the 450 MHz clock the reset ``TickCycles`` makes the tick one microsecond.

Ports
-----

The ports of ``mpsn_lsafe`` are listed below. Inputs marked synchronous are
sampled on the rising edge of ``clk_i``. Outputs marked registered are driven
by a ``clk_i`` flop.

======================  ===  ===========  =====================================================
Port                    Dir  Width        Function
======================  ===  ===========  =====================================================
``clk_i``               in   1            core clock
``ref_clk_i``           in   1            free-running reference clock
``rst_ni``              in   1            reset of both domains, active low
``paddr_i``             in   12           APB4 byte address, synchronous
``psel_i``              in   1            APB4 select
``penable_i``           in   1            APB4 enable
``pwrite_i``            in   1            APB4 write
``pwdata_i``            in   32           APB4 write data
``pstrb_i``             in   4            APB4 write strobes
``pprot_i``             in   3            APB4 protection, ignored
``prdata_o``            out  32           APB4 read data, from registers
``pready_o``            out  1            APB4 ready
``pslverr_o``           out  1            APB4 slave error
``sample_valid_i``      in   1            sample valid, synchronous, always accepted
``sample_laser_i``      in   6            laser of the sample
``sample_kind_i``       in   1            0 POWER, 1 CURRENT
``sample_data_i``       in   ``AdcW``     unsigned sample
``sample_error_i``      in   1            the conversion failed, sample invalid
``trip_ni``             in   NumLasers    asynchronous, low while laser n's comparator sees over-power
``interlock_ok_i``      in   1            asynchronous, high while the interlock is closed
``laser_en_o``          out  NumLasers    high while laser n's driver may run
``fault_o``             out  1            high while a laser is in FAULT or a global fault is latched
``irq_o``               out  1            level interrupt, registered
======================  ===  ===========  =====================================================

The sample port has no ready. A sample is taken in every cycle in which
``sample_valid_i`` is high, one a cycle, in any laser order, and two samples
of one laser may follow in consecutive cycles. ``laser_en_o`` and
``fault_o`` are driven by gate cells from registers of both domains and from
the trip and interlock catchers, so they can change without a clock edge.

Resets
------

``rst_ni`` is asserted asynchronously in both domains and released in each
domain through a reset synchronizer of three flops, so each domain leaves
reset on the third rising edge of its own clock after ``rst_ni`` rises. A
domain whose clock is stopped stays in reset until its clock runs.

During a reset of the core domain every laser is OFF with no cause, every
enable register is low, so every ``laser_en_o`` is low, and the register
block holds its reset values. ``pready_o`` is low, and samples on the port
are ignored and not counted. A trip or interlock catcher whose input is high
is cleared at every ``clk_i`` edge while the core domain is in reset, and a
catcher whose input is low stays set, so a trip line or interlock that is
low when reset ends latches its cause (section Trip and Interlock).

During a reset of the reference domain the CLOCK latch is clear, the
reference copy of ``CLK_LIMIT`` is 64 and the watch of ``clk_i`` counts from
zero. The core domain keeps running if its own reset has ended. It then sees
no toggle of ``ref_clk_i`` and latches REF_CLOCK after ``REF_LIMIT`` core
cycles, so a reference clock held in reset or stopped turns every laser off.
Likewise a ``clk_i`` that is stopped while the reference domain runs raises
the CLOCK latch after ``CLK_LIMIT`` reference cycles.

After a reset with both clocks running at any allowed ratio and the
interlock closed, no global fault latches.

Register Map
============

Access
------

The slave takes 32-bit word accesses. Every register answers without wait
states: ``pready_o`` is high in every access-phase cycle while the core domain
is out of reset. An access whose setup phase falls in reset, so that its
first access-phase cycle is the first cycle after reset, gets one wait state.
Read data is captured at the rising edge that ends the setup phase, so a read
returns the values that the registers held in the setup-phase cycle. In the
access phase ``prdata_o`` is selected among registers by a select that is
itself registered, so it follows registers only. A write takes effect at the
edge that ends its access phase, so a following access sees it.

An access ends with ``pslverr_o`` high, and has no effect, in each case
below. A read that ends with an error returns zero.

#. The address is unmapped or not word-aligned, or names a laser window at or
   above ``NumLasers``.
#. A write names a register with no writable field (RO below).
#. A write has a strobe other than 0xF.
#. A write to a protected register (section Key Lock) with the key lock closed.
#. A write to a laser's limits or ``CONFIG`` while the laser is STARTING or
   ON, or of ``CONFIG`` with ``SCOPE`` 3.
#. A ``COMMAND`` write with a code that is not in the command table, or with
   a refused command (section Commands), and a refused CLEAR_GLOBAL.

Unused bits read as zero and writes to them are ignored. Limit bits at and
above ``AdcW`` are ignored on writes and read as zero.

Key Lock
--------

The ``LOCK`` register is always writable. A write of the key value
0x5AFE_4C53 opens the lock, and a write of any other value closes it. Reset
closes the lock. ``LOCK`` reads 1 while the lock is open.

The protected registers are the configuration registers (``TRIP_COUNT``,
``LOW_COUNT``, ``SAMPLE_TIMEOUT``, ``SETTLE``, ``CLK_LIMIT``, ``REF_LIMIT``),
the four limits and ``CONFIG`` of every laser, the commands ENABLE, CLEAR,
TEST and INJECT of ``COMMAND``, and ``GLOBAL_COMMAND``. The command DISABLE,
the W1C event registers, ``IRQ_ENABLE`` and the counters are always
writable, so a laser can always be turned off and an interrupt always
acknowledged.

Global Registers
----------------

The global registers are listed below. W1C bits are cleared by writing one.

======  ====================  ====  ============  =============================================================
Offset  Name                  Type  Reset         Fields
======  ====================  ====  ============  =============================================================
0x000   ``ID``                RO    0x4C53_0103   [31:16] block 0x4C53, [15:8] major release, [7:0] minor release
0x004   ``PARAMS``            RO    build         [6:0] ``NumLasers``, [12:8] ``AdcW``
0x008   ``LOCK``              RW    0             [0] lock open, written as in section Key Lock
0x00C   ``TRIP_COUNT``        RW    1             [7:0] consecutive samples for OVER_POWER and OVER_CURRENT
0x010   ``LOW_COUNT``         RW    4             [7:0] consecutive samples for UNDER_POWER
0x014   ``SAMPLE_TIMEOUT``    RW    450,000       [23:0] sample timeout period in ``clk_i`` cycles
0x018   ``SETTLE``            RW    10            [15:0] STARTING time in ticks
0x01C   ``CLK_LIMIT``         RW    64            [15:0] ``ref_clk_i`` cycles without a ``clk_i`` toggle
0x020   ``REF_LIMIT``         RW    128           [15:0] ``clk_i`` cycles without a ``ref_clk_i`` toggle
0x030   ``GLOBAL_FAULT``      RO    0             [0] INTERLOCK, [1] CLOCK, [2] REF_CLOCK latched, [8] to [10] the same causes live
0x034   ``GLOBAL_COMMAND``    WO    0             [0] CLEAR_GLOBAL, reads zero
0x040   ``EVENTS``            W1C   0             [0] INTERLOCK, [1] CLOCK, [2] REF_CLOCK, [3] FIRST
0x044   ``IRQ_ENABLE``        RW    0             [3:0] enables of ``EVENTS``, [4] FAULT events, [5] WARN events
0x048   ``IRQ_PENDING``       RO    0             [3:0] ``EVENTS`` and enables, [4] a FAULT event enabled, [5] a WARN event enabled
0x050   ``FAULT_EVENTS_LO``   W1C   0             FAULT events of lasers 31 to 0
0x054   ``FAULT_EVENTS_HI``   W1C   0             FAULT events of lasers 63 to 32
0x058   ``WARN_EVENTS_LO``    W1C   0             WARN events of lasers 31 to 0
0x05C   ``WARN_EVENTS_HI``    W1C   0             WARN events of lasers 63 to 32
0x060   ``FIRST_FAULT``       RO    0             [5:0] laser, [8] global, [15:12] cause code, [16] sample valid, [31] valid
0x064   ``FIRST_SAMPLE``      RO    0             [15:0] sample of the first fault
0x068   ``FIRST_TIME``        RO    0             timestamp of the first fault
0x06C   ``TIMESTAMP``         RO    0             free-running ``clk_i`` cycle count
0x070   ``FAULT_COUNT``       RW    0             [15:0] entries of lasers into FAULT
0x074   ``WARN_COUNT``        RW    0             [15:0] warnings
0x078   ``ERROR_COUNT``       RW    0             [15:0] samples with the error flag
0x07C   ``DROP_COUNT``        RW    0             [15:0] samples of a laser at or above ``NumLasers``
======  ====================  ====  ============  =============================================================

``TRIP_COUNT`` and ``LOW_COUNT`` of zero act as one, and so does a
``SAMPLE_TIMEOUT``, ``CLK_LIMIT`` or ``REF_LIMIT`` of zero. The four counters
hold at 0xFFFF and are cleared by a write of any value. An increment in the
cycle of the clearing write is lost. Bits of the event registers above
``NumLasers`` read as zero. ``TIMESTAMP`` counts every ``clk_i`` cycle from
zero after reset and wraps. A read of ``TIMESTAMP`` returns the count of its
setup-phase cycle.

``CLK_LIMIT`` is used in the reference domain. A write updates the core copy,
which ``CLK_LIMIT`` reads, at once, and the reference copy through a
handshake crossing within 4 ``clk_i`` plus 4 ``ref_clk_i`` cycles. The old
value holds until then. A write while an earlier value or a CLEAR_GLOBAL is
still crossing is sent after it, and only the latest value is sent.

Laser Window
------------

Laser n has eight registers at 0x800 + 0x20 x n, listed below. The limits
and ``CONFIG`` are protected and writable only while the laser is OFF or in
FAULT.

======  =================  ====  ============  ===================================================================
Offset  Name               Type  Reset         Fields
======  =================  ====  ============  ===================================================================
0x00    ``POWER_TRIP``     RW    all ones      [AdcW-1:0] OVER_POWER above this value
0x04    ``POWER_WARN``     RW    all ones      [AdcW-1:0] warning above this value
0x08    ``POWER_LOW``      RW    all ones      [AdcW-1:0] UNDER_POWER below this value
0x0C    ``CURRENT_MAX``    RW    all ones      [AdcW-1:0] OVER_CURRENT above this value
0x10    ``CONFIG``         RW    0             [1:0] ``SCOPE`` (0 SELF, 1 GROUP, 2 ALL), [7:4] group number
0x14    ``STATUS``         RO    0             [1:0] state, [4] held, [5] limits consistent, [6] parity failing, [7] trip live, [24:16] causes
0x18    ``SAMPLES``        RO    0             [15:0] last POWER sample, [31:16] last CURRENT sample
0x1C    ``COMMAND``        WO    0             [2:0] command code, [5:4] limit of INJECT, reads zero
======  =================  ====  ============  ===================================================================

The state codes are 0 OFF, 1 STARTING, 2 FAULT and 3 ON. Bit 0 of the state
is the laser's enable register. The cause bits in ``STATUS`` [24:16] follow
the cause order of section Causes, OVER_POWER in bit 16. The limits are
consistent when ``POWER_LOW`` is below ``POWER_WARN`` and ``POWER_WARN`` is not
above ``POWER_TRIP``. The reset limits are not consistent, so no laser can be
enabled before its limits are written. "Held" and "trip live" are defined in
sections Spread by Scope and Trip and Interlock. The last samples are those of the latest sample of
each kind without the error flag, in any state.

Laser States and Commands
=========================

States
------

Each laser is in one of four states, listed below.

==========  ================  ==================================  ==========================================
State       Enable register   Checks                              Leaves on
==========  ================  ==================================  ==========================================
OFF         low               over-power, over-current            ENABLE to STARTING, a cause to FAULT
STARTING    high              all but under-power                 the settle time to ON, DISABLE to OFF, a cause to FAULT
ON          high              all                                 DISABLE to OFF, a cause to FAULT
FAULT       low               over-power, over-current            an accepted CLEAR to OFF
==========  ================  ==================================  ==========================================

``laser_en_o`` of laser n is the AND of its enable register, its trip
catcher being clear, the interlock catcher being clear and the
reference-domain CLOCK latch being clear.

At every ``clk_i`` edge the next state of a laser is decided in this order.

#. Every cause that latches at this edge (section Causes) is added to the
   laser's causes, and the laser enters or stays in FAULT. A CLEAR accepted
   at the same edge clears the older causes only, so the laser stays in FAULT
   with the new ones.
#. Otherwise an accepted command of the laser at this edge takes effect.
   A command that has no effect in the laser's state does not count here.
#. Otherwise, at a tick edge, a STARTING laser whose settle count is zero
   enters ON.

Commands
--------

``COMMAND`` of a laser takes the codes below. A command is accepted or
refused in its access cycle from the registered state of that cycle. A
refused command ends with ``pslverr_o`` high and has no effect.

====  ===========  =========  ===============================================================================
Code  Command      Protected  Effect and refusal
====  ===========  =========  ===============================================================================
1     ENABLE       yes        OFF to STARTING with settle count ``SETTLE``. Refused in FAULT, while a global
                              fault is latched (any bit of ``GLOBAL_FAULT`` [2:0]), while the laser is held, or
                              while its limits are not consistent. No effect in STARTING and ON
2     DISABLE      no         STARTING or ON to OFF. No effect in OFF and FAULT
3     CLEAR        yes        FAULT to OFF, clearing every cause. Refused, in any state, while the laser's trip
                              is live, while its limits fail parity, or while it carries cause GROUP and is
                              held. No effect in OFF, STARTING and ON
4     TEST         yes        latches cause TEST, in any state
5     INJECT       yes        flips the stored parity bit of the limit in [5:4] (0 ``POWER_TRIP``,
                              1 ``POWER_WARN``, 2 ``POWER_LOW``, 3 ``CURRENT_MAX``), in any state
====  ===========  =========  ===============================================================================

A cleared laser goes to OFF and needs a new ENABLE. ``GLOBAL_COMMAND`` bit 0
is CLEAR_GLOBAL. It is refused while any global cause is live
(``GLOBAL_FAULT`` [10:8] not zero). An accepted CLEAR_GLOBAL clears INTERLOCK
and REF_CLOCK at its edge and sends a clear to the reference domain, which
clears the CLOCK latch on arrival unless its watch has expired again. The
CLOCK bit falls when the cleared latch has crossed back, within 4
``ref_clk_i`` plus 4 ``clk_i`` cycles, and ENABLE stays refused until then. A
write of ``GLOBAL_COMMAND`` with bit 0 low is a protected write with no
effect, which no live cause refuses. A CLEAR of a laser
with cause GLOBAL does not wait for CLEAR_GLOBAL, but the laser cannot be
enabled before it.

Causes
------

Each cause below latches in the laser's causes and puts the laser in FAULT,
in the order that ranks faults of one cycle. Section 7 gives the timing of
the sample causes.

====  ==============  =========================================================================================
Bit   Cause           Latches at an edge where
====  ==============  =========================================================================================
0     OVER_POWER      the laser's run of POWER samples above ``POWER_TRIP`` reaches ``TRIP_COUNT``, in any state
1     OVER_CURRENT    the run of CURRENT samples above ``CURRENT_MAX`` reaches ``TRIP_COUNT``, in any state
2     UNDER_POWER     the run of POWER samples below ``POWER_LOW`` reaches ``LOW_COUNT``, with the laser ON
3     TRIP            the laser's synchronized trip catcher is set
4     NO_SAMPLE       a sample timeout period ends with the laser armed, not seen, and STARTING or ON
5     CONFIG          the laser's parity-failing flag is set
6     TEST            a TEST command of the laser is accepted
7     GROUP           the laser is STARTING or ON and held by a spread fault (section Spread by Scope)
8     GLOBAL          a global fault bit rises and the laser is not OFF, or is being enabled at this edge
====  ==============  =========================================================================================

A POWER sample above ``POWER_WARN`` of a laser that is STARTING or ON sets
its WARN event and increments ``WARN_COUNT``, with no change of state. The warning latches even when the same sample latches OVER_POWER.

A run counts consecutive samples of one laser and one kind, so a sample of
the other kind, or of another laser, neither breaks nor extends it. A sample
with the error flag is not compared and counts as no sample. A sample that
does not meet a run's condition sets that run to zero. Runs hold at 255, and
a run that has reached its count latches its cause again with every further
sample that extends it. The under-power run is also set to zero at every edge
that ends a cycle in which the laser is not ON.

Spread by Scope
---------------

Each laser has a ``SCOPE`` and a group number. A laser is a hold source
while it is in FAULT with at least one cause and without cause GROUP. A
group is held while a hold source with scope GROUP has its group number, and
the whole array is held while a hold source has scope ALL. A laser is held
while its group or the array is held. The hold is formed from registered
state, so a laser that becomes a hold source at an edge holds the others
from the next edge on, and at that edge every held laser that is STARTING or
ON enters FAULT with cause GROUP. A held laser cannot be enabled, and a laser
that carries GROUP cannot be cleared while it is held. A laser with cause
GROUP never holds others, even when another cause latches later, so a fault
with cause GROUP does not spread again and no two lasers can hold each other.
A held laser that is OFF or in FAULT keeps its state.

Trip and Interlock
------------------

Each trip line and the interlock have a pulse catcher, a flop set
asynchronously while its input is low, followed by a two-flop synchronizer
into ``clk_i``. A pulse of any length sets the catcher, and the catcher forces
its output gates low with no clock edge. A trip is live while its
synchronized catcher is set.

A laser's TRIP latches at every edge where its synchronized catcher is set,
which adds nothing once TRIP is latched. The catcher is cleared at each ``clk_i`` edge
at which its synchronized view and the laser's TRIP cause are both set, and
stays set while its input is low, so the catcher is cleared only after its
cause is latched and its input has returned high. The interlock catcher works
the same way with the global INTERLOCK bit. A pulse that arrives while TRIP
or INTERLOCK is already latched may merge with the one already seen.

Global Faults
-------------

The global faults are listed below. A global fault bit that rises latches
GLOBAL in every laser that is not OFF, so every enable register is cleared.

============  =====================================  ============================================================
Fault         Rises when                             Live while
============  =====================================  ============================================================
INTERLOCK     the synchronized interlock catcher     the synchronized interlock catcher is set
              is seen set
CLOCK         the reference-domain CLOCK latch,      the reference-domain watch of ``clk_i`` has expired,
              synchronized into ``clk_i``, is set    synchronized into ``clk_i``
REF_CLOCK     the core watch of ``ref_clk_i`` has    the core watch has expired
              expired
============  =====================================  ============================================================

The core domain divides ``clk_i`` by 128 into a toggle that changes every 64
``clk_i`` cycles. The reference domain synchronizes it, counts ``ref_clk_i``
cycles since its last change, and sets the CLOCK latch once the count reaches
``CLK_LIMIT``. The latch forces every output gate low, because the core-domain
enable registers keep their values while ``clk_i`` is stopped, and it drives
``fault_o`` through a gate cell as well. The reference domain has a toggle
that changes every ``ref_clk_i`` cycle. The core domain synchronizes it,
counts ``clk_i`` cycles since its last change, and raises REF_CLOCK once the
count reaches ``REF_LIMIT``. Both counts start at zero when their domain
leaves reset, and neither waits for a first toggle to arm.

Software must keep ``CLK_LIMIT`` above the length of one toggle level in
reference cycles plus the synchronizer, 64 x f(``ref_clk_i``) / f(``clk_i``)
+ 3 (19 at 112.5 MHz), and ``REF_LIMIT`` above f(``clk_i``) /
f(``ref_clk_i``) + 3 (21 at 25 MHz). A lower value can raise the fault
while both clocks run.

The reference domain leaves reset on its third edge and first toggles on its
fourth, while the core watch counts from the core domain's release. Until
four ``ref_clk_i`` cycles and four ``clk_i`` cycles after ``rst_ni`` rises,
``REF_LIMIT`` must therefore also stay above 4 x f(``clk_i``) /
f(``ref_clk_i``) + 3 (75 at 25 MHz). The ``CLK_LIMIT`` rule covers this time
as well, because the first core toggle comes within 67 ``clk_i`` cycles of
``rst_ni`` rising and the reference watch starts only at the third
``ref_clk_i`` edge. The reset values meet both rules at every allowed ratio.

Timers
------

A shared prescaler gives a tick every ``TickCycles`` ``clk_i`` cycles,
counted from the first cycle out of reset, as the sample timeout period is. An
accepted ENABLE loads the laser's settle count with ``SETTLE``. At every tick
edge a STARTING laser with a count of zero enters ON and one with a higher
count decrements it, so STARTING lasts no less than ``SETTLE`` ticks and at
most one tick more.

The sample timeout runs on a shared period counter that counts ``clk_i``
cycles and ends a period at every edge where it has counted
``SAMPLE_TIMEOUT`` cycles, or more after the register was lowered. Each laser
has a seen flag and an armed flag. A good POWER sample sets the seen flag of
its laser at its edge 4. At a period end, a laser that is armed, not seen and
STARTING or ON latches NO_SAMPLE, then every seen flag is cleared (or set
where a good POWER sample reaches edge 4 at that same edge) and every laser
that is STARTING or ON, and does not latch a cause at that edge, is armed.
A laser is disarmed at every edge where it leaves STARTING or ON. The
fault therefore comes no earlier than ``SAMPLE_TIMEOUT`` cycles after the
last good POWER sample and no later than twice that plus 4.

Sample Pipeline and Timing
==========================

A sample valid on the port in cycle t passes four edges, numbered from the
edge that ends cycle t.

=====  ===============================================================================================
Edge   Action
=====  ===============================================================================================
1      sample captured. A sample of a laser at or above ``NumLasers`` is dropped and counted as
       dropped, even with the error flag. One with the error flag is counted and goes no further
2      the laser's four limits, as stored in the cycle after the port cycle, are registered
3      compares against the limits, runs updated against ``TRIP_COUNT`` and ``LOW_COUNT`` as held in
       the cycle before this edge, last sample of its kind stored. The under-power run counts the
       sample only if the laser is ON in the cycle before this edge
4      causes latch in the laser control, using the laser's state in the cycle before this edge, and
       the enable register is cleared, so ``laser_en_o`` falls at this edge. The WARN event decision
       and the seen flag use the same cycle
=====  ===============================================================================================

A laser that leaves ON at edge 3 or 4 by a command or another cause does not
latch UNDER_POWER from the sample. A fault from a sample beats a command
decided for its edge 4.

The other timings seen at the ports and registers are listed below, each
from the edge at which its cause latches or its command is accepted.

=======================================  =====================================================================
Event                                    Timing
=======================================  =====================================================================
trip line or interlock low               ``laser_en_o`` low with no clock edge, cause latched at the third
                                         ``clk_i`` edge after the catcher is set (the fourth where it sets
                                         too close to an edge to be sampled by it)
spread by scope                          held lasers in FAULT one edge after the source's cause latches
``fault_o``                              rises one edge after a laser enters FAULT or a global bit rises,
                                         and falls one edge after the last such state ends
FAULT and WARN events, global events     set one edge after the laser enters FAULT, the warning latches or
                                         the global bit rises
FIRST event and record                   set two edges after the cause latches
``FAULT_COUNT``                          incremented two edges after lasers enter FAULT, by their number
``WARN_COUNT``                           incremented one edge after the warning latches
``ERROR_COUNT``, ``DROP_COUNT``          incremented at edge 2 of the sample
``irq_o``                                rises one edge after a pending bit sets, falls one edge after the
                                         last pending bit clears
limit write check                        consistency and parity flags of the written laser recomputed from
                                         the limits as they stand after the write's edge, and updated at
                                         the next edge, where they win over a scan update
parity scan                              one laser a cycle in order, from laser 0 in the first cycle after
                                         reset. The laser read in cycle c has its consistency and parity
                                         flags updated at the edge after the one that ends cycle c
=======================================  =====================================================================

Events, Record and Interrupt
============================

Each laser has two sticky events, FAULT (the laser entered FAULT) and WARN
(a warning latched). The global events are INTERLOCK, CLOCK and REF_CLOCK,
set when their global bit rises, and FIRST, set when the first-fault record
is captured. An event set in the cycle of a clearing write stays set.
``irq_o`` is high while ``IRQ_PENDING`` is not zero.

A cause is new at an edge if it latches at that edge and the laser did not
carry it before, or an accepted CLEAR at that edge cleared it. A laser enters
FAULT at an edge if it was not in FAULT before it, or if it stays in FAULT
through a CLEAR accepted at that edge, and each entry sets its FAULT event and
counts once in ``FAULT_COUNT``.

The first-fault record captures the first fault after reset or after the
last clear of the FIRST event. Among faults latching at one edge, a rising
global bit ranks first (INTERLOCK, CLOCK, REF_CLOCK), then the lowest laser
number with a new cause, and within it the lowest cause bit. A global record
has ``FIRST_FAULT`` [8] set, laser field zero and cause codes 9 INTERLOCK, 10
CLOCK and 11 REF_CLOCK. A laser record has the cause bit number as its code.
The sample is that of the checker result that latched OVER_POWER,
OVER_CURRENT or UNDER_POWER, and sample valid is low for the other causes.
``FIRST_TIME`` is the ``TIMESTAMP`` count of the cycle that ends with the
latching edge. A write that clears FIRST re-arms the capture at its own edge,
so a record captured at that edge is kept and FIRST stays set. Clearing FIRST
does not clear the record, which keeps its fields and its valid bit until
the next capture overwrites them. ``FIRST_SAMPLE`` reads
zero while the sample valid bit is low.

``fault_o`` is the OR, in a gate cell, of a core register that is high while
a laser is in FAULT or a global bit is set, and of the reference-domain CLOCK
latch, so it reports a stopped ``clk_i`` while that clock is still stopped.

Meeting Rules
=============

Where requests meet on one laser or resource, the outcome is given below.

===================================================  ====================================================================
Meeting                                              Outcome
===================================================  ====================================================================
a cause and an accepted command of one laser at      the cause wins, the laser is in FAULT (section States)
one edge
an accepted ENABLE and a rising global bit at one    the laser enters FAULT with cause GLOBAL
edge
an accepted CLEAR and a cause at one edge            the laser stays in FAULT with the new cause only
a held laser and an ENABLE accepted at the edge      the laser enters STARTING, then FAULT with GROUP at the next edge
where its hold source latched
a limit write and a sample of the laser              the sample uses the limits stored in the cycle after its port cycle
two samples of one laser in consecutive cycles       both are checked, in order, and both count in the runs
a trip pulse and an accepted CLEAR of the laser      CLEAR is refused while the trip is live, a pulse not yet seen
                                                     latches TRIP again after the CLEAR
INJECT and a limit write of the same laser           cannot meet, because one access carries one of them
a counter increment and a clearing write             the increment is lost
an event and its clearing write                      the event stays set
CLK_LIMIT write and CLEAR_GLOBAL crossing            both reach the reference domain, in the order written
===================================================  ====================================================================

Targets
=======

The block's targets are listed below.

=========================================  ============================================================================
Item                                       Target
=========================================  ============================================================================
Clock                                      ``clk_i`` 450 MHz at the ASAP7 slow corner, ``ref_clk_i`` 112.5 MHz
Trip line or interlock to ``laser_en_o``   at most 1.0 ns at the slow corner, port to port, with no clock running
Sub-period trip pulse                      a pulse shorter than a ``clk_i`` period latches its cause
Over-limit sample to ``laser_en_o`` low    at most 4 ``clk_i`` cycles after the sample's port cycle, with counts of one
Spread by scope                            every affected laser low one cycle after the source's cause latches, within
                                           five cycles of a trip line falling
Sample timeout                             no earlier than ``SAMPLE_TIMEOUT`` cycles after the last good POWER sample,
                                           no later than twice that plus 4
Stopped ``clk_i``                          every ``laser_en_o`` low and ``fault_o`` high within ``CLK_LIMIT`` + 4
                                           reference cycles
Stopped ``ref_clk_i``                      every laser off within ``REF_LIMIT`` + 8 core cycles
Start-up                                   no global fault after a reset with both clocks running, at every ratio
Parity                                     a flipped limit bit faults its laser within ``NumLasers`` + 4 cycles
Sample throughput                          one sample a cycle, in any order, none lost or checked late
APB                                        no wait states
=========================================  ============================================================================
