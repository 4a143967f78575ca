===============================================
Marengo-PSN Verification
===============================================

.. sectnum::

Approach
========

The block is verified against the interface specification at three levels:
unit testbenches for the units where faults hide most easily, a top-level
testbench of the controller with four rings of real nodes, and formal and
protocol models for the rules that simulation reaches least. Expected values
come from a transaction-level reference model (``dv/model``) or from a model
inside a unit testbench, both written from the specification without the
RTL. Every testbench computes HEC, CRC-16 and scrambling with functions of
its own, checked against the worked vectors of the specification.

Every test runs in the simulator with assertions on, from a random two-state
start of the design, with a fixed seed and a cycle watchdog, and prints
``TEST PASSED`` or ``TEST FAILED``. A run that ends without that line, with
an error line or with a failed assertion fails. ``make test`` runs every test
of class ``ci`` in ``dv/tests.list`` and closes with the line
``N passed, N failed``. ``make test-long`` runs the long tests.

Testbenches
===========

The testbenches and what they cover are listed below.

==================  ====================  ===========================================================================
Testbench           Tests                 Coverage
==================  ====================  ===========================================================================
``dv/tb``           ``tb_*``              four rings of real nodes with instrument models (ADC, DAC, clear-on-read
                                          status, heater thermal model, TIA gain), link fault model, APB and JTAG
                                          drivers, sequencer access, reference model and exactly-once scoreboard
``dv/unit/node``    ``node_*``            the node against its own transaction model, every decision rule, records,
                                          insertion and drain, broadcast, delineation, bridge timeout, resets
``dv/unit/ring``    ``ring_*``            the ring controller with behavioural nodes, every operation, errors,
                                          late and unserved answers, fail-fast, reset, throughput on 64 nodes
``dv/unit/bridge``  ``bridge_*``          the instrument bridge with a stoppable instrument clock and both resets
``dv/unit/txrx``    ``txrx_*``            transmitter to receiver through a corrupting ring, recovery manager
``dv/unit/delin``   ``delin_*``           delineation from HUNT, garbage, slips, lock moves and non-default ALPHA, DELTA
``dv/unit/apb``     ``apb_*``             APB decode, descriptors, completion FIFO and reservation, CSR block
``dv/unit/tap``     ``tap_*``             TAP state machine, PACKET register, crossings, core and TAP resets
``dv/unit/seq``     ``seq_*``             sequencer list, fences, skips, abort, completion queue, reduced build
``dv/unit/common``  ``fifo_*`` and more   FIFO, handshake crossing and RAM wrappers
``dv/formal/sim``   ``*_props_*``         the formal properties restated as concurrent assertions
==================  ====================  ===========================================================================

Invariants
==========

The three invariants of the requirements are checked as follows.

=====================================================  ====================================================================
Invariant                                              Check
=====================================================  ====================================================================
every request completes exactly once                   scoreboard per host and ticket in the top-level and ring testbenches
no instrument write lost or applied twice, and no      instrument write logs consumed by completions, leftovers fail the
compare-and-write over an intervening update           test, and compare-and-writes checked against the log order
a quarantined tag is never matched                     every completion matched to a FINAL of its own phase at the receive
                                                       port, the tag table's formal proof, and the engine's assertions
=====================================================  ====================================================================

Cover Points
============

The test plan's cover points and the tests aimed at each are listed below.
Several of these tests fail when their case is not reached, but no target
counts the cover points yet, and the concurrent cover statements in the RTL
are not counted either.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Cover point
     - Tests
   * - every node decision rule 1 to 9 and every broadcast rule
     - ``node_records``, ``node_bcast``, ``node_m3_record_match`` to
       ``node_m7_sync_pending``
   * - every completion code
     - ``tb_directed``, ``ring_ops_1``, ``ring_unsync_1``, ``tb_tap_ops``
   * - each reset alone in mid-traffic, access in the first cycle after it
     - ``tb_reset_core``, ``tb_reset_node``, ``tb_reset_inst``,
       ``tb_tap_reset``, ``node_reset``, ``bridge_random_1``, ``apb_1``,
       ``seq_1``, ``errlog_1``
   * - lock move after a byte slip, loss of SYNC after ALPHA bad headers
     - ``delin_1``, ``node_delin``, ``node_false_phase``, ``delin_props_1``
   * - insertion, drain and insertion limit under full ring load
     - ``node_insert``, ``node_pass_final_1``
   * - bridge timeout at every phase of the handshake
     - ``bridge_random_1``, ``node_bridge``, ``node_inst_reset_sweep``
   * - a response just after its tag timed out and was retried
     - ``tb_late_response``, ``ring_late_1``, ``ring_m8_send_at_end``
   * - corruption inside the CRC bytes
     - ``tb_crc_corrupt``, ``ring_errors_1``
   * - both hosts running read-modify-write on one register
     - ``tb_tap_rmw``, ``ring_shared_rmw_1``
   * - a ring resynchronizing while the other three carry traffic
     - ``tb_delin``, ``tb_ring_down_isolation``
   * - a broadcast where one node never answers
     - ``tb_bcast_silent``, ``ring_bcast_absent_1``, ``ring_bcast_short_1``

Targets
=======

The targets of the requirements, the figures measured and the make target
that measured each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Target
     - Measured
     - Make target
   * - 20 M acknowledged writes/s per ring, 64-node ring
     - 21.3 to 21.6 M/s on each of four loaded rings (85.8 M/s together),
       21.0 to 22.6 M/s with one ring loaded at a time
     - ``make test-long TESTS="tb_throughput tb_throughput_single"``
   * - every transaction ends once at one corrupted byte in 10,000, within
       its budget plus two round trips
     - passed
     - ``make test TESTS=tb_errors``
   * - back in SYNC within DELTA+1 packet times (112 bytes)
     - controller 90 to 103 bytes, nodes 96 bytes, delineator alone at most
       109 bytes
     - ``make test TESTS="tb_delin node_delin delin_1"``
   * - poll timeout no earlier than programmed and at most one interval late
     - 0.27 to 0.97 ticks late
     - ``make test TESTS=tb_poll_timeout``

The throughput driver retries a refused write at its ring's next turn and
reads every completion as it arrives, as firmware feeding four rings would.

Known Issues
============

Every failing test, missed target and known weakness is listed below with
its reason. No registered test fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Two errors that cancel in the CRC-16
     - A node corrects the CRC-16 of a rewritten payload by the CRC of the
       change, so the syndrome of an error in a request is carried into its
       response. A second error of the same value in the same byte of the
       response cancels it, and the response passes its check with a
       payload the node did not intend. At one corrupted byte in 10,000 this
       is about 3e-10 a packet, the same order as the undetected rate of any
       CRC-16 at that error rate. No test shows it.
   * - Fault log at the top level
     - No top-level test compares ``FAULT_HEAD`` and ``FAULT_OVERFLOW``
       with the reference model. The log is checked by its unit test and by
       assertions, and the causes ``NOT_SENT`` and ``NO_RECORD`` were not
       seen at the top level.
   * - Layout of the whole controller
     - The controller is laid out unit by unit. Its top-level glue and the
       links between units are timed only by the unit budgets of the SDC.
   * - Timing margin
     - Full-size synthesis leaves the controller about 130 ps at the slow
       corner, in the engine's tag-table start and admission paths. The unit
       layouts close, but the margin of those paths after a full layout is
       not known.
   * - Protocol model sizes
     - The message model runs with one node, one tag per host and small
       sequence numbers, in three configurations. Finding M-4 (a node that
       misses a whole cycle of broadcast numbers) needs two nodes and is
       covered by reasoning and the periodic resynchronization test only.
   * - TAP ticket reuse
     - A TAP ticket can repeat while an older TAP request with the same
       ticket is outstanding after 256 later TAP requests. The APB slave and
       the sequencer never reuse one.
   * - Crossing assumptions
     - The bridge relies on reset skew below one core cycle and on a
       maximum delay of one core cycle on its request and result words.
       The constraints declare the clocks asynchronous but do not yet carry
       those maximum delays.
   * - Single seeds
     - Most tests run one fixed seed in ``make test``. Other seeds were run
       by hand for the node, ring and bridge tests only.
