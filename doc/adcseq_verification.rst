=============================================================
Marengo-PSN Monitor-Converter Sequencer Verification
=============================================================

.. sectnum::

Testbench
=========

The top-level testbench ``mpsn_adcseq_tb`` (``dv/adcseq/tb``) places
``mpsn_adcseq`` between behavioral models of its converters, multiplexers
and analog sources, a lock client that makes requests as the
wavelength-lock controller does, and a sink that records the safety
samples. The default top builds the default size. Two further tops build
the smallest size (one converter, one channel, one laser, ``LockDepth`` 2,
``mpsn_adcseq_tb_small``) and the largest (eight converters, 64 channels,
64 lasers, ``AdcW`` 16, ``MuxW`` 6, ``mpsn_adcseq_tb_large``). A test is
selected by ``+TEST``. Every DUT starts from a random two-state value drawn
from the test seed, the first failed check ends the run, and a cycle
watchdog ends a stalled one. Every test ends by clearing both RUN bits and
waiting until every owed response and sample has been compared and
``STATUS.IDLE`` reads 1, so a lost result fails the test. The API of the
testbench is described in ``dv/adcseq/tb/README.rst``.

The models are listed below.

=============  =================================================================================
Model          Behaviour
=============  =================================================================================
Converter      conversion time, noise, offset and gain error, and faults switched by the test:
               a stop with no end of conversion, a late end after an abort, an ignored abort,
               an early end and spurious ends before and inside the window
Multiplexer    a sample taken before its settling time has passed since the select changed
               reads a blend of the old and new inputs
Sources        ring monitor photodiodes and laser power and current, each a slowly moving
               value
Lock client    at most one request a channel outstanding, any rate, valid held until the
               transfer, a new request of a channel after its own timeout, tags made as the
               wavelength-lock controller makes them
Safety sink    records every sample of the safety stream
=============  =================================================================================

Reference Model and Scoreboard
==============================

The transaction-level reference model ``mpsn_adcseq_model_pkg``
(``dv/adcseq/model``) was written from the specification without the RTL. It
keeps its own copies of the registers, routes, calibration entries and scan
list, predicts every register read with its error and wait states, and
predicts every lock response and safety sample with its data, computing the
mean of the samples that the converter model produced for the job and the
calibration formula bit for bit. It follows each converter's window, quiet
period and failure count from the converter port, and predicts every event
and counter.

The scoreboard ``mpsn_adcseq_sb`` checks every transaction of both client
ports, and fails a request that gets no response or two and a sample that
was not owed. At the converter ports it checks that no start comes during a
conversion or a quiet period, that settling follows a select change, that
an abort comes in cycle s + w_max + 1 and that the select holds through the
job. It checks the lock latency and scan bounds of the specification for
every response and scan entry, and the result pipeline bounds for every
result of a converter (section Result Pipeline Bounds).

Where the specification leaves timing free, the model works with windows of
allowed cycles. Where a decision cannot be seen at the ports, such as a
request meeting its converter's take of the same channel's job, it keeps
both outcomes until a later result settles it. Counter and event reads and
``irq_o`` are compared 8 cycles late, because some causes are known only
once their result leaves.

Result Pipeline Bounds
----------------------

Every result that a converter places in its result register must reach its
client port within ``NumConv`` + 11 cycles of its end or abort. A result of
an end of conversion, good or with the error flag, is alone when no other
result waits in the cycle of its end, and it must then reach its port
within 10 cycles. A result that ends while another waits, and the error
result of an abort, are held to ``NumConv`` + 11 only. Host calibration
reads do not make a result crowded, because the pipeline reads the table
first.

The results that count as waiting are listed below. Each waits until it
leaves on its port.

===================================  =======================================================
Result                               Waits from
===================================  =======================================================
result of an end of conversion       the cycle of the end
error result of an abort             cycle s + w_max, the cycle before the abort
error response of the intake         the cycle in which the request is decided
error sample of a scan entry         the earliest start of its pass
job at a FAILED converter            while the converter is FAILED, and for ``NumConv`` + 14
                                     cycles after its CONV_RESTART
===================================  =======================================================

An abort's error result waits from the last cycle of the window, as the
specification's Failures section places it in the result register then, so
it can go ahead of a result that ended in that cycle. Scan error entries
and jobs at a FAILED converter enter the pipeline at cycles that the ports
do not show, so they count from the earliest cycle possible. The scoreboard
counts the results checked under each bound and prints them in a
``SUMMARY adcseq result bounds`` line. ``adcseq_target_pipeline`` fails when
fewer than 100 results were checked alone.

Second Calibration Formula
==========================

A second implementation of the formula of the specification (section
Calibration Entries), ``cal_ref`` in
``dv/adcseq/tb/mpsn_adcseq_cal_ref.svh``, was written from the
specification before the model's code was read. It works on the raw fields
of the entry, splits the gain into its integer part and its 14-bit
fraction, builds the fraction's product by doubling and adding, and takes
the floor with divisions of non-negative values only. It returns the sample
and whether it was clamped.

The calibration watch of the testbench takes the mean of each job from the
converter port, rounded half up as the specification requires, and the
calibration entries from the accepted APB writes. While it is on, every
good lock response and safety sample is compared with ``cal_ref`` of its
job's mean, every job mean must reach a client port, and ``CLAMPS`` must
count the samples that ``cal_ref`` clamps. It needs converters without
faults and no reset while on.

Tests
=====

The top-level tests are listed below. Each runs in ``make test`` and prints
its figures in ``SUMMARY`` lines.

==========================================  ====================================================================
Tests                                       Check
==========================================  ====================================================================
``adcseq_smoke_*`` (9)                      one lock request and one scan pass at each size, three seeds
``adcseq_random_*`` (15)                    random lock traffic, scan passes, converter faults, RUN changes,
                                            a reset in mid-traffic and calibration reads, at each size, three
                                            seeds of the balanced traffic and two of the error-heavy traffic
``adcseq_lock_refusals``                    each refusal of the intake, in order
``adcseq_lock_replace``                     a request of a queued channel, with the replaced tag answered
                                            with an error
``adcseq_scan_errors``                      every error class of a scan entry
``adcseq_early_end``                        early end
``adcseq_timeout_abort``                    no end by w_max, abort and error result
``adcseq_quiet_end``                        end during a quiet period
``adcseq_idle_end``                         end with no conversion in progress
``adcseq_fail_limit``                       FAILED at ``FAIL_LIMIT``, drain and CONV_RESTART
``adcseq_failed_safety_first``              a FAILED converter's safety job ahead of every lock job queued
                                            with it, though fewer than ``LOCK_SHARE`` lock jobs have gone
                                            since its last safety job, errors of both kinds, no start while
                                            FAILED and good samples after CONV_RESTART, on three converters
``adcseq_cal_parity``                       calibration entry with bad parity
``adcseq_overrun``                          a late pass, OVERRUN and the next pass after it
``adcseq_clamp``                            clamps at both ends
``adcseq_apb_refusals``                     every refusal of section Access
``adcseq_run_stop``                         ``CTRL.RUN`` cleared with jobs queued, converting and in the pipeline
``adcseq_scan_stop``                        ``SCAN_CTRL.RUN`` cleared in mid-pass, and a restart from the
                                            first entry
``adcseq_as01_scan_grouped``                AS-01, list in laser order with routes grouped by converter
``adcseq_as02_cal_reads``                   AS-02, host calibration reads under full result load
``adcseq_as03_stopped_conv``                AS-03, a stopped converter with the client timing out faster than
                                            the converter fails
``adcseq_as04_late_ends``                   AS-04, late ends after aborts, ignored aborts and spurious ends
``adcseq_as05_cal_extremes``                AS-05, calibration extremes at ``AdcW`` 16, also against the second
                                            formula
``adcseq_reset_mid``                        a reset in mid-traffic
``adcseq_reset_first``                      an APB access and a lock request in the first cycle after reset
``adcseq_target_*`` (8)                     the targets of section Targets, ``adcseq_target_calibration``
                                            also against the second formula
``adcseq_cal_formulas``                     the model's formula against the second formula at 144 corners,
                                            every gain on and one code beside a rounding step and 200,000
                                            random points, then 192 sources on corners and rounding steps
                                            through the block at ``AdcW`` 16
``adcseq_system``                           the system test of section System Test
``adcseq_conv_1``, ``_2``                   converter controller unit testbench
``adcseq_*_props_*`` (5)                    concurrent forms of the proved properties (section Formal Proofs)
==========================================  ====================================================================

Random Tests
------------

A random test runs 4,000 rounds (``+COUNT``), each a step drawn at random:
a wait, register reads and writes, refused accesses, calibration reads, a
fault of one converter, a pause of ``CTRL.RUN`` or ``SCAN_CTRL.RUN``, a
restart of the FAILED converters, a new configuration, or a burst of lock
requests. One reset comes in mid-traffic. The traffic is balanced by
default and error-heavy with ``+ERRORS=heavy``. Both take the same steps
with the same chances, and differ only in the choices below.

Error results leave at once, while a good result waits for its
conversions, so the balanced traffic keeps the error cases rare enough that
most results are good samples:

* A fault round draws a fault with the chance ``NumConv`` / 4, and always at
  four converters or more, so each converter meets about as many faults at
  every size.
* A chance of a fault on each conversion (1 or 2 %) is drawn only with
  ``FAIL_LIMIT`` 3 or more. FAILED comes mostly from a stop of
  ``FAIL_LIMIT`` to ``FAIL_LIMIT`` + 2 conversions.
* A FAILED converter is restarted once a wait of 20 to 200 cycles from its
  entry has run out, or of 2 to 20 cycles while the scan period is zero. A
  waiting round ends early for the restart, and other rounds finish first.
* Spurious ends between conversions come at a rate at which about one in
  eight quiet periods meets one.
* A lock channel requests on its own only when its route and calibration
  entry are good, and at least one such channel does. Other channels request
  in bursts of one to six requests, and on their own in one traffic draw of
  32. ``EVENTS`` is cleared eight times in a row after each burst, so that a
  clear meets the setting of an event although errors are rare.
* Seven scan lists in eight take only sources that give good samples, and
  only such lists get a short or zero scan period.

The error-heavy traffic makes the choices below instead:

* Every fault round draws a fault. It is a fault of one to three
  conversions of a random kind, a chance of 0 to 6 % of a fault on each
  conversion at every ``FAIL_LIMIT``, spurious ends between conversions at
  up to 200 in 100,000 cycles, a stop of 2 to 8 conversions, a single
  spurious end or an ignored abort.
* A FAILED converter has no restart wait. It stays FAILED until a restart
  round (8 % of the rounds) or a new configuration.
* Every scan list takes any laser and kind, with a laser that is not
  present in one entry in five at sizes below 64 lasers, and any list can
  get a short or zero scan period. A missing laser in one entry in twenty
  would leave most lists at the smallest size without an error entry.
* A channel whose requests end with errors requests on its own in one
  traffic draw of two, and the client timeout is short (200 to 1,200
  cycles) in one draw of three instead of four.

At its end a random test drains the block and prints the good and error
results of both ports, the conversions that took each fault kind, the
spurious ends driven and the counts of FAILED entries, restarts, RUN changes
and resets. It fails if a conversion never took one of the five fault kinds,
no spurious end was driven, no converter entered FAILED, no FAILED
converter was restarted, ``CTRL.RUN`` never changed or the reset never came.
An error-heavy run also prints the longest time that a converter stayed
FAILED while the rounds ran and the samples taken from lists with error
entries at a zero scan period. It fails if no converter stayed FAILED for
2,000 cycles or more, or if no such list gave at a zero period the samples
of two whole passes, one after the other.

The results of the balanced tests are listed below, measured by ``make
test`` with the fifteen random test names in ``TESTS`` and ``JOBS=1``. The
times are wall-clock times in the simulator on a shared machine, and the
lock results include the responses to requests that the client had dropped.

=========================  ========  ============  ======  ==============  ======  ======  ========
Test                       Time (s)  Lock results  Good    Safety samples  Good    FAILED  Restarts
=========================  ========  ============  ======  ==============  ======  ======  ========
``adcseq_random_small_1``  5.7       1,819         76.7 %  1,603           86.5 %  39      39
``adcseq_random_small_2``  4.1       1,284         80.1 %  923             85.2 %  25      24
``adcseq_random_small_3``  5.2       1,264         66.0 %  817             92.0 %  13      13
``adcseq_random_1``        5.9       11,673        82.8 %  3,310           90.0 %  60      60
``adcseq_random_2``        6.0       13,859        73.9 %  2,473           88.5 %  66      64
``adcseq_random_3``        7.0       11,450        79.2 %  2,287           88.1 %  62      61
``adcseq_random_large_1``  10.7      19,701        81.2 %  7,649           91.1 %  72      71
``adcseq_random_large_2``  9.0       20,568        82.2 %  6,671           92.5 %  53      53
``adcseq_random_large_3``  11.1      22,337        77.1 %  6,027           86.7 %  73      73
=========================  ========  ============  ======  ==============  ======  ======  ========

The results of the error-heavy tests, measured in the same run, are listed
below. The longest FAILED time counts the cycles from entry to restart or
to the end of the rounds, and the passes are the most whole passes' worth
of samples that one list with error entries gave at a zero period.

===============================  ========  ============  ======  ==============  ======  ======  ========  ========  ======
Test                             Time (s)  Lock results  Good    Safety samples  Good    FAILED  Restarts  Longest   Passes
                                                                                                           FAILED
===============================  ========  ============  ======  ==============  ======  ======  ========  ========  ======
``adcseq_random_heavy_small_1``  8.9       4,027         19.0 %  8,148           6.9 %   45      45        5,521     868
``adcseq_random_heavy_small_2``  5.4       2,524         23.9 %  1,988           13.8 %  45      45        3,620     88
``adcseq_random_heavy_1``        8.7       20,356        45.5 %  2,970           55.8 %  117     116       5,313     10
``adcseq_random_heavy_2``        8.6       16,183        42.9 %  10,399          11.7 %  127     125       5,938     3,878
``adcseq_random_heavy_large_1``  11.0      26,854        64.6 %  6,281           68.8 %  75      75        5,599     10
``adcseq_random_heavy_large_2``  13.5      23,420        64.6 %  8,404           73.8 %  54      54        4,223     31
===============================  ========  ============  ======  ==============  ======  ======  ========  ========  ======

System Test
===========

``adcseq_system`` (``dv/adcseq/sys``) connects the wavelength-lock
controller, the sequencer and the safety monitor, the sequencer's lock
ports straight to the controller's ADC ports and its safety stream straight
to the monitor's sample port. Behind the sequencer's three converters sit
multiplexer and converter models, a ring model whose monitor power is a
Lorentzian of the heater code, and laser models of power and bias current.
The test programs the three blocks through their APB ports. All four
channels reach LOCKED and the six lasers run ON with no fault. Converter 2
is then stopped. It enters FAILED, its channel 3 enters FAULT with reason
ADC, and lasers 4 and 5, which are scanned only on it, enter FAULT with
NO_SAMPLE alone, while channels 0 to 2 stay LOCKED and lasers 0 to 3 stay
ON for three more sample timeout periods. Every lock request is answered
exactly once. The checks use only the three specifications.

Formal Proofs
=============

The proofs are run by ``make formal`` and described in
``dv/formal/README.rst``. Each property is also written as concurrent SVA
and runs in the simulator under ``make test``. The tasks are listed below.

====================  ========================  ==============================================================
Task                  Unit                      Property
====================  ========================  ==============================================================
adcseq_conv           converter controller      one conversion in flight, no start in quiet or FAILED, abort
                                                at its cycle, no result overwritten, every result of a taken
                                                job, at most ``LOCK_SHARE`` lock jobs taken while a safety
                                                job waits (unbounded)
adcseq_conv_wait      converter controller      a waiting safety job taken within 93 cycles at the proof's
                                                configuration (unbounded)
adcseq_cal_conv1      result pipeline           every popped result leaves exactly once, on its port, within
adcseq_cal_conv2                                7 cycles, and a waiting result is picked within ``NumConv`` + 1
                                                cycles, at one and two converters (unbounded)
adcseq_regs           register block            no refused access changes a register, and every access
                                                answers within its bound (unbounded)
adcseq_lock_chan2     lock intake               every transferred request leaves exactly once, as a taken job
adcseq_lock_chan3                               or an error result with its own tag, a replaced request with
                                                the replaced tag, at most one queued job a channel, and ready
                                                low only as the specification allows, at two and three
                                                channels
adcseq_scan           scan                      every dispatched entry leaves exactly once, in list order for
adcseq_scan_len4                                each converter, and passes never overlap, over the whole list
                                                and over lengths up to 4
====================  ========================  ==============================================================

Each task has a cover task that reaches the proved events. The sizes,
engines, depths and times are given in ``dv/formal/README.rst``.

Coverage and Mutants
====================

``make coverage`` measures the sequencer's RTL at 100.0 % of its lines and
100.0 % of its branches over the CI tests, with 11 points excluded in
``dv/coverage/exclusions.txt``, each with its reason (the body of a constant
function run only at elaboration, and the return arms of a function that
the coverage simulator does not count). The slower random seeds, the
error-heavy random tests and one property test seed are left out of the
coverage run for time, and the smoke tests of the smallest build because
every point they hit is hit by the tests that stay, as
``dv/coverage/left_out.txt`` lists, and still run in ``make test``. Every one
of the 82 cover points of the bind files ``dv/coverage/mpsn_cover_adcseq_*``
is hit: job kinds, every error case, the choices of the job choice rule and
of the round robin, replacement, OVERRUN, FAILED and restart, both clamp
ends and parity errors of both tables among them.

The 15 mutant rows M69 to M83 are described in ``dv/mutants/README.rst``. 13
are killed by tests, and M77 and M82 survive every test and are proved
equivalent to the unchanged RTL.

Targets
=======

The targets of the specification (section Budgets and Targets) and the
figures measured are listed in the README, each with the make target that
measured it.

Known Issues
============

Every known weakness of the block's verification is listed below with its
reason.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Undetectable ends
     - An end of conversion that falls inside a window without belonging
       to that conversion is taken as its result, as the specification
       states. ``adcseq_as04_late_ends`` meets one such case and counts it.
   * - Job choice checked one way
     - The scoreboard checks that a safety job is taken while a lock job
       waits and the share is not used up, but not the converse, because
       the safety slot cannot be seen at the ports. Starvation of the
       safety jobs shows in the scan bound, which is checked for every
       entry.
   * - Safety first at FAILED
     - ``adcseq_failed_safety_first`` checks the order for the jobs that
       wait together in the cycle in which the converter enters FAILED.
       The cycle in which a later scan entry reaches the slot is not seen
       at the ports, so the order of the jobs that meet afterwards, while
       the converter stays FAILED, is proved on the converter controller
       (adcseq_conv) but not checked at the top level. The test takes the
       scan bound as the latest cycle in which a pass's entry enters an
       empty slot, and takes a converter's results to leave the result
       pipeline in the order in which it picks them.
   * - Results alone counted wide
     - Scan error entries count as waiting from the earliest start of their
       pass, and every job at a FAILED converter as an error result, so some
       results that were alone are held to ``NumConv`` + 11 only.
   * - Scan passes after a stop
     - After a scan stop with entries possibly left in slots, the next pass
       is marked uncertain, its OVERRUN range widens and the scan bound is
       not checked for it.
   * - Error cases held back in the random tests
     - So that most results are good samples, the balanced random tests
       restart a FAILED converter a few hundred cycles at most after it
       enters FAILED, give a short or zero scan period only to lists
       without error entries, and draw no fault chance per conversion below
       ``FAIL_LIMIT`` 3 (section Random Tests). The error-heavy rows
       ``adcseq_random_heavy_*`` reach these cases with two seeds at each
       size. Their FAILED converters are still restarted by the restart
       rounds and new configurations, so the longest FAILED stretch met
       under traffic is 3,620 to 5,938 cycles, and a converter left FAILED
       for the rest of a run is not met. Both traffics write ``FAIL_LIMIT``
       as 0 (which acts as 1) or 2 to 8, never as 1 or above 8. The
       balanced tests give 66.0 to 80.1 % good lock results and 85.2 to
       92.0 % good safety samples at the smallest size, and 73.9 to 82.8 %
       and 86.7 to 92.5 % at the other sizes (``make test``, balanced rows
       of section Random Tests).
   * - Second formula at one size
     - The second formula and the calibration watch run only in
       ``adcseq_cal_formulas``, ``adcseq_as05_cal_extremes`` and
       ``adcseq_target_calibration``, all at ``AdcW`` 16. The other tests
       compare samples with the model's formula alone. Both formulas were
       written from the same section of the specification, so a misreading
       shared by both would not be seen, except for the rounding on and
       beside a rounding step, which is also checked against the plain
       product.
   * - Random test at other sizes
     - The random test's client timeout is drawn from 200 to 1,200 cycles
       or is 50,000. At sizes other than the three of the test list it can
       be shorter than the time the model needs to settle a channel's race
       (section Model Limits of the testbench's README). In random runs made
       once at four sizes outside the list, with tops that are not kept,
       one run at three converters, five channels and seven lasers stopped
       on that limit of the scoreboard, and no run found a mismatch of the
       RTL.
   * - First edge after a power-on reset
     - The scoreboard and the safety sink skip the first clock edge of a
       run, because the block's random start values are cleared by its
       reset only at that edge in the simulator.
