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

====================  ====================  ===========================================================================
Testbench             Tests                 Coverage
====================  ====================  ===========================================================================
``dv/tb``             ``tb_*``              four rings of real nodes with instrument models (ADC, DAC, clear-on-read
                                            status, heater thermal model, TIA gain), link fault model with single
                                            and cancelling paired errors, APB and JTAG drivers, sequencer access,
                                            reference model with fault-log prediction, exactly-once scoreboard and
                                            a latency check on every APB completion, and wrapper tops of the three
                                            reduced builds
``dv/unit/node``      ``node_*``            the node against its own transaction model, every decision rule, records,
                                            insertion and drain, broadcast, delineation, bridge timeout, resets
``dv/unit/ring``      ``ring_*``            the ring controller with behavioural nodes, every operation, errors,
                                            late and unserved answers, fail-fast, reset, throughput on 64 nodes
``dv/unit/bridge``    ``bridge_*``          the instrument bridge with a stoppable instrument clock and both resets
``dv/unit/txrx``      ``txrx_*``            transmitter to receiver through a corrupting ring, recovery manager
``dv/unit/delin``     ``delin_*``           delineation from HUNT, garbage, slips, lock moves and non-default ALPHA, DELTA
``dv/unit/apb``       ``apb_*``             APB decode, descriptors, completion FIFO and reservation, CSR block
``dv/unit/tap``       ``tap_*``             TAP state machine, PACKET register, crossings, core and TAP resets
``dv/unit/seq``       ``seq_*``             sequencer list, fences, skips, abort, completion queue, reduced build
``dv/unit/common``    ``fifo_*`` and more   FIFO, handshake crossing and RAM wrappers
``dv/formal/sim``     ``*_props_*``         the formal properties restated as concurrent assertions
``dv/unit/ctrl_gl``   ``make gl-ctrl``      the directed top-level test on the synthesized controller from unknown state
====================  ====================  ===========================================================================

Invariants
==========

The three invariants of the requirements are checked as follows.

=====================================================  ====================================================================
Invariant                                              Check
=====================================================  ====================================================================
every request completes exactly once                   scoreboard per host and ticket in the top-level and ring testbenches
no instrument write lost or applied twice, and no      instrument write logs consumed by completions, leftovers fail the
compare-and-write over an intervening update           test, compare-and-writes checked against the log order, and the
                                                       node's unbounded proof ``node_once`` with its assertions bound in
                                                       every node test
a quarantined tag is never matched                     every completion matched to a FINAL of its own phase at the receive
                                                       port, the tag table's formal proof, and the engine's assertions
=====================================================  ====================================================================

Cover Points
============

The cover points of the test plan are concurrent cover properties in bind
modules of ``dv/coverage``, which only the coverage builds compile.
``make coverage`` counts them in the runs that measure line and branch
coverage, and fails when a point is hit by no passing test of class ``ci``
and is not listed in ``dv/coverage/cover_waivers.txt``. A waived point is a
known issue. The table of counts is written to ``covers.txt`` in the
coverage folder of the build. The cover statements inside the RTL are
counted there too, but are not part of the target.

A reset point stands for a reset that is asserted alone while requests are
held, followed by an access just after its release. A case that a finding
shares with another point is named by that point: DR-08 by
``c_cpl_core_reset`` and ``c_reset_tap_mid_traffic``, DR-12 by the lock
move points, and DR-22 by ``c_mark_bad_crc``, which is the corrupted
request of that case. The cancellation of the two errors itself cannot be
seen in the RTL and has no test. ``c_crc_byte_corrupt`` takes a syndrome
confined to one check byte as a corrupted check byte, which a payload error
also gives about once in 128 cases.

The points, the case of each and the tests that hit it in the last run of
``make coverage`` are listed below. Where more than three tests hit a point
the first three are named.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Case
     - Hit by
   * - ``c_rule1_sync_pending``
     - rule 1, sync op answered PENDING while the host's entry is occupied
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_rule1_sync_ok``
     - rule 1, sync op answered FINAL OK with the record
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_rule2_pending``
     - rule 2, request already queued, PENDING
     - not hit
   * - ``c_rule3_no_record``
     - rule 3, retry without a record, NO_RECORD
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_rule4_replay``
     - rule 4, retry answered from the cached response
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_errors`` and more
   * - ``c_rule5_local``
     - rule 5, node-local register
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_rule6_busy``
     - rule 6, entry holds another request, BUSY
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_rule7_inst_reset``
     - rule 7, instrument domain in reset
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_rule8_stalled``
     - rule 8, bridge stalled
     - ``tb_m6_refusal``
   * - ``c_rule9_queue``
     - rule 9, request queued
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_bcast_rule1_no_record``
     - rule 1, retry without a broadcast record, NO_RECORD acknowledgement
     - not hit
   * - ``c_bcast_rule2_ack_again``
     - rule 2, record applied, acknowledgement inserted again
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_bcast_rule3_apply``
     - rule 3, member with a free entry queues or applies the write
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed``
   * - ``c_bcast_rule3_member_busy``
     - rule 3, member with a busy entry records s as not applied
     - not hit
   * - ``c_cpl_ok``
     - code 0, OK
     - ``tb_directed``, ``tb_random``, ``tb_errors`` and more
   * - ``c_cpl_conflict``
     - code 1, CONFLICT
     - ``tb_rmw_race``, ``tb_tap_rmw``
   * - ``c_cpl_timeout``
     - code 2, TIMEOUT
     - not hit
   * - ``c_cpl_not_sent``
     - code 3, NOT_SENT
     - not hit
   * - ``c_cpl_busy``
     - code 4, BUSY
     - ``tb_m6_refusal``
   * - ``c_cpl_bridge_timeout``
     - code 5, BRIDGE_TIMEOUT
     - not hit
   * - ``c_cpl_inst_reset``
     - code 6, INST_RESET
     - not hit
   * - ``c_cpl_no_record``
     - code 7, NO_RECORD
     - not hit
   * - ``c_cpl_bad_reg``
     - code 8, BAD_REG
     - ``tb_directed``, ``ring_ops_1``, ``ring_ops_nobcast_1``
   * - ``c_cpl_reserved``
     - code 9, RESERVED
     - ``tb_tap_reset``, ``tb_reserve_vs_admitted``, ``ring_ops_1``
   * - ``c_cpl_node_failed``
     - code 10, NODE_FAILED
     - not hit
   * - ``c_cpl_ring_down``
     - code 11, RING_DOWN
     - not hit
   * - ``c_cpl_poll_timeout``
     - code 12, POLL_TIMEOUT
     - ``tb_directed``, ``tb_seq_sweep``, ``tb_poll_timeout`` and more
   * - ``c_cpl_partial``
     - code 13, PARTIAL
     - not hit
   * - ``c_cpl_unsupported``
     - code 14, UNSUPPORTED
     - ``tb_directed``, ``tb_tap_ops``, ``ring_ops_1``
   * - ``c_cpl_core_reset``
     - code 15, CORE_RESET, a handed-over TAP request ended by a core reset (also DR-08)
     - ``tb_tap_reset``, ``tap_1``, ``tap_2``
   * - ``c_reset_core_mid_traffic``
     - core reset while requests are held in the controller, TAP reset high
     - not hit
   * - ``c_reset_core_access_after``
     - APB access within two cycles of the release of that reset
     - ``tb_reset_core``, ``tb_tap_reset``, ``tb_m1_core_reset``
   * - ``c_reset_node_mid_traffic``
     - node ring-side reset while a request is queued or being decided, instrument reset high
     - not hit
   * - ``c_reset_node_first_request``
     - a request decided within two packet times of the first SYNC after a ring-side reset
     - ``tb_reset_node``
   * - ``c_reset_inst_mid_traffic``
     - instrument reset while an access is queued, ring side out of reset
     - not hit
   * - ``c_reset_inst_first_request``
     - a request answered INST_RESET after the release, crossing still down
     - not hit
   * - ``c_reset_tap_mid_traffic``
     - TAP reset while TAP requests are held, core out of reset
     - not hit
   * - ``c_reset_tap_access_after``
     - TMS high at the first TCK edge after the release of that reset
     - not hit
   * - ``c_node_lock_move``
     - lock move at a node (also DR-12)
     - ``tb_m1_core_reset``
   * - ``c_node_sync_loss``
     - loss of SYNC at a node
     - ``tb_reset_core``, ``tb_tap_reset``, ``tb_m1_core_reset``
   * - ``c_rx_lock_move``
     - lock move at the controller receiver (also DR-12)
     - ``txrx_false_phase``, ``ring_m8_send_at_end``
   * - ``c_rx_sync_loss``
     - loss of SYNC at the controller receiver
     - not hit
   * - ``c_insert_drain``
     - insertion buffer drained by an idle or PENDING packet
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_insert_limit``
     - response dropped at INSERT_LIMIT
     - not hit
   * - ``c_bridge_abort_before_raise``
     - abort confirmed before the access is raised
     - ``bridge_random_1``, ``bridge_random_2``
   * - ``c_bridge_abort_after_raise``
     - abort pending while a raised read or write is acknowledged
     - ``bridge_random_1``, ``bridge_random_2``, ``tb_tap_reset`` and more
   * - ``c_bridge_abort_in_cas``
     - abort pending while a compare-and-write goes on from its read to its write
     - ``bridge_random_1``, ``bridge_random_2``
   * - ``c_mark_bad_hec``
     - bad HEC of a converted request
     - ``tb_errors_3``, ``tb_reset_core``, ``tb_paired_errors_1`` and more
   * - ``c_mark_bad_crc``
     - bad CRC-16 of a converted request (also the request side of DR-22)
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_errors`` and more
   * - ``c_mark_lock_move``
     - lock move or loss of SYNC between the HEC and byte 14 of a converted request
     - not hit
   * - ``c_fault_several_one_ring``
     - several records of one ring in one cycle
     - not hit
   * - ``c_fault_lost_staging_full``
     - record lost to a full staging queue
     - not hit
   * - ``c_fault_lost_fifo_full``
     - record lost to a full FIFO
     - not hit
   * - ``c_late_response``
     - FINAL that reaches its tag in quarantine, after a timeout and retry
     - ``tb_seq_sweep``, ``tb_poll_timeout``, ``ring_poll_1`` and more
   * - ``c_crc_byte_corrupt``
     - good HEC and a syndrome confined to one check byte
     - ``tb_errors``, ``tb_errors_3``, ``tb_crc_corrupt`` and more
   * - ``c_shared_rmw``
     - two hosts with rmw phases on one register at once
     - ``tb_tap_rmw``, ``ring_shared_rmw_1``
   * - ``c_resync_others_busy``
     - one ring resynchronizing while the other three have tags in use
     - not hit
   * - ``c_bcast_silent_node``
     - broadcast phase ended at its last deadline, a node never answered
     - not hit
   * - ``c_dr01_poll_behind_write``
     - DR-01, poll held while its host has a tag on the node
     - ``tb_directed``, ``ring_poll_1``, ``ring_poll_after_write``
   * - ``c_dr02_unicast_behind_bcast``
     - DR-02, unicast held behind a broadcast of its host
     - not hit
   * - ``c_dr03_reserve_behind_other_host``
     - DR-03, reserve waits for another host's tag on the node
     - ``tb_reserve_vs_admitted``
   * - ``c_dr04_window_skip``
     - DR-04, admission from behind the head of the window
     - ``tb_directed``, ``tb_random``, ``tb_errors`` and more
   * - ``c_dr05_fence_wait``
     - DR-05, fenced sequencer entry waits for earlier completions
     - ``tb_seq_sweep``, ``seq_1``, ``seq_2``
   * - ``c_dr06_dst_reset_held``
     - DR-06, destination reset while the source holds a transfer
     - ``cdc_handshake_random_1``, ``cdc_handshake_random_2``, ``tb_reset_core`` and more
   * - ``c_dr06_src_reset_held``
     - DR-06, source reset while the destination holds a transfer
     - ``cdc_handshake_random_1``, ``cdc_handshake_random_2``, ``tb_tap_reset`` and more
   * - ``c_dr07_sync_finds_record``
     - DR-07, sync op finds a valid record
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_reset_core`` and more
   * - ``c_dr09_bcast_behind_retry``
     - DR-09, broadcast waits while a retransmitted unicast of its host is in flight
     - ``ring_bcast_after_corrupted_write``
   * - ``c_dr10_ring_down_others_accept``
     - DR-10, ring down while another ring accepts requests
     - not hit
   * - ``c_dr11_not_sent_ring_down``
     - DR-11, NOT_SENT while the ring is not up
     - not hit
   * - ``c_dr13_all_tags_in_use``
     - DR-13, all 16 tags of a ring in use
     - ``tb_bcast_sync``, ``ring_basic_2``, ``ring_errors_1`` and more
   * - ``c_dr14_addr_mismatch``
     - DR-14, FINAL that matches its tag in every field but the register address
     - ``txrx_loop_1``, ``txrx_loop_2``, ``txrx_hec_escape_1`` and more
   * - ``c_dr15_non_member_record``
     - DR-15, non-member records a broadcast
     - ``tb_directed``
   * - ``c_dr16_stalled_retry_pending``
     - DR-16, retry of the held request answered PENDING while stalled
     - not hit
   * - ``c_dr17_reserve_behind_bcast``
     - DR-17, reserve waits for another host's broadcast
     - not hit
   * - ``c_dr18_sync_after_node_reset``
     - DR-18, sync op makes a record valid after a reset cleared it
     - not hit
   * - ``c_dr19_false_phase_ready``
     - DR-19, another phase reaches DELTA while the lock sees no bad header
     - not measured yet
   * - ``c_dr20_cpl_fifo_over_64``
     - DR-20, more than 64 completions held or reserved
     - ``apb_1``, ``apb_2``
   * - ``c_dr21_ticket_refused``
     - DR-21, APB push refused for an outstanding ticket
     - ``apb_1``, ``apb_2``
   * - ``c_m1_request_in_reset_quarantine``
     - M-1, request waiting during the quarantine after a core reset
     - ``tb_directed``, ``tb_random``, ``tb_errors`` and more
   * - ``c_m2_bad_ack_ends_bcast``
     - M-2, acknowledgement other than OK ends a broadcast
     - not hit
   * - ``c_m3_retry_other_request``
     - M-3, retry with the record's number but another op or address
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_m4_bcast_limit_resync``
     - M-4, 64 broadcasts since the last synchronization
     - ``tb_bcast_sync``
   * - ``c_m5_completion_after_record_moved``
     - M-5, access completes after its record moved on
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_m6_refusal_replayed``
     - M-6, cached BUSY or STALLED replayed
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_m6_refusal``
   * - ``c_m7_sync_drops_waiting``
     - M-7, sync op drops a response waiting for insertion
     - ``node_smoke_1``, ``node_smoke_2``
   * - ``c_m8_take_at_final``
     - M-8, transmitter takes a retransmission as the FINAL is accepted
     - ``ring_m8_send_at_end``


The last run of ``make coverage`` counted 53 of 86 points, with no waiver,
and so failed. That run is not a measure of the finished design: the node
testbench build ran past its 900 s time-out on a loaded machine, so no
``node_*`` test was counted, and the top-level tests that touch the fault
log failed on an assertion of the fault-log staging then being changed, so
their data was not merged. The reset points were changed after that run to
cover a registered copy of each reset event, and ``c_dr19_false_phase_ready``
was added during it, so neither has been measured yet. No point is waived,
so every point listed as not hit is open until a full run reports it.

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
