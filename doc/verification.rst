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
start of the design, with a fixed seed and a cycle watchdog, and a test that
passes prints ``TEST PASSED``. Every failed check of a testbench is reported
with ``$error``, as a failed assertion of the RTL is, and the simulator ends
the run at the first one, so a failing test stops within seconds of its
fault. A run that ends without ``TEST PASSED``, with an error line or with
``TEST FAILED`` fails. ``make test`` runs every test of class ``ci`` in
``dv/tests.list`` and closes with the line ``N passed, N failed``.
``make test-long`` runs the long tests.

Testbenches
===========

The testbenches and what they cover are listed below.

======================  ===========================  ===========================================================================
Testbench               Tests                        Coverage
======================  ===========================  ===========================================================================
``dv/tb``               ``tb_*``                     four rings of real nodes with instrument models (ADC, DAC, clear-on-read
                                                     status, heater thermal model, TIA gain), link fault model with single
                                                     and cancelling paired errors, APB and JTAG drivers, sequencer access,
                                                     reference model with fault-log prediction, exactly-once scoreboard and
                                                     a latency check on the completions of all three hosts, and wrapper tops
                                                     of the three reduced builds
``dv/unit/node``        ``node_*``                   the node against its own transaction model, every decision rule, records,
                                                     insertion and drain, broadcast, delineation, bridge timeout, stopped
                                                     instrument clock with entries queued behind a held access, resets,
                                                     counters at saturation, writes cut by a transmitter reset
``dv/unit/ring``        ``ring_*``                   the ring controller with behavioural nodes, every operation, errors,
                                                     late and unserved answers, fail-fast, reset, throughput on 64 nodes
``dv/unit/bridge``      ``bridge_*``                 the instrument bridge with a stoppable instrument clock and both resets,
                                                     the clock stopped at each step of the crossing and restarted around the
                                                     timeout, each reset alone before and after the answer to a stopped
                                                     access and at a restart, an access held across a ring-side reset, a
                                                     compare-and-write stopped between its read and write, and a 10 MHz
                                                     instrument clock
``dv/unit/txrx``        ``txrx_*``                   transmitter to receiver through a corrupting ring, recovery manager
``dv/unit/delin``       ``delin_*``                  delineation from HUNT, garbage, slips, lock moves and non-default ALPHA, DELTA,
                                                     and sweeps of the resynchronization bound at every DELTA
``dv/unit/apb``         ``apb_*``                    APB decode, descriptors, completion FIFO and reservation, CSR block
``dv/unit/tap``         ``tap_*``                    TAP state machine, PACKET register, crossings, core and TAP resets
``dv/unit/seq``         ``seq_*``                    sequencer list, fences, skips, abort, completion queue, reduced build
``dv/unit/common``      ``fifo_*`` and more          FIFO, handshake crossing and RAM wrappers
``dv/unit/errlog``      ``errlog_*``                 fault staging queues, log and its registers, with ring stand-ins
``dv/unit/node_smoke``  ``node_smoke_*``             directed smoke test of one node through both clocks
``dv/tests``            ``pkt_vectors``              packet functions (HEC, CRC-16, scrambling) against the worked vectors, and
                                                     in ``pkt_check.py`` the failure mark and packets cut by a core reset
``dv/mutants/tests``    ``node_insert_drops_*``      insertion drops of a node, and FINAL responses passing a busy node,
                        ``node_pass_final_*``        tests that the mutant runner adds to its list
``dv/formal/sim``       ``*_props_*``                the formal properties restated as concurrent assertions
``dv/unit/ctrl_gl``     ``make gl-ctrl``             the directed top-level test on the synthesized controller from unknown state
======================  ===========================  ===========================================================================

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
     - ``node_m7_sync_pending``
   * - ``c_rule1_sync_ok``
     - rule 1, sync op answered FINAL OK with the record
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_rule2_pending``
     - rule 2, request already queued, PENDING
     - ``tb_tap_reset_held``, ``node_records``, ``node_bridge``
   * - ``c_rule3_no_record``
     - rule 3, retry without a record, NO_RECORD
     - ``tb_faultlog_causes``, ``node_records``
   * - ``c_rule4_replay``
     - rule 4, retry answered from the cached response
     - ``tb_m6_refusal``, ``tb_integrity_replay``, ``node_convert`` and more
   * - ``c_rule5_local``
     - rule 5, node-local register
     - ``tb_reset_core``, ``tb_seq_sweep``, ``tb_m2_bcast_reset`` and more
   * - ``c_rule6_busy``
     - rule 6, entry holds another request, BUSY
     - ``node_records``, ``node_reset``, ``node_m5_done_seq`` and more
   * - ``c_rule7_inst_reset``
     - rule 7, instrument domain in reset
     - ``tb_faultlog_causes``, ``tb_faultlog_overflow``, ``node_records`` and more
   * - ``c_rule8_stalled``
     - rule 8, bridge stalled
     - ``tb_m6_refusal``, ``node_bridge``, ``node_m6_refusal_cached``
   * - ``c_rule9_queue``
     - rule 9, request queued
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_bcast_rule1_no_record``
     - rule 1, retry without a broadcast record, NO_RECORD acknowledgement
     - ``tb_m2_bcast_reset``, ``node_bcast``
   * - ``c_bcast_rule2_ack_again``
     - rule 2, record applied, acknowledgement inserted again
     - ``tb_m2_bcast_reset``, ``tb_faultlog_causes``, ``node_bcast``
   * - ``c_bcast_rule3_apply``
     - rule 3, member with a free entry queues or applies the write
     - ``tb_m2_bcast_reset``, ``tb_faultlog_causes``, ``tb_release_noseq`` and more
   * - ``c_bcast_rule3_member_busy``
     - rule 3, member with a busy entry records s as not applied
     - ``tb_faultlog_causes``
   * - ``c_cpl_ok``
     - code 0, OK
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_cpl_conflict``
     - code 1, CONFLICT
     - ``tb_rmw_race``
   * - ``c_cpl_timeout``
     - code 2, TIMEOUT
     - ``tb_ring_down_isolation``, ``tb_sync_after_timeout``, ``tb_faultlog_causes`` and more
   * - ``c_cpl_not_sent``
     - code 3, NOT_SENT
     - ``tb_faultlog_causes``, ``tb_not_sent_ring_down``
   * - ``c_cpl_busy``
     - code 4, BUSY
     - ``tb_m6_refusal``
   * - ``c_cpl_bridge_timeout``
     - code 5, BRIDGE_TIMEOUT
     - ``tb_faultlog_causes``
   * - ``c_cpl_inst_reset``
     - code 6, INST_RESET
     - ``tb_faultlog_causes``, ``tb_faultlog_overflow``
   * - ``c_cpl_no_record``
     - code 7, NO_RECORD
     - ``tb_faultlog_causes``
   * - ``c_cpl_bad_reg``
     - code 8, BAD_REG
     - ``ring_ops_1``
   * - ``c_cpl_reserved``
     - code 9, RESERVED
     - ``tb_reserve_vs_admitted``, ``ring_ops_1``, ``ring_bcast_1`` and more
   * - ``c_cpl_node_failed``
     - code 10, NODE_FAILED
     - ``tb_faultlog_causes``, ``ring_unserved_1``
   * - ``c_cpl_ring_down``
     - code 11, RING_DOWN
     - ``tb_ring_down_isolation``, ``tb_not_sent_ring_down``
   * - ``c_cpl_poll_timeout``
     - code 12, POLL_TIMEOUT
     - ``tb_seq_sweep``, ``tb_poll_timeout``, ``tb_tap_reset_held`` and more
   * - ``c_cpl_partial``
     - code 13, PARTIAL
     - ``tb_m2_bcast_reset``, ``tb_faultlog_causes``, ``ring_bcast_1`` and more
   * - ``c_cpl_unsupported``
     - code 14, UNSUPPORTED
     - ``tb_release_nobcast``, ``ring_ops_1``
   * - ``c_cpl_core_reset``
     - code 15, CORE_RESET, a handed-over TAP request ended by a core reset (also DR-08)
     - ``tap_1``, ``tap_2``
   * - ``c_reset_core_mid_traffic``
     - core reset while requests are held in the controller, TAP reset high
     - ``tb_reset_core``
   * - ``c_reset_core_access_after``
     - APB access within two cycles of the release of that reset
     - ``tb_reset_core``
   * - ``c_reset_node_mid_traffic``
     - node ring-side reset while a request is queued or being decided, instrument reset high
     - ``tb_faultlog_causes``, ``node_reset``, ``node_counters``
   * - ``c_reset_node_first_request``
     - a request decided within two packet times of the first SYNC after a ring-side reset
     - ``node_delin``
   * - ``c_reset_inst_mid_traffic``
     - instrument reset while an access is queued, ring side out of reset
     - ``node_reset``, ``node_inst_reset_sweep``
   * - ``c_reset_inst_first_request``
     - a request answered INST_RESET after the release, crossing still down
     - ``node_reset``
   * - ``c_reset_tap_mid_traffic``
     - TAP reset of any width while TAP requests handed over to the core are not completed, core out of reset
     - ``tb_tap_reset_held``, ``tap_1``, ``tap_2``
   * - ``c_reset_tap_access_after``
     - TMS high at the first TCK edge after the release of that reset
     - ``tb_tap_reset_held``
   * - ``c_node_lock_move``
     - lock move at a node (also DR-12)
     - ``node_false_phase``, ``node_lock_move``
   * - ``c_node_sync_loss``
     - loss of SYNC at a node
     - ``tb_reset_core``, ``tb_ctrl_reset_stale_record``, ``tb_ring_down_isolation`` and more
   * - ``c_rx_lock_move``
     - lock move at the controller receiver (also DR-12)
     - ``txrx_false_phase``, ``ring_m8_send_at_end``
   * - ``c_rx_sync_loss``
     - loss of SYNC at the controller receiver
     - ``tb_ring_down_isolation``, ``tb_faultlog_causes``, ``tb_not_sent_ring_down`` and more
   * - ``c_insert_drain``
     - insertion buffer drained by an idle or PENDING packet
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_insert_limit``
     - response dropped at INSERT_LIMIT
     - ``tb_ring_down_isolation``, ``node_insert``, ``node_counters``
   * - ``c_bridge_abort_before_raise``
     - abort confirmed before the access is raised
     - ``bridge_random_1``, ``bridge_random_2``, ``tb_faultlog_causes`` and more
   * - ``c_bridge_abort_after_raise``
     - abort pending while a raised read or write is acknowledged
     - ``bridge_random_1``, ``bridge_random_2``, ``tb_m6_refusal`` and more
   * - ``c_bridge_abort_in_cas``
     - abort pending while a compare-and-write goes on from its read to its write
     - ``bridge_random_1``, ``bridge_random_2``
   * - ``c_bridge_raise_held``
     - a request ready to raise meets the raise hold (also DR-30)
     - ``bridge_random_1``, ``bridge_random_2``, ``bridge_clock_stop`` and more
   * - ``c_bridge_reset_hold_stopped``
     - the raise hold set by a ring-side reset meets a stopped instrument clock (also DR-30)
     - ``bridge_random_1``, ``bridge_random_2``, ``bridge_clock_stop`` and more
   * - ``c_node_drop_behind_held``
     - an access queued behind one that the bridge holds ends INST_RESET (also DR-33)
     - ``node_clock_stop``, ``node_stop_queue``
   * - ``c_mark_bad_hec``
     - bad HEC of a converted request
     - ``tb_reset_core``, ``tb_integrity_write``, ``tb_integrity_read`` and more
   * - ``c_mark_bad_crc``
     - bad CRC-16 of a converted request (also the request side of DR-22)
     - ``tb_ctrl_reset_stale_record``, ``tb_sync_after_timeout``, ``tb_integrity_rmw`` and more
   * - ``c_mark_lock_move``
     - lock move or loss of SYNC at the packet's phase between byte 1 and byte 14 of a converted request, whatever the HEC
     - ``node_lock_move``
   * - ``c_fault_several_one_ring``
     - several records of one ring in one cycle
     - ``errlog_1``, ``errlog_2``
   * - ``c_fault_lost_staging_full``
     - record lost to a full staging queue
     - ``errlog_1``, ``errlog_2``
   * - ``c_fault_lost_fifo_full``
     - record lost to a full FIFO
     - ``tb_faultlog_overflow``, ``errlog_1``, ``errlog_2``
   * - ``c_late_response``
     - FINAL that reaches its tag in quarantine, after a timeout and retry
     - ``tb_seq_sweep``, ``tb_poll_timeout``, ``ring_poll_1`` and more
   * - ``c_crc_byte_corrupt``
     - good HEC and a syndrome confined to one check byte
     - ``tb_integrity_replay``, ``txrx_loop_1``, ``txrx_loop_2`` and more
   * - ``c_shared_rmw``
     - two hosts with rmw phases on one register at once
     - ``ring_shared_rmw_1``
   * - ``c_resync_others_busy``
     - one ring resynchronizing while the other three have tags in use
     - ``tb_ring_down_isolation``
   * - ``c_bcast_silent_node``
     - broadcast phase ended at its last deadline, a node never answered
     - ``tb_faultlog_causes``, ``ring_bcast_1``, ``ring_reserve_vs_bcast`` and more
   * - ``c_dr01_poll_behind_write``
     - DR-01, poll held while its host has a tag on the node
     - ``ring_poll_1``, ``ring_poll_after_write``
   * - ``c_dr02_unicast_behind_bcast``
     - DR-02, unicast held behind a broadcast of its host
     - ``ring_bcast_1``
   * - ``c_dr03_reserve_behind_other_host``
     - DR-03, reserve waits for another host's tag on the node
     - ``tb_reserve_vs_admitted``
   * - ``c_dr04_window_skip``
     - DR-04, admission from behind the head of the window
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_dr05_fence_wait``
     - DR-05, fenced sequencer entry waits for earlier completions
     - ``tb_seq_sweep``, ``seq_1``, ``seq_2`` and more
   * - ``c_dr06_dst_reset_held``
     - DR-06, destination reset while the source holds a transfer
     - ``cdc_handshake_random_1``, ``cdc_handshake_random_2``, ``tb_reset_core`` and more
   * - ``c_dr06_src_reset_held``
     - DR-06, source reset while the destination holds a transfer
     - ``cdc_handshake_random_1``, ``cdc_handshake_random_2``, ``tb_tap_reset_held`` and more
   * - ``c_dr07_sync_finds_record``
     - DR-07, sync op finds a valid record
     - ``tb_reset_core``, ``tb_m2_bcast_reset``, ``tb_ctrl_reset_stale_record`` and more
   * - ``c_dr09_bcast_behind_retry``
     - DR-09, broadcast waits while a retransmitted unicast of its host is in flight
     - ``ring_bcast_after_corrupted_write``
   * - ``c_dr10_ring_down_others_accept``
     - DR-10, ring down while another ring accepts requests
     - ``tb_ring_down_isolation``
   * - ``c_dr11_not_sent_ring_down``
     - DR-11, NOT_SENT while the ring is not up
     - ``tb_not_sent_ring_down``
   * - ``c_dr13_all_tags_in_use``
     - DR-13, all 16 tags of a ring in use
     - ``ring_basic_2``, ``ring_errors_1``, ``ring_basic_3`` and more
   * - ``c_dr14_addr_mismatch``
     - DR-14, FINAL that matches its tag in every field but the register address
     - ``txrx_loop_1``, ``txrx_loop_2``, ``txrx_hec_escape_1`` and more
   * - ``c_dr15_non_member_record``
     - DR-15, non-member records a broadcast
     - ``node_bcast``
   * - ``c_dr16_stalled_retry_pending``
     - DR-16, retry of the held request answered PENDING while stalled
     - ``node_bridge``
   * - ``c_dr17_reserve_behind_bcast``
     - DR-17, reserve waits for another host's broadcast
     - ``ring_bcast_1``, ``ring_reserve_vs_bcast``
   * - ``c_dr18_sync_after_node_reset``
     - DR-18, sync op makes a record valid after a reset cleared it
     - ``tb_faultlog_causes``, ``node_records``, ``node_reset`` and more
   * - ``c_dr19_false_phase_ready``
     - DR-19, another phase reaches DELTA while the lock sees no bad header
     - ``node_lock_move``
   * - ``c_dr20_cpl_fifo_over_64``
     - DR-20, more than 64 completions held or reserved
     - ``apb_1``, ``apb_2``
   * - ``c_dr21_ticket_refused``
     - DR-21, APB push refused for an outstanding ticket
     - ``apb_1``, ``apb_2``
   * - ``c_m1_request_in_reset_quarantine``
     - M-1, request waiting during the quarantine after a core reset
     - ``tb_reset_core``, ``tb_rmw_race``, ``tb_seq_sweep`` and more
   * - ``c_m2_bad_ack_ends_bcast``
     - M-2, acknowledgement other than OK ends a broadcast
     - ``tb_m2_bcast_reset``, ``tb_faultlog_causes``, ``ring_bcast_sync_1``
   * - ``c_m3_retry_other_request``
     - M-3, retry with the record's number but another op or address
     - ``node_records``, ``node_m3_record_match``
   * - ``c_m4_bcast_limit_resync``
     - M-4, 64 broadcasts since the last synchronization
     - ``ring_bcast_sync_1``
   * - ``c_m5_completion_after_record_moved``
     - M-5, access completes after its record moved on
     - ``node_records``, ``node_reset``, ``node_m5_done_seq`` and more
   * - ``c_m6_refusal_replayed``
     - M-6, cached BUSY or STALLED replayed
     - ``tb_m6_refusal``, ``node_m5_done_seq``, ``node_m6_refusal_cached``
   * - ``c_m7_sync_drops_waiting``
     - M-7, sync op drops a response waiting for insertion
     - ``node_m7_sync_pending``
   * - ``c_m8_take_at_final``
     - M-8, transmitter takes a retransmission as the FINAL is accepted
     - ``ring_m8_send_at_end``


No point of the network is waived, and all 89 are hit. The rows of
``cover_waivers.txt`` are points of the wavelength-lock controller, listed
in its verification document. ``tb_not_sent_ring_down`` reaches ``c_dr11_not_sent_ring_down`` by
holding three tags unsent with ``IDLE_MIN`` 1 while garbage into the
receiver takes its ring down, and ``tb_tap_reset_held`` reaches
``c_reset_tap_access_after`` by resetting the TAP from Exit1-DR while a TAP
poll and a TAP write are held in the core.

``tb_not_sent_ring_down`` checks the three completions with the reference
model, ``NOT_SENT`` being the only code allowed, and checks that none of the
writes left the controller or reached an instrument. It compares the fault
log (``SYNC_LOST``, ``RING_DOWN`` and three ``NOT_SENT`` records) with the
model's prediction, expects ``RING_DOWN`` for a request admitted while the
ring is down, and expects a sync op before the next write of each pair.
``tb_tap_reset_held`` checks that the request shifted in before the reset
is never applied, that the first scan reads ``IDCODE``, that TAP requests
are refused until the earlier poll can have ended and the first one
accepted takes ticket 0, that the held write is applied exactly once and no
completion of the earlier session is shown, and that the TAP reservation is
released at the reset. While the earlier session runs, it sends APB window
writes to all four rings and times each from its acceptance against the
retry budget of a request that never waited, and it reserves and releases
the node that the TAP held, which must stay reserved meanwhile. Line and branch coverage are given in Marengo-PSN
Coverage, section Results.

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
     - 20.8 to 21.2 M/s on each of four loaded rings (84.0 M/s together)
     - ``make test-long TESTS=tb_throughput``
   * - every transaction ends once at one corrupted byte in 10,000, within
       its budget plus two round trips
     - passed on seeds 1, 2 and 3, every APB completion checked whatever
       its code, worst 4,360 cycles
     - ``make test TESTS="tb_errors tb_errors_2 tb_errors_3"``
   * - the same with cancelling error pairs around random targets
     - passed on seeds 1, 2 and 3, 267 to 299 pairs a run, worst 8,683
       cycles against a budget of 82,280
     - ``make test TESTS="tb_paired_errors_1 tb_paired_errors_2 tb_paired_errors_3"``
   * - the same bound for TAP and sequencer completions, with ``BUSY``,
       ``NO_RECORD``, ``NOT_SENT``, ``POLL_TIMEOUT`` and ``PARTIAL``
     - passed for each code through each host, without injected errors,
       worst figures under Completion Latency
     - ``make test TESTS="tb_latency_refused tb_latency_deadline tb_not_sent_ring_down"``
   * - back in SYNC within DELTA+1 packet times after a garbage burst,
       DELTA 2 to 15
     - met in 900 bursts at each DELTA, worst 16 x DELTA + 7 bytes, and at
       DELTA 6 controller 93 to 95 bytes, nodes 96 bytes
     - ``make test TESTS="delin_sweep_bursts tb_delin node_delin"``
   * - the same at DELTA 1 (32 bytes)
     - missed in 12 of 6,000 bursts, worst 41 bytes (Known Issues)
     - ``make test TESTS=delin_sweep_delta1``
   * - poll timeout no earlier than programmed and at most one interval late
     - none early, 0.27 to 0.97 ticks late at ``TICK_DIV`` 37 to 1,000
       counted from the first read, and 12 cycles late at ``TICK_DIV`` 3
       counted from the push
     - ``make test TESTS=tb_poll_timeout``

The throughput driver retries a refused write at its ring's next turn and
reads every completion as it arrives, as firmware feeding four rings would.

Completion Latency
==================

A test that sets the budget check times every completion of the three
hosts against the retry budget of the specification plus two ring round
trips. The bound of a request is::

   phases x ((R+1) x T + 16) + 32 + 2 x worst round trip of its ring

The phases are those the op may take: one, one more for a sync op,
``RMW_LIMIT`` more for an rmw, and ``FAIL_LIMIT`` + 1 for each node of the
ring for a broadcast that synchronizes the ring first. The 16 cycles cover the deadline
scan and the 32 the hand-over of the completion. A poll adds its programmed
timeout and one poll interval, in ticks. T and R are the larger of their
values at acceptance and at completion, because either may have been in
force at an allocation.

The time runs from the first tag allocation of the request, its t0 in the
specification, to its arrival in the completion store of its host, so a
request that was never sent is bounded from its tag allocation as well. The
allocations are recorded at the tag table of each ring by a bind of
``dv/tb/mpsn_latency_probe.sv``, with the host and the ticket that the host
sends through the rings (the TAP sends its entry index). A second bind
records each completion as the completion router hands it to the port of
its host, which takes it into its store in that cycle. The completion FIFO,
the sequencer queue and the TAP show completions in the order they arrive,
so each completion popped is matched to its arrival by that order and by its
ring, code and ticket. The binds are listed in ``dv/tb/mpsn_tb_top.f`` only,
so the controller netlist test has none, and a latency check there fails
rather than pass unchecked.

Requests refused at admission (``RESERVED``, ``NODE_FAILED``,
``RING_DOWN`` and ``UNSUPPORTED``) and reserves and releases take no tag,
and they are counted, not timed. TAP completions ended by a core reset carry
``CORE_RESET`` and are not timed either. Any other completion without a tag
allocation fails the test. Each test that checks the bound prints the worst
latency per ring and per host and code.

``tb_latency_refused`` provokes ``BUSY`` and ``NO_RECORD`` through each
host, one host at a time, and ``tb_latency_deadline`` provokes ``NOT_SENT``,
``POLL_TIMEOUT`` and ``PARTIAL`` after every op has ended ``OK`` through
each host. ``tb_not_sent_ring_down`` holds a tag of each host unsent while
its ring goes down. The cases are listed below.

=====================  ===========================================================================
Code                   Case
=====================  ===========================================================================
``BUSY``               the bridge is stalled by another host's write to an instrument that
                       acknowledges 2,000 instrument cycles late, past the bridge timeout
``NO_RECORD``          ring-side reset of the node between the first attempt and its retry,
                       ``ATTEMPT_TIME`` 3,000 and ``RETRY_LIMIT`` 2
``NOT_SENT``, up       ``IDLE_MIN`` 1, so no request leaves the controller, ``ATTEMPT_TIME`` 1,500
                       and ``RETRY_LIMIT`` 0
``NOT_SENT``, down     ``IDLE_MIN`` 1 and garbage into the receiver past ``DOWN_TIME``,
                       ``ATTEMPT_TIME`` 8,000 and ``RETRY_LIMIT`` 0
``POLL_TIMEOUT``       a poll that never matches, timeout 6 ticks, interval 2 ticks
``PARTIAL``            broadcast to four members, one with its instrument clock stopped (APB and
                       sequencer) or in instrument reset (TAP), ``ATTEMPT_TIME`` 1,500
=====================  ===========================================================================

Every completion is also checked by the reference model with exactly the
expected code, and a request that ended ``NOT_SENT`` is checked never to
have left the controller. The worst latency and its bound, in core cycles,
measured by ``make test TESTS="tb_latency_refused tb_latency_deadline
tb_not_sent_ring_down"`` are listed below. The worst ``OK`` is the write
that held the stalled bridge in ``tb_latency_refused``.

=====================  ===============  ===============  ===============
Code                   APB              TAP              Sequencer
=====================  ===============  ===============  ===============
``OK``                 8,104 of 16,448  8,099 of 16,448  8,108 of 16,448
``BUSY``               44 of 16,448     35 of 16,448     37 of 16,448
``NO_RECORD``          3,059 of 9,064   3,053 of 9,064   3,047 of 9,064
``NOT_SENT``, up       1,517 of 3,064   1,513 of 3,064   1,515 of 3,064
``NOT_SENT``, down     8,009 of 8,064   8,014 of 8,064   8,009 of 8,064
``POLL_TIMEOUT``       2,807 of 20,048  2,977 of 36,448  3,030 of 36,448
``PARTIAL``            6,006 of 6,048   260 of 126,368   6,190 of 126,368
=====================  ===============  ===============  ===============

A phase that ends at its last deadline (``NOT_SENT``, and ``PARTIAL`` with
a silent member) comes within 60 cycles of its bound, because the bound is
that deadline plus the allowances for the scan, the hand-over and the round
trips. The TAP broadcast ends at once on the ``INST_RESET``
acknowledgement. The bounds
of the TAP and sequencer polls and broadcasts include a sync phase, or
``FAIL_LIMIT`` + 1 for each node of the ring, because those pairs were not
synchronized before.

Node Counters
=============

``node_counters`` drives ``HEC_ERRORS`` and ``CRC_ERRORS`` to 65,535 with
real errors. Bad headers come in runs of 14 at the locked phase, each ended
by a good one, with ALPHA 15, so the node stays in SYNC. The CRC-16 errors
come from reads of the node with a good HEC and a corrupted check byte,
which change nothing else. Each counter is read five events below its
maximum, at its maximum and after 40 more events, against the count of the
testbench model.

``INSERT_DROPS`` would need 65,535 instrument accesses, so it is preloaded:
the test forces the counter register to 65,532 for two cycles and releases
it. Three rounds of real drops follow, two responses each, dropped at
``INSERT_LIMIT`` 40 behind an insertion buffer kept occupied, which take the
counter to 65,534, to its maximum and past it. Reads and an instrument
reset then leave all three counters at 65,535, and a ring-side reset clears
them to zero. The run takes 2.2 million core cycles, 4.3 s under
``make test TESTS=node_counters``.

Seeds
=====

Every test runs one fixed seed. The random and error tests below run
three seeds each in ``make test``. The other unit tests run one or two.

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

Release 1.1
===========

Release 1.1 adds the wavelength-lock controller beside the network. The
network's RTL changes only in the value of its ``ID`` register, which now
reads 0x4D50_0101, and the controller's ``ID`` register reads 0x574C_0101.
The results of the release are listed below, each with the make target
that measured it. The CI figures come from one run of ``.ci/run`` on a clean
checkout, which took 23 minutes on 8 cores. Figures of the network that its
1.1 change cannot move, such as throughput and latency, are those of the
sections above.

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 18

   * - Check
     - Network
     - Wavelength-lock controller
     - Make target
   * - CI tests
     - 148 passed
     - 55 passed
     - ``make test``
   * - Lint and elaboration
     - 14 builds clean, the common wrappers among them
     - 4 builds clean
     - ``make lint``, ``make elab``
   * - Line and branch coverage
     - 98.6 % of lines, 97.3 % of branches
     - 98.5 % of lines, 97.5 % of branches
     - ``make coverage``
   * - Cover points
     - 86 of 86 hit
     - 129 of 130 hit, 1 waived
     - ``make coverage``
   * - Formal proofs
     - 7 proof tasks and 5 cover tasks pass
     - 6 proof tasks and 4 cover tasks pass
     - ``make formal``
   * - Mutants
     - 29 of 30 killed, 1 waived
     - 15 of 15 killed
     - ``make mutants``
   * - Synthesis, slow corner, 2222 ps
     - ``mpsn_ctrl`` +149.6 ps, ``mpsn_node`` +97.6 ps (RTL of 1.0)
     - +1.0 ps
     - ``make synth``
   * - Layout, WC and BC
     - every unit routed with no DRC and no negative slack, each proved
       equal, ``mpsn_csr`` run again on the 1.1 RTL
     - routed with no DRC, setup +171.3/+319.2 ps, hold +61.1/+12.3 ps,
       proved equal
     - ``make pnr``
   * - Synthesized netlist from X
     - the directed test passes on ``mpsn_ctrl``, 32,119 cycles with every
       control output known
     - ``enable_lock`` passes, 233,715 cycles with every control output
       known
     - ``make gl-ctrl``, ``make gl-wlock``

Release 1.2
===========

Release 1.2 adds the laser-array safety monitor and fixes the findings of
the review of release 1.1. In the network a host reset now marks the node
lookups stale only in the cycle that releases that host's reservations
(DR-27, ``tb_tap_reset_held``). The three ``ID`` registers read
0x4D50_0102, 0x574C_0102 and 0x4C53_0102. The results are listed below,
each with the make target that measured it. The CI figures come from one
run of ``.ci/run`` on a clean checkout, which took 1,549 s on 8 cores.
Figures of the network that its 1.2 change cannot move, such as throughput
and latency, are those of the sections above.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Check
     - Network
     - Wavelength-lock controller
     - Safety monitor
   * - CI tests (``make test``)
     - 148 passed
     - 64 passed
     - 62 passed
   * - Lint and elaboration (``make lint``, ``make elab``)
     - 16 builds clean, the common wrappers among them
     - 4 builds clean
     - 3 builds clean (1, 16 and 64 lasers)
   * - Line and branch coverage (``make coverage``)
     - 98.6 % of lines, 97.3 % of branches
     - 98.6 % of lines, 97.6 % of branches
     - 99.8 % of lines, 99.0 % of branches
   * - Cover points (``make coverage``)
     - 86 of 86 hit
     - 129 of 130 hit, 1 waived
     - 45 of 45 hit
   * - Formal proofs (``make formal``)
     - 7 proof tasks and 5 cover tasks pass
     - 6 proof tasks and 4 cover tasks pass
     - 6 proof tasks and 3 cover tasks pass
   * - Mutants (``make mutants``)
     - 29 of 30 killed, 1 waived
     - 15 of 15 killed
     - 15 of 15 killed
   * - Synthesis, slow corner, 2222 ps (``make synth``)
     - ``mpsn_ctrl`` +47.1 ps, one run
     - +22.3 ps, three equal runs
     - +174.3 ps, three equal runs
   * - Layout, WC and BC (``make pnr``)
     - ``mpsn_ring_ctrl`` run again, setup +194.1/+812.5 ps, hold
       +52.3/+13.3 ps, proved equal. The other units keep their 1.1
       figures
     - setup +229.5/+347.4 ps, hold +65.1/+15.5 ps, proved equal
     - setup +156.9/+310.9 ps, hold +57.1/+26.4 ps, trip path 211.6 ps,
       proved equal
   * - Synthesized netlist from X (``make gl-ctrl``, ``gl-wlock``,
       ``gl-lsafe``)
     - the directed test passes, 32,119 cycles with every control output
       known
     - ``enable_lock`` passes, 215,829 cycles with every control output
       known
     - the directed test passes, 972 cycles with every control output
       known

Release 1.3
===========

Release 1.3 adds the monitor-converter sequencer, whose results are given in
the Marengo-PSN Monitor-Converter Sequencer Verification and the README. In
the other three blocks the ``ID`` registers read 0x4D50_0103, 0x574C_0103
and 0x4C53_0103, the assertion and cover statements of the network's units
are named with the ``a_`` and ``v_`` prefixes of the newer blocks, and every
failed check of a testbench now ends its run at once. The final RTL of the
release also scrambles the payload with a key register that steps as the
CRC-16 register, watches the instrument clock in the node bridge with a
raise hold that a ring-side reset also sets, ends the node's queued accesses
behind a held one while the instrument domain is in reset, keeps a
broadcast waiting for a silent node until it is marked
failed, holds a failing delineator lock with the lock moves at the node and
the receiver, and counts a wavelength lock entered and lost in one operation
as a loss of lock. To meet the clock in synthesis, the fault log registers
its count of lost records before the overflow count adds it, each tag timer
of the recovery manager holds the start and the length of its period, and
the receiver steps its key register one payload byte at a time.

On the final RTL the throughput (``make test-long TESTS=tb_throughput``),
the error, paired-error, poll-timeout and resynchronization tests (``make
test`` of ``tb_errors``, ``tb_errors_2``, ``tb_errors_3``,
``tb_paired_errors_1`` to ``_3``, ``tb_poll_timeout``, ``tb_delin``,
``node_delin`` and the three delineator sweeps) gave the figures of section
Targets, the protocol models (``make model``) passed every check with every
finding reproduced, and the wavelength-lock
controller's target tests gave those of the Marengo-PSN Wavelength-Lock
Controller Verification, section Targets. The synthesis, layout,
equivalence and netlist figures of the network and the wavelength-lock
controller in the table below were also measured on the final RTL, and each
layout was signed off with each corner's Liberty files read alone
(Marengo-PSN Layout Sign-off, section Corners).

The CI rows of the table below (tests, lint and elaboration, coverage,
cover points, formal proofs and mutants) come from one run of ``.ci/run``
on a clean checkout of the final RTL with an empty HOME, which took 2,364 s
on 8 cores, with the controller's netlist test and a throughput run beside
it for part of that time. The error, paired-error, poll-timeout and
resynchronization figures were read from the logs of that run, and the
throughput was measured on the final RTL by a run of its own. The layouts
of the controller's host-side units other than the fault log were not made
again, because the changes of the final RTL do not reach them. Their RTL,
like that of the safety monitor and the converter sequencer, is the
release's.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Check
     - Network
     - Wavelength-lock controller
     - Safety monitor
     - Converter sequencer
   * - CI tests (``make test``)
     - 170 passed, 2 known issues (``delin_sweep_delta1``,
       ``delin_sweep_slips``)
     - 67 passed
     - 64 passed
     - 69 passed
   * - Lint and elaboration (``make lint``, ``make elab``)
     - 16 builds clean, the common wrappers among them
     - 4 builds clean
     - 3 builds clean (1, 16 and 64 lasers)
     - 4 builds clean (default, smallest, largest, macros)
   * - Line and branch coverage (``make coverage``)
     - 98.6 % of lines, 97.5 % of branches
     - 98.6 % of lines, 97.6 % of branches
     - 99.8 % of lines, 99.0 % of branches
     - 100.0 % of lines, 100.0 % of branches, 11 points excluded with
       their reasons
   * - Cover points (``make coverage``)
     - 89 of 89 hit
     - 129 of 130 hit, 1 waived
     - 45 of 45 hit
     - 82 of 82 hit
   * - Formal proofs (``make formal``)
     - 7 proof tasks and 5 cover tasks pass
     - 6 proof tasks and 4 cover tasks pass
     - 6 proof tasks and 3 cover tasks pass
     - 9 proof tasks and 5 cover tasks pass
   * - Mutants (``make mutants``)
     - 29 of 30 killed, 1 waived
     - 15 of 15 killed
     - 15 of 15 killed
     - 13 of 15 killed, M77 and M82 proved equivalent
   * - Synthesis, slow corner, 2222 ps (``make synth``)
     - ``mpsn_ctrl`` +169.6 ps, two equal runs, ``mpsn_node`` +128.1 ps
     - +18.1 ps
     - +102.9 ps, two equal runs
     - +26.6 ps, five equal runs
   * - Layout, WC and BC (``make pnr``)
     - every unit routed with no DRC and no negative slack and proved
       equal, the worst at setup +43.9/+245.1 ps (``mpsn_csr``) and hold
       +0.0/+0.0 ps (``mpsn_host_router``, ports wired through), the node
       at setup +535.5/+972.2 ps and the ring controller at +236.2/+838.5
       ps
     - setup +127.2/+292.5 ps, hold +61.0/+16.3 ps, proved equal
     - setup +133.8/+297.8 ps, hold +56.7/+25.5 ps, trip path 198.5 ps,
       proved equal
     - setup +207.5/+770.2 ps, hold +68.3/+31.8 ps, proved equal
   * - Synthesized netlist from X (``make gl-ctrl``, ``gl-wlock``,
       ``gl-lsafe``, ``gl-adcseq``)
     - the directed test passes, 32,135 cycles with every control output
       known, as do the node tests on the synthesized and the routed node
       (``make pnr-gl-mpsn_node``, ``pnr-gl-routed-mpsn_node``)
     - ``enable_lock`` passes, 215,829 cycles with every control output
       known
     - the directed test passes, 972 cycles with every control output
       known
     - the directed test passes, 11,404 cycles with every control output
       known

The known issues of the network follow. Those of the wavelength-lock
controller and of the safety monitor are listed in their verification
documents, section Known Issues.

Known Issues
============

Every failing test, missed target and known weakness of the network is
listed below with its reason. Of the network's tests only
``delin_sweep_delta1`` and ``delin_sweep_slips`` fail, both of class
known-ci, for the reasons given below. Those of the
wavelength-lock controller and of the safety monitor are listed in their
verification documents, section Known Issues.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of the whole controller
     - The controller is laid out unit by unit. Its top-level glue and the
       links between units are timed only by the unit budgets of the SDC.
   * - Latency check
     - TAP and sequencer completions are timed in directed tests without
       injected byte errors, because the random error tests drive APB
       requests only. Requests refused at admission are counted, not
       timed. The check needs the probes of ``dv/tb``, so it runs on the
       RTL only.
   * - Fault log at the top level
     - With four nodes a ring, no top-level test fills a staging queue, and
       the order of records of one cycle across rings and a ``FAULT_HEAD``
       read in the cycle records move are not seen from the ports. These
       are checked by the fault log's unit test and its assertions.
   * - ``INSERT_DROPS`` preload
     - ``INSERT_DROPS`` reaches saturation in ``node_counters`` from a
       forced preload of 65,532, and only its last steps are real drops.
       ``HEC_ERRORS`` and ``CRC_ERRORS`` reach it with real errors.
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
   * - Coverage run
     - ``make coverage`` leaves out the CI tests named in
       ``dv/coverage/left_out.txt``, each with its reason, to keep the CI run
       within 45 minutes. Most are long tests whose every line, branch and
       cover point was also hit by the tests that stay, in the per-test data
       of a coverage run that still held them. The second and third seeds of
       the random and error tests, six 32-channel tests of the
       wavelength-lock controller and ``tb_tap_ticket_wrap`` are left out
       for time alone. All tests of six testbench builds of the companion
       blocks are left out because every point they hit was hit by the tests
       that stay, which saves those builds. Every left-out test runs in
       ``make test``.
   * - Fault records of a broadcast's sync phases
     - The reference model predicts fault records from completions alone.
       For a broadcast that ends ``NOT_SENT`` it expects a ``NOT_SENT``
       record, where the controller writes a ``TIMEOUT`` record of the
       silent node for each unanswered sync phase ("Controller Behaviour",
       Quarantine and fail-fast). No test runs the fault-log prediction
       with such a broadcast. ``ring_bcast_wait_1`` and
       ``ring_bcast_wait_fail0`` check the completion, the sync phases on
       the wire and the failed mark.
   * - Raise hold on a stopped instrument clock
     - The ring side waits eight core cycles after the hold before it ends
       an access itself. The wait covers the hold's path, a raise that beat
       the hold and the synchronizer of the raised flag, and it rests on
       that reasoning. In the simulator the hold acts at once and a raise
       shows within two cycles, so ``bridge_clock_stop`` passed with a wait
       of one cycle as well, in a run of a changed copy made as a probe.
       A hold that meets an instrument edge can leave the request flop
       metastable for part of a cycle, which no simulation shows.
   * - Ring-side reset at a clock restart
     - ``bridge_stop_reset`` reaches a ring-side reset that meets the first
       edge of a restarted instrument clock by forcing the crossing's bits
       other than the abort to arrive 2 ns late, within the one core cycle
       that the constraints allow. The simulator resolves no synchronizer
       late, so the same order of arrival caused by metastability is
       covered only through this model.
   * - Resynchronization at DELTA 1
     - The requirement's DELTA+1 packet times after a garbage burst is
       missed at DELTA 1 in 12 of 6,000 bursts of ``delin_sweep_delta1``,
       worst 41 bytes against 32. One good header that the data forms at a
       false phase reaches DELTA 1, so it can take the lock, or hold a lock
       taken during the burst, until that phase's next bad header. The test
       is of class known-ci.
   * - Resynchronization after a slip
     - The requirements give no bound for a dropped or duplicated byte. The
       specification's bound (DELTA+1 packet times, 34 bytes at DELTA 1) is
       passed in 19 of 900 slips at DELTA 1 and in 1 of 900 at DELTA 2 in
       ``delin_sweep_slips``, worst 50 bytes, and met at DELTA 3 to 15 in
       that run. At DELTA 2 a good header that the data forms at the old
       phase just after a slip can also hold the lock past it. The test is of class known-ci.
   * - Lock moves to a formed header at DELTA 1
     - At DELTA 1 a failing lock moves at its own bad header to the next
       phase in byte order with a count of 1, whatever the counts of the
       others. A reasoned estimate from a model of the rule, not a
       measurement of the design: a long-held lock that sees bad, good, bad
       headers at its phase leaves the true phase in about 15 % of such
       events, roughly 1.5 moves a second on a ring at a byte error rate of
       1e-4. After a dropped byte the lock can move to a phase formed by the
       payload before the true one, and a waiting FINAL is then inserted at
       a false boundary, destroying a packet and the FINAL. A move to the
       phase with the highest count would settle the example worked in
       31 bytes rather than 45.
   * - Insertions at the old phase after a slip
     - A node cannot see a slip upstream before its boundary, so FINALs that
       nodes insert at the old phase after a slip are good headers there and
       delay the move. A reasoned estimate, not a measurement: at DELTA 2
       with two nodes inserting, the receiver settles about 63 bytes after
       the slip against 48. ``delin_sweep_slips`` drives no insertions.
   * - Insertion timing of ring-side results
     - ``node_insert_timing`` times the insertion point from the completion
       cycle for instrument results and node-local compare-and-writes only.
       ``BRIDGE_TIMEOUT``, ``INST_RESET`` and the start of ``INSERT_LIMIT``
       follow the same completion cycle by the design's structure and are
       not timed by a test.
   * - Marked packet split by an insertion
     - After a lock move in the middle of a conversion, a node can insert a
       response at the new phase inside the converted packet. The packet
       carries the failure mark and fails its check either way.
   * - Packets cut by a core reset
     - A packet cut by a core reset after byte 2 to 12 can still check good
       at its node and be applied with the bytes of its tail as data. After
       byte 5 to 12 this holds for one CRC-16 seed in 65,536, which is one
       register address in 65,536 for given other fields, after byte 2 for
       one value in 2^20 of the header bytes of a class, and after byte 3 or
       4 for one in 2^23 (Marengo-PSN Interface Specification, section Cut
       Packets). These are the rates at which any corrupted packet passes the
       checks, and the format cannot remove them. No class of packets passes
       as a whole, as ``pkt_check.py`` counts for every cut and
       ``node_reset_cut`` shows for a write to the node. A packet cut by a
       reset of a node's ring side, whose zero bytes are followed by live
       traffic, is not counted by ``pkt_check.py``.
