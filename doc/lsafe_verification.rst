=======================================================
Marengo-PSN Laser-Array Safety Monitor Verification
=======================================================

.. sectnum::

Testbench
=========

The top-level testbench ``mpsn_lsafe_tb`` (``dv/lsafe/tb``) places
``mpsn_lsafe`` between behavioral models of the outside devices and compares
every output with the transaction-level reference model in every cycle. The
default top builds 16 lasers with 12-bit samples and a tick of 16 cycles,
so that settle times stay short. Three further tops build one laser with
10-bit samples (``mpsn_lsafe_tb_single``), 64 lasers with 16-bit samples
(``mpsn_lsafe_tb_wide``) and 16 lasers with the reset tick of 450 cycles
(``mpsn_lsafe_tb_settle``). A test is selected by ``+TEST``. Every DUT
starts from a random two-state value drawn from the test seed, and a cycle
watchdog, with a time limit behind it for tests that stop ``clk_i``, ends a
hung test with an error.

``clk_i`` runs at 450 MHz and ``ref_clk_i`` at 25 to 112.5 MHz. Either clock
can be stopped, restarted and changed in period during a test. The models
are listed below.

==========  ==================================================================================
Model       Behaviour
==========  ==================================================================================
Laser       operating point of optical power and bias current, slow drift, power step,
            runaway, failure to zero, output following ``laser_en_o`` with a short time
            constant
ADC         samples of the monitor photodiode and bias readback quantized to ``AdcW`` bits,
            in turn, at random or in bursts of one laser, with gaps, back-to-back samples
            of one laser, error flags, laser numbers at or above ``NumLasers`` and stops.
            Tests can place a sample in a chosen cycle.
Comparator  over-power comparator per laser at its own threshold, with bounce, and trip
            pulses placed by the tests down to 0.02 of a ``clk_i`` period
Interlock   open, close, bounce and sub-period pulses
==========  ==================================================================================

Every top also builds in Verilator with the coverage options, and every
test of class ci of the four tops passes there from a random start
(section Coverage).

Every transition of a trip line, the interlock and ``rst_ni`` that the
scoreboard checks to the cycle lies at least 15 % of a ``clk_i`` period
away from a rising edge, so the edge that first samples a catcher is known.

Reference Model and Scoreboard
==============================

The reference model (``dv/lsafe/model``) was written from the specification
alone. It holds the state of every laser, the register block, the sample
pipeline of four edges, the shared timers, the trip and interlock catchers
with their synchronizers, the first-fault pipeline and the APB slave, and it
is stepped once a ``clk_i`` edge with the inputs sampled at that edge and
with what the asynchronous inputs did since the previous edge. The passive
scoreboard ``mpsn_lsafe_sb`` is bound to every port of the block in every
test. It compares ``laser_en_o``, ``fault_o`` and ``irq_o`` in every cycle,
``pready_o`` in every access-phase cycle and in reset, and ``pslverr_o`` and
``prdata_o`` at the end of every access. The first mismatch ends the test
with the cycle, the signal, the expected value and the value seen. The
scoreboard follows resets in mid-traffic. Comparison begins once both clocks
have had an edge, because a reset synchronizer whose random start value is
already low gives its flops no reset event before their first clock edge.

The model does not predict the edges of the two clock watches. A test that
stops or slows a clock, or sets a watch limit that the running clocks can
reach, suspends the scoreboard until the next reset with both clocks
running, and checks the bounds of the specification itself (Marengo-PSN
Laser-Array Safety Monitor Specification, sections Resets, Global Faults
and Targets).

The model follows the readings below, which the specification now states
(sections States, Access, Causes, Timers, Sample Pipeline and Timing, and
Events, Record and Interrupt).

#. A command that has no effect in the laser's state (ENABLE in STARTING or
   ON, DISABLE in OFF or FAULT, CLEAR outside FAULT) leaves a tick at the
   same edge to act.
#. A first-fault record due at the edge of a write that clears FIRST is
   captured, and FIRST stays set.
#. A laser that leaves ON at edge 4 by DISABLE, by TEST or by any other
   cause does not latch UNDER_POWER from the sample.
#. A POWER sample above ``POWER_WARN`` latches its warning even when the
   same sample latches OVER_POWER.
#. A refused CLEAR_GLOBAL ends with ``pslverr_o`` high.
#. The runs compare against ``TRIP_COUNT`` and ``LOW_COUNT`` as held in the
   cycle before edge 3.
#. The tick prescaler and the sample timeout period count from the first
   cycle out of reset.
#. An APB access whose access phase runs through a reset gets one wait
   state after it, like one whose setup phase falls in reset.

Readings 1 and 2 were first taken the other way and changed after the
first runs on the RTL showed the difference, because the text supports
both and these read it more directly: a command with no effect does not
"take effect", and the rule for a record in the cycle of a clearing write
has no case to cover otherwise. The RTL agrees with every reading above
that the tests reach.

Tests
=====

The tests run in ``make test`` (class ci) or ``make test-long`` (class
long) and are registered in ``dv/tests.list``. They are grouped below.

==============================================  ====================================================================
Tests                                           Check
==============================================  ====================================================================
``lsafe_regs``, ``_single``, ``_wide``          reset value, width and read-back of every register at each size,
                                                limit bits above ``AdcW``, ``TIMESTAMP``, ``LOCK`` values
``lsafe_apb_errors``, ``_single``, ``_wide``    unmapped and unaligned addresses, lasers at and above
                                                ``NumLasers``, read-only registers, strobes other than 0xF,
                                                command codes 0, 6 and 7, ``SCOPE`` 3, write-only registers
                                                reading zero
``lsafe_lock``                                  every protected register refused with the lock closed, every
                                                other one accepted, the key and a wrong key
``lsafe_states``, ``_single``, ``_wide``,       each state and transition, commands with no effect, settle of
``lsafe_refusals``                              zero ticks, every refusal of ENABLE and CLEAR, limits and
                                                ``CONFIG`` refused while STARTING or ON
``lsafe_causes``, ``lsafe_all_causes``          each cause alone, and OVER_POWER, TRIP, NO_SAMPLE, CONFIG, TEST,
                                                GROUP and GLOBAL at one edge, with the first-fault record
``lsafe_meet``                                  a sample's edge 4 at offsets -2 to +2 from ENABLE, DISABLE, TEST
                                                and CLEAR, an under-power run against DISABLE, limit writes
                                                around a sample, two samples of one laser in consecutive cycles
``lsafe_scope``                                 SELF, GROUP and ALL with group numbers, holds, a group number
                                                changed in FAULT, OFF lasers kept OFF while held
``lsafe_global``, ``lsafe_clock_faults``        INTERLOCK, CLOCK and REF_CLOCK, each with CLEAR_GLOBAL refused
                                                while live and accepted, ENABLE refused until CLOCK falls,
                                                interlock bounce, ``clk_i`` slowed to a third with no fault and
                                                twentyfold with CLOCK. After a stopped ``clk_i`` runs again,
                                                ``EVENTS`` bit 1 reads one, ``IRQ_PENDING`` and ``irq_o``
                                                follow ``IRQ_ENABLE`` bit 1, and the W1C write clears it.
                                                ``REF_LIMIT`` and ``CLK_LIMIT`` of zero raise REF_CLOCK and CLOCK
``lsafe_test_inject``                           TEST in every state, INJECT of each limit, parity restored by
                                                INJECT and by a write, CLEAR refused while parity fails
``lsafe_limits``, ``lsafe_samples``,            samples at and around every limit, error flags, laser numbers
``_wide``                                       out of range, gaps and bursts from the sequencer
``lsafe_counters``                              65,536 error-flagged samples, out-of-range samples, warnings and
                                                entries into FAULT, one every one or two cycles, each counter
                                                to 0xFFFF, and a clearing write meeting an increment
``lsafe_drop_error``, ``_single``               samples both out of range and error-flagged, back to back with
                                                samples that are only one of the two, over every laser number
                                                from ``NumLasers`` to 63 while laser 0 is ON, then
                                                ``DROP_COUNT`` and ``ERROR_COUNT`` read against the model
``lsafe_events``, ``lsafe_first``               events and interrupt, clearing writes around a new event, the
                                                record's ranking within an edge and its capture at a clear
``lsafe_timeout``                               the sample timeout with POWER, CURRENT and error-flagged
                                                samples, a lowered period and a period of zero
``lsafe_timeout_period``                        the NO_SAMPLE edge to the cycle at period ends 4, 7 and 11 of 64
                                                cycles from a reset at a known cycle, and at period ends 2, 6
                                                and 11 after ``SAMPLE_TIMEOUT`` is lowered to 40 at 50 cycles
                                                into a period, with ``laser_en_o`` and ``STATUS`` read on both
                                                sides of the edge and one ENABLE accepted at the edge before a
                                                period end
``lsafe_reset_mid``, ``_wide``                  resets in mid-traffic, an access in flight through reset, an
                                                access in the first cycle after reset and one whose setup phase
                                                falls in reset, trip line and interlock low as reset ends
``lsafe_reset_domains``                         the reference domain held in reset by a stopped ``ref_clk_i``
                                                and the core domain held by a stopped ``clk_i``, with the CLOCK
                                                event and its interrupt after the core domain leaves reset
``lsafe_ls01_offsets`` to                       the review findings LS-01 to LS-05 (Marengo-PSN Design Review,
``lsafe_ls05_fault_stopped``                    section Laser-Array Safety Monitor)
``lsafe_target_*``                              the targets of section 4, each printing its figure on a ``NOTE``
                                                line and failing if it is missed
``lsafe_random_1`` to ``_3``,                   150,000 random operations on three seeds (10,000 at one and 64
``lsafe_random_single``, ``_wide``              lasers): commands, limits, scopes, register accesses, trip and
                                                interlock pulses, laser drift, steps and runaway, comparator
                                                bounce and sequencer patterns. Each of the three seeds latched
                                                every cause at least 88 times.
``lsafe_random_long``                           1,000,000 random operations (class long)
==============================================  ====================================================================

Every test counts its own comparisons and fails if it made none.

The block's mutant rows M55 (the CLOCK event never set) and M66 (the period
counter of the sample timeout restarted at the wrong value) are killed by
``lsafe_reset_domains`` and ``lsafe_timeout_period``, as recorded in the
mutant table. ``lsafe_clock_faults`` also kills M55.

Targets
=======

The targets that simulation can measure are given below with the figures
measured on the RTL and the make target that measured each. The over-limit
sample figure was taken with ``TRIP_COUNT`` 1.

========================  ===================================  ==========================================  ==============================================
Item                      Target                               Measured                                    Make target
========================  ===================================  ==========================================  ==============================================
Over-limit sample         ``laser_en_o`` low at most 4         4 cycles at worst, 64 samples of both       ``make test TESTS=lsafe_target_sample``
                          cycles after the port cycle          kinds on every laser
Spread by scope           one edge after the source's cause,   1 edge and 5 cycles, at 16 and 64 lasers    ``make test TESTS='lsafe_target_spread
                          within 5 cycles of a trip line                                                   lsafe_target_spread_wide'``
Sample timeout            ``SAMPLE_TIMEOUT`` to twice that     109 to 193 cycles with ``SAMPLE_TIMEOUT``   ``make test TESTS=lsafe_target_timeout``
                          plus 4 cycles                        100, 24 phases
Stopped ``clk_i``         lasers off and ``fault_o`` high      51.4 and 66.0 reference cycles with         ``make test TESTS=lsafe_target_clk_stop``
                          within ``CLK_LIMIT`` + 4 reference   ``CLK_LIMIT`` 64, 11.4 and 26.0 with 24,
                          cycles                               at 112.5 and 25 MHz
Stopped ``ref_clk_i``     lasers off within ``REF_LIMIT`` + 8  132 cycles with ``REF_LIMIT`` 128, 44 with  ``make test TESTS=lsafe_target_ref_stop``
                          core cycles                          40, at 112.5 and 25 MHz
Start-up                  no global fault after reset at       none after 18 resets at reference periods   ``make test TESTS='lsafe_target_startup
                          every ratio                          of 8.9 to 40 ns, and 8 at 25 and 112.5 MHz  lsafe_ls04_reset_ratio'``
Parity                    CONFIG fault within ``NumLasers``    18 cycles at 16 lasers, 62 at 64            ``make test TESTS='lsafe_target_parity
                          + 4 cycles                                                                       lsafe_target_parity_wide'``
Sample throughput         one sample a cycle, none lost or     20,100 samples in 20,106 cycles, each       ``make test TESTS=lsafe_target_throughput``
                          checked late                         checked to the cycle, ``ERROR_COUNT`` and
                                                               ``DROP_COUNT`` equal to those sent
APB                       no wait states                       none in 2,000 accesses back to back         ``make test TESTS=lsafe_target_apb``
Sub-period trip pulse     a pulse shorter than a period        0.02 of a period (44 ps) latched TRIP, and  ``make test TESTS=lsafe_target_pulse``
                          latches its cause                    INTERLOCK likewise
Settle time               ``SETTLE`` ticks to one tick more    4,597 to 4,811 cycles with ``SETTLE`` 10    ``make test TESTS=lsafe_target_settle``
                                                               and a tick of 450 (4,500 to 4,950)
========================  ===================================  ==========================================  ==============================================

The 1.0 ns from a trip line or the interlock to ``laser_en_o`` and the
450 MHz clock are timing figures of the layout and are not measured by
these tests.

Coverage
========

The tests were run in the coverage build of ``make coverage``, with line,
branch and cover-point counting and every variable started from a random
value. A run of named tests builds only the block's testbench, so it fails
the project's 90 % target as a subset while it still shows, per test, that
the test passes under Verilator. Every test of the default top other than
``lsafe_random_2`` and ``lsafe_random_3`` passed in the run below, and the
other three tops were run in the same way with their 13 tests, all of which
passed. The figures of the block's units in the default-top run are listed
below.

==================  ===================  ==================
Unit                Lines                Branches
==================  ===================  ==================
mpsn_lsafe_check    33 / 33 (100.0 %)    36 / 36 (100.0 %)
mpsn_lsafe_clkmon   13 / 13 (100.0 %)    20 / 22 (90.9 %)
mpsn_lsafe_ctrl     131 / 131 (100.0 %)  38 / 38 (100.0 %)
mpsn_lsafe_events   41 / 41 (100.0 %)    30 / 30 (100.0 %)
mpsn_lsafe_limits   59 / 59 (100.0 %)    26 / 26 (100.0 %)
mpsn_lsafe_regs     145 / 146 (99.3 %)   44 / 44 (100.0 %)
==================  ===================  ==================

The figures were measured by ``make coverage TESTS='...'`` naming the 37
tests of the default top in ``dv/tests.list`` other than ``lsafe_random_2``
and ``lsafe_random_3``. The two branches that hold the watch counts of the
clock monitor at their largest value are not reached, nor is one default arm
of the register block. The ``make coverage`` of this revision's CI run,
with every CI test of the project, gave the same unit figures, 426 of 427
lines (99.8 %) and 198 of 200 branches (99.0 %) for the block with the
catcher wrapper. All 45 cover points of the block (``c_lsafe_``) were
hit by the top-level tests, and every one of them by the default top alone,
so none is waived. ``c_lsafe_err_laser`` is hit at 16 lasers and at one
laser. It cannot be hit at 64 lasers, where no laser window lies at or above
``NumLasers``.

``lsafe_random_2`` and ``lsafe_random_3`` are listed in
``dv/coverage/left_out.txt``. Each takes about 140 s in the coverage
simulator, and every line, branch and cover point that either hits was hit
by the tests that stay, in the per-test data of a run of all 51 top-level
tests of class ci, all of which passed. They still run in ``make test``. ``lsafe_random_1``
(about 145 s) stays as the random test of the coverage run, and
``lsafe_counters`` (about 90 s) stays because it hits points that no other
test does. Every other test takes under 25 s there. The tests of the
one-laser, 64-laser and settle builds are left out as well, which saves
those three builds, because every point they hit was hit by the tests that
stay in the per-test data of the CI run of release 1.3.

Known Issues
============

Every known weakness of the block's verification is listed below with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Clock watch edges not predicted
     - The model gives no window for the edges of the CLOCK latch, the
       CLOCK bit and REF_CLOCK. From a clock stop, a slowed clock or a tight
       watch limit until the next reset the scoreboard is suspended, and
       the clock tests check only the bounds and register values that they
       read themselves. A CLEAR_GLOBAL while CLOCK is live is judged only
       when the reads before and after it agree.
   * - Asynchronous edges near a clock edge
     - Trip, interlock and reset transitions within 15 % of a ``clk_i``
       edge, where the specification allows the fourth edge, are not run.
   * - All causes at one edge
     - ``lsafe_all_causes`` joins seven causes at one edge. OVER_CURRENT
       would need a second sample at that edge, and UNDER_POWER latches
       only where no other cause does, so neither is placed there.
   * - Watch counts at their largest value
     - No test stops a clock for as long as the clock monitor's watch
       counts need to reach their largest value, so the two branches that
       hold them there are not run (section Coverage).
   * - Stimulus steered by the model
     - The random tests pick the laser of an ENABLE or CLEAR from the
       model's states, so that lasers keep running. The checks are not
       affected.
