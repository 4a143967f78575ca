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
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_stall`` and more
   * - ``c_rule1_sync_ok``
     - rule 1, sync op answered FINAL OK with the record
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_rule2_pending``
     - rule 2, request already queued, PENDING
     - ``tb_late_response``, ``tb_stall``, ``tb_latency_codes`` and more
   * - ``c_rule3_no_record``
     - rule 3, retry without a record, NO_RECORD
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_faultlog_causes`` and more
   * - ``c_rule4_replay``
     - rule 4, retry answered from the cached response
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_errors`` and more
   * - ``c_rule5_local``
     - rule 5, node-local register
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_rule6_busy``
     - rule 6, entry holds another request, BUSY
     - ``node_smoke_1``, ``node_smoke_2``, ``node_records`` and more
   * - ``c_rule7_inst_reset``
     - rule 7, instrument domain in reset
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_reset_inst`` and more
   * - ``c_rule8_stalled``
     - rule 8, bridge stalled
     - ``tb_m6_refusal``, ``node_bridge``, ``node_m6_refusal_cached``
   * - ``c_rule9_queue``
     - rule 9, request queued
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_bcast_rule1_no_record``
     - rule 1, retry without a broadcast record, NO_RECORD acknowledgement
     - ``tb_m2_bcast_reset``, ``node_bcast``
   * - ``c_bcast_rule2_ack_again``
     - rule 2, record applied, acknowledgement inserted again
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_bcast_silent`` and more
   * - ``c_bcast_rule3_apply``
     - rule 3, member with a free entry queues or applies the write
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_bcast_rule3_member_busy``
     - rule 3, member with a busy entry records s as not applied
     - ``tb_bcast_silent``, ``tb_faultlog_causes``
   * - ``c_cpl_ok``
     - code 0, OK
     - ``tb_directed``, ``tb_random``, ``tb_errors`` and more
   * - ``c_cpl_conflict``
     - code 1, CONFLICT
     - ``tb_rmw_race``, ``tb_tap_rmw``, ``tb_latency_codes``
   * - ``c_cpl_timeout``
     - code 2, TIMEOUT
     - ``tb_late_response``, ``tb_stall``, ``tb_ring_down_isolation`` and more
   * - ``c_cpl_not_sent``
     - code 3, NOT_SENT
     - ``tb_faultlog_causes``
   * - ``c_cpl_busy``
     - code 4, BUSY
     - ``tb_m6_refusal``
   * - ``c_cpl_bridge_timeout``
     - code 5, BRIDGE_TIMEOUT
     - ``tb_latency_codes``, ``tb_faultlog_causes``
   * - ``c_cpl_inst_reset``
     - code 6, INST_RESET
     - ``tb_reset_inst``, ``tb_latency_codes``, ``tb_faultlog_causes`` and more
   * - ``c_cpl_no_record``
     - code 7, NO_RECORD
     - ``tb_faultlog_causes``
   * - ``c_cpl_bad_reg``
     - code 8, BAD_REG
     - ``tb_directed``, ``tb_latency_codes``, ``tb_gap_node_counters`` and more
   * - ``c_cpl_reserved``
     - code 9, RESERVED
     - ``tb_tap_reset``, ``tb_reserve_vs_admitted``, ``ring_ops_1`` and more
   * - ``c_cpl_node_failed``
     - code 10, NODE_FAILED
     - ``tb_stall``, ``tb_latency_codes``, ``tb_faultlog_causes`` and more
   * - ``c_cpl_ring_down``
     - code 11, RING_DOWN
     - ``tb_ring_down_isolation``
   * - ``c_cpl_poll_timeout``
     - code 12, POLL_TIMEOUT
     - ``tb_directed``, ``tb_seq_sweep``, ``tb_poll_timeout`` and more
   * - ``c_cpl_partial``
     - code 13, PARTIAL
     - ``tb_bcast_silent``, ``tb_m2_bcast_reset``, ``tb_faultlog_causes`` and more
   * - ``c_cpl_unsupported``
     - code 14, UNSUPPORTED
     - ``tb_directed``, ``tb_tap_ops``, ``tb_release_nobcast`` and more
   * - ``c_cpl_core_reset``
     - code 15, CORE_RESET, a handed-over TAP request ended by a core reset (also DR-08)
     - ``tb_tap_reset``, ``tap_1``, ``tap_2``
   * - ``c_reset_core_mid_traffic``
     - core reset while requests are held in the controller, TAP reset high
     - ``tb_reset_core``, ``tb_tap_reset``, ``tb_m1_core_reset`` and more
   * - ``c_reset_core_access_after``
     - APB access within two cycles of the release of that reset
     - ``tb_reset_core``, ``tb_tap_reset``, ``tb_m1_core_reset`` and more
   * - ``c_reset_node_mid_traffic``
     - node ring-side reset while a request is queued or being decided, instrument reset high
     - ``tb_faultlog_causes``, ``tb_release_reset_first``, ``node_reset``
   * - ``c_reset_node_first_request``
     - a request decided within two packet times of the first SYNC after a ring-side reset
     - ``tb_reset_node``, ``tb_release_reset_first``, ``node_delin``
   * - ``c_reset_inst_mid_traffic``
     - instrument reset while an access is queued, ring side out of reset
     - ``node_reset``, ``node_inst_reset_sweep``
   * - ``c_reset_inst_first_request``
     - a request answered INST_RESET after the release, crossing still down
     - ``node_reset``
   * - ``c_reset_tap_mid_traffic``
     - TAP reset of any width while TAP requests handed over to the core are not completed, core out of reset
     - ``tap_1``, ``tap_2``
   * - ``c_reset_tap_access_after``
     - TMS high at the first TCK edge after the release of that reset
     - not hit, waived
   * - ``c_node_lock_move``
     - lock move at a node (also DR-12)
     - ``tb_delin``, ``tb_m1_core_reset``, ``node_false_phase`` and more
   * - ``c_node_sync_loss``
     - loss of SYNC at a node
     - ``tb_delin``, ``tb_reset_core``, ``tb_stall`` and more
   * - ``c_rx_lock_move``
     - lock move at the controller receiver (also DR-12)
     - ``tb_delin``, ``txrx_false_phase``, ``ring_m8_send_at_end``
   * - ``c_rx_sync_loss``
     - loss of SYNC at the controller receiver
     - ``tb_delin``, ``tb_stall``, ``tb_ring_down_isolation`` and more
   * - ``c_insert_drain``
     - insertion buffer drained by an idle or PENDING packet
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_directed`` and more
   * - ``c_insert_limit``
     - response dropped at INSERT_LIMIT
     - ``tb_ring_down_isolation``, ``tb_gap_node_counters``, ``node_insert``
   * - ``c_bridge_abort_before_raise``
     - abort confirmed before the access is raised
     - ``bridge_random_1``, ``bridge_random_2``, ``tb_bcast_silent`` and more
   * - ``c_bridge_abort_after_raise``
     - abort pending while a raised read or write is acknowledged
     - ``bridge_random_1``, ``bridge_random_2``, ``tb_tap_reset`` and more
   * - ``c_bridge_abort_in_cas``
     - abort pending while a compare-and-write goes on from its read to its write
     - ``bridge_random_1``, ``bridge_random_2``
   * - ``c_mark_bad_hec``
     - bad HEC of a converted request
     - ``tb_delin``, ``tb_reset_core``, ``tb_ring_down_isolation`` and more
   * - ``c_mark_bad_crc``
     - bad CRC-16 of a converted request (also the request side of DR-22)
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_errors`` and more
   * - ``c_mark_lock_move``
     - lock move or loss of SYNC at the packet's phase between byte 1 and byte 14 of a converted request, whatever the HEC
     - ``node_lock_move``
   * - ``c_fault_several_one_ring``
     - several records of one ring in one cycle
     - ``tb_faultlog_coincide``, ``ring_fault_meet_1``, ``errlog_1`` and more
   * - ``c_fault_lost_staging_full``
     - record lost to a full staging queue
     - ``errlog_1``, ``errlog_2``
   * - ``c_fault_lost_fifo_full``
     - record lost to a full FIFO
     - ``tb_faultlog_overflow``, ``tb_release_reset_first``, ``errlog_1`` and more
   * - ``c_late_response``
     - FINAL that reaches its tag in quarantine, after a timeout and retry
     - ``tb_late_response``, ``tb_seq_sweep``, ``tb_poll_timeout`` and more
   * - ``c_crc_byte_corrupt``
     - good HEC and a syndrome confined to one check byte
     - ``tb_errors``, ``tb_crc_corrupt``, ``tb_stall`` and more
   * - ``c_shared_rmw``
     - two hosts with rmw phases on one register at once
     - ``tb_tap_rmw``, ``ring_shared_rmw_1``
   * - ``c_resync_others_busy``
     - one ring resynchronizing while the other three have tags in use
     - ``tb_delin``, ``tb_ring_down_isolation``, ``tb_faultlog_coincide``
   * - ``c_bcast_silent_node``
     - broadcast phase ended at its last deadline, a node never answered
     - ``tb_bcast_silent``, ``tb_faultlog_causes``, ``ring_bcast_1`` and more
   * - ``c_dr01_poll_behind_write``
     - DR-01, poll held while its host has a tag on the node
     - ``tb_directed``, ``ring_poll_1``, ``ring_poll_after_write``
   * - ``c_dr02_unicast_behind_bcast``
     - DR-02, unicast held behind a broadcast of its host
     - ``ring_bcast_1``
   * - ``c_dr03_reserve_behind_other_host``
     - DR-03, reserve waits for another host's tag on the node
     - ``tb_reserve_vs_admitted``
   * - ``c_dr04_window_skip``
     - DR-04, admission from behind the head of the window
     - ``tb_directed``, ``tb_random``, ``tb_errors`` and more
   * - ``c_dr05_fence_wait``
     - DR-05, fenced sequencer entry waits for earlier completions
     - ``tb_seq_sweep``, ``seq_1``, ``seq_2`` and more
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
     - ``tb_ring_down_isolation``
   * - ``c_dr11_not_sent_ring_down``
     - DR-11, NOT_SENT while the ring is not up
     - not hit, waived
   * - ``c_dr13_all_tags_in_use``
     - DR-13, all 16 tags of a ring in use
     - ``tb_bcast_sync``, ``ring_basic_2``, ``ring_errors_1`` and more
   * - ``c_dr14_addr_mismatch``
     - DR-14, FINAL that matches its tag in every field but the register address
     - ``txrx_loop_1``, ``txrx_loop_2``, ``txrx_hec_escape_1`` and more
   * - ``c_dr15_non_member_record``
     - DR-15, non-member records a broadcast
     - ``tb_directed``, ``node_bcast``
   * - ``c_dr16_stalled_retry_pending``
     - DR-16, retry of the held request answered PENDING while stalled
     - ``tb_stall``, ``tb_latency_codes``, ``node_bridge``
   * - ``c_dr17_reserve_behind_bcast``
     - DR-17, reserve waits for another host's broadcast
     - ``ring_bcast_1``, ``ring_reserve_vs_bcast``
   * - ``c_dr18_sync_after_node_reset``
     - DR-18, sync op makes a record valid after a reset cleared it
     - ``tb_faultlog_causes``, ``tb_release_reset_first``, ``node_records`` and more
   * - ``c_dr19_false_phase_ready``
     - DR-19, another phase reaches DELTA while the lock sees no bad header
     - ``tb_release_reset_first``, ``tb_gap_delin``, ``node_lock_move``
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
     - ``tb_m2_bcast_reset``, ``tb_faultlog_causes``, ``ring_bcast_sync_1``
   * - ``c_m3_retry_other_request``
     - M-3, retry with the record's number but another op or address
     - ``node_smoke_1``, ``node_smoke_2``, ``node_records`` and more
   * - ``c_m4_bcast_limit_resync``
     - M-4, 64 broadcasts since the last synchronization
     - ``tb_bcast_sync``, ``ring_bcast_sync_1``
   * - ``c_m5_completion_after_record_moved``
     - M-5, access completes after its record moved on
     - ``node_smoke_1``, ``node_smoke_2``, ``node_records`` and more
   * - ``c_m6_refusal_replayed``
     - M-6, cached BUSY or STALLED replayed
     - ``node_smoke_1``, ``node_smoke_2``, ``tb_m6_refusal`` and more
   * - ``c_m7_sync_drops_waiting``
     - M-7, sync op drops a response waiting for insertion
     - ``node_smoke_1``, ``node_smoke_2``, ``node_m7_sync_pending``
   * - ``c_m8_take_at_final``
     - M-8, transmitter takes a retransmission as the FINAL is accepted
     - ``ring_m8_send_at_end``


Two points are waived in ``cover_waivers.txt``, and each is a known issue.
``c_dr11_not_sent_ring_down`` is not reached because ``ring_not_sent_ring_down``
breaks the ring only after its request has been sent, so every trial ends
``TIMEOUT``. ``c_reset_tap_access_after`` is not reached because the unit
tests that reset the TAP with requests in the core take the first TCK edge
after the release with TMS low, and ``tb_tap_reset`` resets the TAP only
after its last TAP request has completed in the core. The other 84 points
are hit. Line and branch coverage are given in ``dv/coverage/README.rst``.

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
     - 21.1 to 21.5 M/s on each of four loaded rings (85.0 M/s together)
     - ``make test-long TESTS=tb_throughput``
   * - every transaction ends once at one corrupted byte in 10,000, within
       its budget plus two round trips
     - passed on seeds 1, 2 and 3, every APB completion checked whatever
       its code, worst 4,241 cycles
     - ``make test TESTS="tb_errors tb_errors_2 tb_errors_3"``
   * - the same with cancelling error pairs around random targets
     - passed on seeds 1, 2 and 3, 252 to 302 pairs a run, worst 8,807
       cycles against a budget of 98,648
     - ``make test TESTS="tb_paired_errors_1 tb_paired_errors_2 tb_paired_errors_3"``
   * - back in SYNC within DELTA+1 packet times (112 bytes)
     - controller 89 to 95 bytes, nodes 96 bytes, delineator alone at most
       102 bytes
     - ``make test TESTS="tb_delin node_delin delin_1"``
   * - poll timeout no earlier than programmed and at most one interval late
     - 0.27 to 0.97 ticks late
     - ``make test TESTS=tb_poll_timeout``

The throughput driver retries a refused write at its ring's next turn and
reads every completion as it arrives, as firmware feeding four rings would.
The latency of a completion is measured from the first transmission of its
request at the ring monitor to its arrival in the completion FIFO, and the
worst per ring and per code is printed by each test that checks it.

Seeds
=====

Every test runs one fixed seed. The random and error tests run three seeds
each in ``make test``, as listed below.

==========================================  =======  ==========================================
Tests                                       Seeds    Settings
==========================================  =======  ==========================================
``tb_random``, ``tb_random_2``, ``_3``      1, 2, 3  four rings of four nodes, 1,500 requests
``tb_errors``, ``tb_errors_2``, ``_3``      1, 2, 3  one corrupted byte in 10,000, 2,500 requests
``tb_paired_errors_1`` to ``_3``            1, 2, 3  cancelling pairs around random targets
``node_random_1`` to ``_3``                 1, 2, 3  node testbench, random requests
``ring_basic_1`` to ``_3``                  1, 2, 3  4, 8 and 6 nodes, 400 requests a host
``ring_errors_1`` to ``_3``                 1, 2, 3  8, 3 and 6 nodes, 400 requests a host
==========================================  =======  ==========================================

Known Issues
============

Every failing test, missed target and known weakness is listed below with
its reason. No registered test fails.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole controller
     - The controller is laid out unit by unit. Its top-level glue and the
       links between units are timed only by the unit budgets of the SDC.
   * - Latency check
     - Only APB completions are checked against the budget. TAP and
       sequencer completions are not, and a request that was never sent
       has no start time and is counted, not measured. ``BUSY``,
       ``NO_RECORD``, ``NOT_SENT``, ``POLL_TIMEOUT`` and ``PARTIAL`` were
       not provoked in a test with the check on.
   * - Fault log at the top level
     - With four nodes a ring, no top-level test fills a staging queue, and
       the order of records of one cycle across rings and a ``FAULT_HEAD``
       read in the cycle records move are not seen from the ports. These
       are checked by the fault log's unit test and its assertions.
   * - Node counter saturation
     - ``HEC_ERRORS``, ``CRC_ERRORS`` and ``INSERT_DROPS`` are checked
       exactly at the top level but not at saturation, which needs 65,535
       events.
   * - Exactly-once proof
     - The proof of ``node_once`` takes the node record alone. It assumes
       that the ring side holds a request's record from its decision to its
       commit, and that the bridge applies an accepted access at most once
       and answers truthfully. Both are checked by the node and bridge
       tests, not by the proof.
   * - Protocol model sizes
     - The message model runs in four configurations with one tag per host
       and small sequence numbers. The two-node configuration that reaches
       finding M-4 has no unicast traffic, no resets and one host.
   * - Controller gate-level test
     - ``make gl-ctrl`` runs the synthesized netlist of the full build. The
       routed unit netlists of the controller and the reduced builds are
       not run at gate level.
   * - Cover points not reached
     - ``c_dr11_not_sent_ring_down`` (a ``NOT_SENT`` completion while the
       ring is down) and ``c_reset_tap_access_after`` (a TAP access in the
       first TCK cycle after a TAP reset that found requests in the core)
       are waived, for the reasons given under Cover Points. Note that
       ``tb_tap_reset`` resets the TAP after its requests have completed in
       the core, not while they are held.
   * - Coverage run
     - The second and third seeds of ``tb_random``, ``tb_errors`` and
       ``tb_paired_errors`` and the test ``tb_tap_ticket_wrap`` are left
       out of ``make coverage`` (``dv/coverage/left_out.txt``). They run in
       ``make test``.
   * - Marked packet split by an insertion
     - After a lock move in the middle of a conversion, a node can insert a
       response at the new phase inside the converted packet. The packet
       carries the failure mark and fails its check either way.
