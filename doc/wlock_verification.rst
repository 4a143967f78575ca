====================================================
Marengo-PSN Wavelength-Lock Controller Verification
====================================================

.. sectnum::

Testbench
=========

The top-level testbench ``mpsn_wlock_tb`` (``dv/wlock/tb``) places
``mpsn_wlock`` between behavioral models of the outside devices and checks
it two ways: against the transaction-level reference model, and against the
physics of the ring model for the closed-loop targets. Three further tops
build the block at 5 channels (``mpsn_wlock_tb_small``), at 64 channels with
a 16-bit ADC (``mpsn_wlock_tb_wide``) and at one channel with a 10-bit ADC
(``mpsn_wlock_tb_single``). A test is selected by ``+TEST``. Every DUT starts
from a random two-state value drawn from the test seed, and a cycle watchdog
ends a hung test with an error.

The models are listed below.

=====  ===========================================================================
Model  Behaviour
=====  ===========================================================================
Ring   Lorentzian drop-port response (through port as its complement), FWHM and
       peak per channel, first-order heater with its thermal time constant, 5 %
       thermal crosstalk from each neighbour, ambient drift as ramp, step and
       sine, laser off and on
ADC    gain, offset, Gaussian noise, quantization to ``AdcW`` bits, saturation,
       latency, several requests in flight, answers out of order, lost, late,
       duplicate and flagged responses, request-port backpressure
DAC    applies each code to its heater, random backpressure and long stalls
=====  ===========================================================================

Reference Model and Scoreboard
==============================

The reference model (``dv/wlock/model``) was written from the specification
alone. It holds the context of every channel and a cycle model of the
registers, the slot timer, the request table with its timeouts, the event
FIFO, the engine's eight-cycle occupancy, the code table with its two output
registers and the status unit, stepped once a clock from the inputs the
block sees. The passive scoreboard ``mpsn_wlock_sb`` is bound to every port
of the block in every top-level test and compares each ADC request, each DAC
write, each APB answer (``pready_o``, ``pslverr_o`` and ``prdata_o``),
``locked_o`` and ``irq_o`` with the model in every cycle. It follows resets
in mid-traffic.

Reads of the global registers are compared exactly. The seven scheduler
counters and the ``STATUS`` bits follow the cycles of the specification's
Cycle Timing section, and a clearing write loses or keeps a count as its
Global Registers section gives.

The engine has a unit testbench of its own (``dv/unit/wlock_engine``). It
drives events and window operations into ``mpsn_wlock_engine`` and predicts
each write-back (code write, events, ``locked``, class, token release and
read data) from the per-channel part of the same model. It runs at 1, 32 and
64 channels. Its servo test drives two-sample updates of one channel with
the servo operands at their limits, reads every servo result back through
the window after each update end, and counts each limit it reached. The
test fails if any limit of the table below was never reached.

=====================  =====================================================
Operand                Limits reached
=====================  =====================================================
Kp and Ki              -32,768, -1, 0 and 32,767, each with a non-zero error
KP_SHIFT and KI_SHIFT  0 and 31
ERR_SHIFT              15
Error e                saturated high and low
Integrator             clamped at both window edges, with the window at
                       code 0 and at 65,535 and inside the range
SLEW                   1 and 65,535, each bounding the step
=====================  =====================================================

Tests
=====

The tests run in ``make test`` (class ci) or ``make test-long`` (class long)
and are registered in ``dv/tests.list``. They are grouped below.

========================================  ==================================================================
Tests                                     Check
========================================  ==================================================================
``wlock_regs``, ``_small``, ``_wide``,    every register's reset value, access and PSLVERR case at each
``_single``                               size, against the register map
``wlock_enable_lock``,                    the modes and transitions: sweep, lock, unlock and relock,
``wlock_unlock_relock``,                  re-acquisition on loss of power, FAULT with each reason and
``wlock_loss_reacq``, ``wlock_faults``,   RESTART, DISABLE through the park code, MANUAL, HOLD by command
``wlock_disable_park``,                   and by ``hold_i`` in each mode, the through-port polarity
``wlock_manual``, ``wlock_hold_pin``,
``wlock_hold_cmd``,
``wlock_through_port``
``wlock_adc_errors``,                     unmatched, late, duplicate and flagged responses, timeouts, a DAC
``wlock_dac_stall``                       stall of any length
``wlock_mid_update``, ``wlock_meet``      profile and configuration writes in mid-update, commands meeting
                                          sample events on one channel
``wlock_reset_mid``, ``_small``           a reset in mid-traffic, then an access in the first cycle after it
``wlock_random_1`` to ``_3``,             random configuration, commands, ``hold_i`` and converter faults
``wlock_random_wide``,                    on fixed seeds, every output checked by the scoreboard
``wlock_random_single``
``wlock_acquire``, ``wlock_accuracy``,    the closed-loop targets of the specification, each printing its
``wlock_tracking``, ``wlock_step``,       figure on a ``SUMMARY`` line
``wlock_hold_target``,
``wlock_wl01_range``,
``wlock_wl05_neighbours``,
``wlock_throughput``,
``wlock_apb_waits``
``wlock_wl02_timeout_edge``,              the review findings WL-02 to WL-04
``wlock_wl03_dac_stall``,
``wlock_wl04_hold_stall``
``wlock_cover_gaps``,                     the code table behind a stalled DAC, an event set and cleared in
``wlock_poll_starve``                     one cycle, a window emptied while LOCKED, and a channel polled back
                                          to back that still samples every frame (WS-14)
``wlock_window_next_update``              a larger A in the profile of a LOCKED channel, which empties its
                                          window only at the next update start (FAULT RAIL after the servo
                                          of that update end), the same fault at the arrival after a RESTART,
                                          and a relock after RESTART once A is restored
``wlock_sweep_first_peak``                a sweep of 8,000 codes over one resonance, and one over a resonance
                                          below ``MIN_PEAK`` followed by a full one; the end code and the
                                          peak are recomputed from the samples the block took, by the rule
                                          of the sweep section, and checked on the DAC and in ``PEAK``
``wlock_sweep_falling_start``             a sweep starting 80 codes past the resonance, whose peak is its
                                          first step and which ends at the first step below half of it
``wlock_sweep_two_peaks``                 two resonances in the range, the first at 0.6 of the height of the
                                          second, and the lock taken on the first
``wlock_false_lock_jump``                 the Jump target: the resonance of a LOCKED channel jumped by 330,
                                          -500 and 677 codes, each leaving LOCKED with UNLOCKED and one lock
                                          loss and locking again at the new resonance, by a re-acquisition
                                          for a jump past 7/8 FWHM
``wlock_unlock_on_fault``                 FAULT ADC, FAULT RAIL at an update end and FAULT RAIL at the next
                                          update start, each from LOCKED with UNLOCKED and one lock loss;
                                          HOLD, ``hold_i``, MANUAL and DISABLE from LOCKED with neither
``wlock_lock_lost_at_entry``              two-sample updates with ``LOCK_COUNT`` 3 and a window of 600
                                          codes, and A raised from 32 to 400 while the lock run is 2, so the
                                          update end that enters LOCKED finds the window empty at its update
                                          start. FAULT RAIL with LOCKED, UNLOCKED and FAULT set, one lock
                                          loss, and ``locked_o`` never high
``wlock_count_timing``                    12,000 accesses back to back to the seven counters and ``STATUS``,
                                          in bursts on one register that start the traffic counting for it
                                          (flagged and lost answers, stalls of either port, commands that
                                          discard a request) under random converter faults, with clearing
                                          writes and ``hold_i`` changes between them. Every read must equal
                                          the model's, and the test fails unless each register was read in
                                          or just before the first cycle that shows a count, and a clearing
                                          write came within a cycle of the one that counts
``wlock_lock_then_rail``                  LOCKED entered at an update end whose next update start finds the
                                          window empty, after A was raised from 32 to 400 at a lock run one
                                          short of ``LOCK_COUNT``, with the event register and the lock
                                          losses predicted by the model
``wlock_dac_ready_latency``               a code offered in the cycle after ``pready_o`` of its command from
                                          an idle port, and five codes behind a stall (one on the port, one
                                          in the second register, three in the table) transferred in five
                                          consecutive cycles from the first cycle of ``dac_ready_i`` high.
                                          Two stalls write newer codes of the channels on the port and in
                                          the second register. Then 300 commands run under random ready
                                          (10 to 90 %) and stalls of up to 200 cycles. Every transfer must
                                          equal the model's, and every code written must be transferred
                                          once and in order or replaced while pending, the last one of
                                          each channel transferred
``wlock_acquire_reset_small``             5 channels acquired over the reset sweep range, against the
                                          Acquisition target
``wlock_dac_round_robin``                 five stalls of the DAC port with codes on the port, in the second
                                          register and in the table, in four of them also newer codes of the
                                          port or second-register channel. The port order is checked against
                                          the round-robin rule from the channel last taken, and the codes
                                          must leave in consecutive cycles. The rounds are chosen so that a
                                          search after the port channel, from channel 0 or at the channel
                                          last taken would give another order
``wlock_engine_servo_1``                  the servo operands at their limits, as in the table of section 1
``wlock_engine_extreme_1``                random test with Kp, Ki, the shifts and ``SLEW`` drawn at their
                                          limits now and then
``wlock_engine_*``                        the engine unit test, directed and random on three seeds
``wlock_*_props_*``                       the formal properties as concurrent assertions
``wlock_acquire_long``,                   long runs: 32 channels with sweeps of 2,048 codes, the WL-05 case
``wlock_wl05_neighbours_long``,           with a park move from 20,000 to 0 and a full re-sweep, and 30,000
``wlock_random_long``                     random operations
========================================  ==================================================================

Targets
=======

The targets of the specification were measured by the closed-loop tests,
each with the ring model of the specification's Targets section, on the
final RTL of release 1.3. The two long runs
(``wlock_acquire_long`` and ``wlock_wl05_neighbours_long``) were measured on
the RTL before the register pair, whose DAC port loaded only when empty,
and were not run again. The figures are given below with the make target
that measured them.

===================  ==========================================  ==========================================  ===================================================
Item                 Target                                      Measured                                    Make target
===================  ==========================================  ==========================================  ===================================================
Acquisition          each of 32 channels LOCKED within 32        worst 4.4 updates with sweeps of 256        ``make test TESTS=wlock_acquire``
                     updates of the end of its own sweep         codes, 5.8 with sweeps of 2,048 codes,      ``make test-long TESTS=wlock_acquire_long``
                                                                 4.9 for 5 channels over the reset sweep     ``make test TESTS=wlock_acquire_reset_small``
                                                                 range
Accuracy             mean detuning within FWHM/32 (16 codes),    mean 0.60 codes, worst update 3.6 codes     ``make test TESTS=wlock_accuracy``
                     every update within FWHM/8 (64 codes)
Tracking             no unlock at FWHM/64 (8 codes) per update   no unlock in 30 updates, worst 12.1 codes   ``make test TESTS=wlock_tracking``
Step                 FWHM/4 step back within FWHM/32 in 40       3.6 updates, neighbours stayed LOCKED       ``make test TESTS=wlock_step``
                     updates, neighbours LOCKED
Hold                 no bias change while held, relock without   no change, relocked in 5.0 updates after    ``make test TESTS=wlock_hold_target``
                     a sweep after a move below FWHM/8           a 48-code move
Range                lock and accuracy 128 codes from each end   worst 1.6 codes at 128 and 65,407, 1.0      ``make test TESTS=wlock_wl01_range``
                     and at 32,768                               at 32,768 and 40,000
Neighbours           both neighbours LOCKED through a disable    both LOCKED, worst detuning 21.9 codes      ``make test TESTS=wlock_wl05_neighbours``
                     and re-sweep                                (22.2 in the long run)                      ``make test-long TESTS=wlock_wl05_neighbours_long``
Jump                 past 7/8 FWHM, re-acquisition within        -500 and 677 codes: left after 4.0          ``make test TESTS=wlock_false_lock_jump``
                     ``LOSS_COUNT`` + 1 (5) updates, LOCKED      updates, LOCKED 4.8 updates after the
                     within 32 updates of the new sweep; past    sweep; 330 codes: pulled back, left after
                     FWHM/2 without a sweep, unlock within 10    4.0 updates, LOCKED 8.0 updates later
                     updates, LOCKED within 16 of leaving
Engine throughput    every slot served at ``SLOT_CYCLES`` 16,    1,280 of 1,280 slots, skip counters 0       ``make test TESTS=wlock_throughput``
                     32 channels
APB                  globals without wait states, window         globals 0, window worst 19 wait states      ``make test TESTS=wlock_apb_waits``
                     within 24 cycles under full sample load     over 347 accesses
===================  ==========================================  ==========================================  ===================================================

Formal Proofs
=============

Four units have proofs, run by ``make formal`` and described with their
sizes and times in Marengo-PSN Formal Proofs, section Wavelength-Lock
Controller: every ADC request ends exactly
once (scheduler), one operation per channel in flight (engine), every
window access answered exactly once (register block), and equal kept-sample
counts in the two halves of an update (demodulator). All are unbounded and
pass, and each property also runs as a concurrent assertion in simulation.

Coverage
========

Line and branch coverage of the block's RTL and its counted cover points
are measured by ``make coverage`` with the rest of the project. The figures
below come from the ``make coverage`` of this revision's CI run. The tests
that the run leaves out are listed with their reasons in
``dv/coverage/left_out.txt`` and still run in ``make test``. Of the block's
tests, six 32-channel tests are left out for time, and ``wlock_random_wide``,
``wlock_apb_waits`` and ``wlock_engine_ch64_directed_1`` because every point
they hit in an earlier run was also hit by the tests that stay. The tests
of the default 32-channel and the one-channel builds are left out for the
same reason, which saves those two builds.

================================  ====================  ====================
File                              Lines                 Branches
================================  ====================  ====================
``mpsn_wlock_regs.sv``            206 / 210 (98.1 %)    60 / 62 (96.8 %)
``mpsn_wlock_status.sv``          11 / 11 (100 %)       8 / 8 (100 %)
``mpsn_wlock_sched.sv``           143 / 143 (100 %)     69 / 70 (98.6 %)
``mpsn_wlock_dac.sv``             46 / 46 (100 %)       18 / 18 (100 %)
``mpsn_wlock_engine.sv``          152 / 152 (100 %)     50 / 50 (100 %)
``mpsn_wlock_demod.sv``           13 / 13 (100 %)       22 / 24 (91.7 %)
``mpsn_wlock_servo.sv``           64 / 64 (100 %)       14 / 14 (100 %)
``mpsn_wlock_mode.sv``            138 / 145 (95.2 %)    83 / 86 (96.5 %)
Total                             773 / 784 (98.6 %)    324 / 332 (97.6 %)
================================  ====================  ====================

The cover points are concurrent cover properties in four bind files,
``dv/coverage/mpsn_cover_wlock_*.sv``: every mode transition and command
effect, each fault reason, hold entered from each holdable mode and
released, each converter error case (unmatched, late, duplicate and flagged
responses, timeouts, discards, responses in reset), each skip reason, the
sweep token, a configuration or profile write in mid-update, a window
operation waiting behind events, a window access waiting, and each PSLVERR
case. Of 130 points, the coverage run above hit 129 and waived one. The five
points below were missed by the first run of the block. Three of them are
reached by ``wlock_cover_gaps`` and one by ``wlock_window_next_update``, each
written for them, and one is waived.

======================================  ================================================================
Point                                   State
======================================  ================================================================
``c_wlock_grant_refused``               waived, because a grant cannot find its channel out of QUEUED in
                                        the block (``cover_waivers.txt``); the scheduler's property test
                                        reaches it
``c_wlock_code_replaces_pending``       ``wlock_cover_gaps``: HOLD, RELEASE, HOLD on a channel whose code
                                        waits behind a stalled DAC, and only the last code reaches the DAC
``c_wlock_code_behind_offered``         ``wlock_cover_gaps``: HOLD on the channel whose code is offered on
                                        the stalled port, and the offered code goes first
``c_wlock_event_set_and_clear``         ``wlock_cover_gaps``: a clearing write in the write-back cycle of a
                                        FAULT leaves the bit set, one a cycle later clears it
``c_wlock_window_empty_next_update``    ``wlock_window_next_update``: A raised from 32 to 200 in the profile
                                        of a LOCKED channel whose window is 320 codes wide, so the servo
                                        runs at the update end and the next update start enters FAULT RAIL
======================================  ================================================================

Mutants
=======

The block's 15 rows of the mutant table (M38 to M52, 8 on control lines
and 7 on data lines) were drawn and committed before any of them ran. M38
left the table when the register block's decode was rewritten with a reset,
and M53, of the same unit and class, was drawn in its place. All 15 rows
(M39 to M53) are killed by ``make mutants``, 8 by the engine's directed unit
test and 7 by the register and scheduler property tests and ``wlock_regs``,
as listed in the Marengo-PSN Mutant Table, section Results.

Known Issues
============

Every known weakness of the block's verification is listed below with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Two discarded requests ending in one cycle
     - ``DISCARDED`` then counts the second a cycle later, and later still
       behind further discards. The model keeps this queue, but no test ends
       two discarded requests in one cycle (the scoreboard's closing line
       gives the cycles with a count waiting), so the rule is not compared.
   * - Full-range sweeps of all channels
     - Sweeps over the whole code range on all 32 channels need about 230
       million cycles and were not run.
   * - Waived cover point
     - ``c_wlock_grant_refused`` cannot be reached in the block, because
       a channel is served only with no operation of its own in the engine
       or the event FIFO, so a grant always finds it QUEUED. The scheduler's
       property test reaches it (``cover_waivers.txt``).
   * - Synthesis margin
     - ``make synth-mpsn_wlock`` meets the clock by +18.1 ps on the final
       RTL of release 1.3, as in repeated runs, on a path from the engine's
       delayed context into the code-valid register of the mode stage.
       Synthesis sizes the logic to its own estimate of the layout, and
       changes of the mode stage that do not feed this path have moved this
       report by tens of picoseconds. The layout (``make
       pnr-unit-mpsn_wlock``) keeps +127.2 ps at WC on a path straight
       through the block from ``dac_ready_i`` to ``prdata_o``, and +152.6
       ps on the path of the synthesis report.
   * - Equivalence without the control rule
     - The routed netlist is proved equal with the checker's check for
       glitches on clocks and resets off, so glitches on the block's
       internal reset are not checked by the proof.
