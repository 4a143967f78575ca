===============================================
Marengo-PSN Design Review
===============================================

.. sectnum::

Review Table
============

The plan was reviewed before design work by working concrete cases through
it: requests that meet on one register or resource, full queues, errors and
resets in mid-operation, and the budgets. Each finding gives the failing
case, its severity, the fix now in the interface specification (by section
title) and the test or run that covers it. The protocol models are those
of ``dv/protocol`` (``make model``).

The findings of the architecture review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A posted write and a later poll of the same host to one node: the due
       poll read overtakes the write and reports a match before the write.
     - high
     - A tag is allocated only when the host and node pair is free, and poll
       reads and retransmissions follow the same rule ("Controller
       Behaviour", Tags and sequence numbers; "Ordering and Outcome").
     - ``ring_poll_after_write`` passed
   * - DR-02
     - A unicast trim queued after a broadcast leaves first and the broadcast
       then overwrites it.
     - high
     - A broadcast waits for the host's earlier requests on the ring and
       blocks its later ones ("Ordering and Outcome").
     - ``ring_bcast_1`` passed
   * - DR-03
     - A sequencer write admitted before an APB reserve lands after the
       reserve has completed.
     - medium
     - Reservation is checked at tag allocation and a reserve waits for the
       other hosts' tags on the node ("Controller Behaviour", Tags and
       sequence numbers; "Ordering and Outcome").
     - ``tb_reserve_vs_admitted`` passed
   * - DR-04
     - Writes waiting for one busy node fill all 16 tags and starve the
       other hosts.
     - medium
     - Only a request that can be sent gets a tag, from a four-entry window
       per host queue ("Controller Behaviour", Tags and sequence numbers).
     - ``ring_window_busy_node`` passed
   * - DR-05
     - A sequencer read of one node follows a write to another node with no
       order, so a poll skip acts on stale state.
     - medium
     - Fence bit per list entry, always set for a poll with a skip count
       ("Command-List Sequencer").
     - ``seq_1`` and ``tb_seq_sweep`` passed
   * - DR-06
     - A crossing reset on one side replays the held transfer or takes a
       stale toggle as new.
     - high
     - Both halves of every crossing reset together, and a held access ends
       with its reset code ("Resets").
     - ``cdc_handshake_random_1``, ``cdc_handshake_random_2``,
       ``bridge_random_1`` and ``bridge_random_2`` passed; ``mpsn_msg`` for
       the node ring-side reset with an access held across it passed
       (``msg_one_host``, ``msg_node_reset``)
   * - DR-07
     - After a controller reset sequence numbers restart and a retry matches
       a stale record, so a write is answered done and never applied.
     - high
     - Pairs start unsynchronized and a sync op precedes the first request
       ("Controller Behaviour", Tags and sequence numbers; "Node Behaviour",
       The record). The model found the rule incomplete (M-1, M-3, M-7).
     - ``mpsn_msg`` passed (``msg_one_host``, ``msg_ctrl_reset``);
       ``tb_ctrl_reset_stale_record`` passed
   * - DR-08
     - TAP requests in flight at a core reset never complete, and a TAP
       reset reissues an old ticket.
     - high
     - Core reset ends handed-over TAP requests with ``CORE_RESET``, and a
       TAP reset discards its records ("Resets").
     - ``tb_tap_reset`` passed
   * - DR-09
     - A corrupted unicast write is retransmitted after a broadcast of the
       same host and overwrites it.
     - medium
     - The broadcast fence of DR-02 ("Ordering and Outcome").
     - ``ring_bcast_after_corrupted_write`` passed
   * - DR-10
     - A ring out of SYNC fills a shared host queue and stalls the other
       rings.
     - medium
     - One queue per host and ring, and ``RING_DOWN`` for a ring that is
       down ("Controller Behaviour", Tags and sequence numbers and
       Resynchronization).
     - ``tb_ring_down_isolation`` passed
   * - DR-11
     - A request waiting for a slot on a ring that is down has no deadline
       and hangs.
     - high
     - Deadlines start at tag allocation and an unsent tag ends
       ``NOT_SENT`` ("Host Requests and Completions", Retry budget).
     - ``mpsn_table`` passed; ``mpsn_msg`` passed (``msg_one_host``,
       ``msg_ctrl_reset``, ``msg_node_reset``);
       ``ring_not_sent_ring_down`` passed
   * - DR-12
     - After a byte slip the lock stays on the old phase until ALPHA bad
       headers, well past the resynchronization target.
     - medium
     - Phase counts run in every state and the lock moves after two bad
       headers to a phase at DELTA ("Delineation").
     - ``delin_1``, ``delin_2`` and ``node_delin`` passed
   * - DR-13
     - The round trip was counted unloaded, so the 16-tag limit fell below
       the write target.
     - low
     - All tags are in flight, and the attempt time is derived from the
       loaded worst case (architecture, Budgets).
     - ``ring_throughput_1`` passed; ``tb_throughput`` passed above the
       write target under ``make test-long`` (Marengo-PSN Verification,
       Targets)

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-14
     - A two-byte header error equal to the HEC generator changes the
       register address, the CRC-16 covers only the payload, and a write goes
       to the wrong register and is reported done.
     - high
     - The CRC-16 runs over header bytes 0 to 4 with the kind bits as zero,
       and the receiver compares the register address ("Packet Format",
       Payload Scrambling and CRC-16; "Controller Behaviour", Matching).
     - ``node_hec_escape``, ``txrx_hec_escape_1`` and ``txrx_hec_escape_2``
       passed. Not in the models, which treat a caught error as a loss.
   * - DR-15
     - A node that skipped the broadcasts to other groups keeps a stale
       broadcast record, and the retry of a later broadcast with the same
       number is acknowledged without a write.
     - high
     - Every node records every good broadcast, marking non-members not
       applied ("Node Behaviour", Broadcast). The fix is incomplete (M-2,
       M-4).
     - ``node_bcast`` passed; ``mpsn_msg`` passed for one node
       (``msg_one_host``) and for two nodes (``msg_two_nodes``)
   * - DR-16
     - A write accepted by the instrument just before its clock stopped is
       answered ``STALLED`` on retry and then takes effect, so software
       applies it twice.
     - high
     - Retries of the unresolved access are answered PENDING and the phase
       ends ``TIMEOUT`` ("Node Behaviour", Conversion; "Instrument Bridge";
       "Host Requests and Completions", Completion codes). Related holes
       remain (M-5, M-6).
     - ``node_bridge`` passed; ``mpsn_msg`` passed (``msg_one_host``,
       ``msg_ctrl_reset``, ``msg_node_reset``)
   * - DR-17
     - A broadcast of another host in flight overwrites a node after a
       reserve completes.
     - medium
     - A reserve completes only when no other host has a tag or broadcast in
       flight or in quarantine on the node or ring ("Ordering and Outcome").
     - ``ring_reserve_vs_bcast`` passed. Not in the models.
   * - DR-18
     - After a node reset the sync op made no record, so the retry of the
       first write was answered ``NO_RECORD``.
     - high
     - A sync op makes a valid record, not done, and sets the broadcast
       record ("Node Behaviour", The record).
     - ``node_reset_sync_retry`` passed; ``mpsn_msg`` passed
       (``msg_one_host``, ``msg_node_reset``)
   * - DR-19
     - Repeated write data forms a good header at a false byte phase, and
       after a byte slip the lock can move there.
     - medium
     - The payload is scrambled with a key seeded from the CRC-16 state after
       the header ("Packet Format", Payload Scrambling and CRC-16).
     - ``node_false_phase`` and ``txrx_false_phase`` passed. Not in the
       models.

Protocol Model Findings
=======================

The protocol models found the faults below in the first text of the
specification. Each fix is now in the interface specification and in the
models, where a ``FIX_`` constant set to false restores the first text. The
last column names the model, and the target of ``make -C dv/protocol`` that
shows the counterexample with the fix off. With every fix on, the models
found no further fault at the sizes given in Protocol Models,
Configurations.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Found by
   * - M-1
     - Host 0 sends a sync op and the controller is reset before the answer
       returns. The first phase after the reset takes the same tag and
       accepts the old answer as its own.
     - high
     - No tag is allocated until ``QUARANTINE_TIME`` has passed after a core
       reset ("Controller Behaviour", Tags and sequence numbers).
     - ``mpsn_msg``, ``m1``
   * - M-2
     - A node is reset, then the first attempt of a broadcast to its group is
       lost. The retry is acknowledged ``NO_RECORD`` and the acknowledgement
       is counted, so the broadcast ends ``OK`` and was never written.
     - high
     - Only an ``OK`` acknowledgement is counted. Any other code ends the
       broadcast ``PARTIAL``, which makes the host's broadcasts
       unsynchronized ("Node Behaviour", Broadcast; "Controller Behaviour",
       Tags and sequence numbers).
     - ``mpsn_msg``, ``m2``
   * - M-3
     - An rmw read is done with seq s, its compare-and-write (s+1) ends
       ``NOT_SENT`` or ``TIMEOUT`` without reaching the node, and the next
       write wraps back to s. Its first attempt is lost and the retry is
       answered from the cached read, so the write is reported done and
       never applied.
     - high
     - A phase that ends ``TIMEOUT`` or ``NOT_SENT`` makes its pair
       unsynchronized, and the record keeps the op and register address,
       which rule 4 also compares ("Controller Behaviour", Tags and sequence
       numbers; "Node Behaviour", Conversion and The record).
     - ``mpsn_msg``, ``m3``
   * - M-4
     - A non-member misses the broadcast numbers of a whole wrap because
       each broadcast is corrupted after its members. A later broadcast to
       its group with the old number is corrupted before it, and its retry
       matches the stale applied record.
     - high
     - The host's broadcasts become unsynchronized after 64 broadcasts
       since the last synchronization ("Controller Behaviour", Tags and
       sequence numbers).
     - reasoning, then ``mpsn_msg``, ``m4``, on the two-node
       configuration (``msg_two_nodes``)
   * - M-5
     - An access of seq s is held in a stalled bridge, the phase ends
       ``TIMEOUT`` and the next request s+1 is answered ``BUSY``. When s
       completes it sets the record, now holding s+1, done, so a retry of
       s+1 is answered ``OK`` from the cache.
     - high
     - A completing access sets the record done only while the record
       still holds its sequence number ("Node Behaviour", The record).
     - ``mpsn_msg``, ``m5``, with the fix of M-3 also off, because that
       fix alone holds the next request behind a sync op
   * - M-6
     - A write is answered ``STALLED`` (or ``BUSY``) while its retry is
       already on the ring. The controller ends it as not applied, the retry
       reaches the node after the bridge recovers and is queued and applied.
     - high
     - A refusal is cached as the done answer of its request, so a later
       attempt is answered from the cache ("Node Behaviour", The record).
     - ``mpsn_msg``, ``m6``
   * - M-7
     - A broadcast access is held on a stopped instrument clock across a
       controller reset. After the reset the sync op restarts the broadcast
       number, and the late acknowledgement of the old access completes a
       new broadcast with the same number.
     - high
     - A sync op is answered PENDING while the host's queue entry is
       occupied, and drops the host's response still waiting for insertion
       ("Node Behaviour", Conversion and The record).
     - ``mpsn_msg``, ``m7``
   * - M-8
     - The transmitter takes a retransmission in the cycle in which the
       first answer is accepted. The phase counted one transmission, so the
       tag is freed without quarantine and the second answer matches the next
       phase on the tag.
     - high
     - An attempt that the transmitter takes in the cycle the phase ends
       counts as sent ("Controller Behaviour", Quarantine and fail-fast).
     - ``mpsn_table``, ``m8``

Later Changes
=============

Changes to the architecture after the review were worked through the same
way, by a concrete failing case. The changes made for DR-28, DR-29 and
DR-38 to DR-40 were then reviewed again by reviewers who had no part in
them and had only the requirements and the specification. Their findings
are DR-30 to DR-37 and DR-41 to DR-45. The rows are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-20
     - Four rings loaded with window writes at 20 M/s each need about 60
       requests in flight plus queued requests and held completions. A
       64-entry completion FIFO refused pushes, and one ring fell to 6.8 M/s.
     - medium
     - The completion FIFO holds 128 entries in a RAM behind the APB slave
       ("Registers", Control and status registers).
     - ``tb_throughput`` and ``tb_throughput_single``, passed
   * - DR-21
     - At the throughput target a write stayed outstanding while 256 later
       APB requests were accepted, and a new request received its ticket, so
       the two completions could not be told apart.
     - medium
     - The APB slave refuses a request whose ticket is still outstanding
       ("Host Requests and Completions", Completion codes).
     - ``apb_1`` and ``tb_throughput_wrap``
   * - DR-22
     - A node-local write, or a retry answered from the record, is answered
       FINAL in place at the HEC. Payload byte 9 of the request is corrupted
       by a value e before the node, so the node's CRC-16 check fails and
       nothing is committed, but the response leaves with the FINAL status
       and the syndrome of the request. The same e at byte 9 after the node
       cancels it, and the controller completes a write the node never
       applied. At one corrupted byte in 10,000 on every ring this is
       expected within minutes of stress traffic.
     - high
     - A converting node sends the fresh CRC-16 of the bytes it sends, plus
       the failure mark 0x5AC3 when the conversion was not verified. No
       single byte error changes the check by 0x5AC3 ("Packet Format",
       Payload Scrambling and CRC-16, and "Node Behaviour", Conversion).
     - ``node_payload_twice`` (failed on the earlier design),
       ``pkt_check.py`` for the mark, ``tb_integrity_local``,
       ``tb_integrity_replay`` and ``tb_paired_errors_*``
   * - DR-23
     - APB writes node 5, register 0x0123, with data whose first plain
       payload byte reads as FINAL ``OK``. Header byte 3 is corrupted by
       0x10 before node 5 and again after it. Node 5 flips the kind, finds
       the HEC bad and forwards the payload and CRC-16 unchanged. The
       controller finds a good HEC, a good CRC-16 with the kind bits masked
       out, and a matching response, and completes the write as done. A
       lock move in mid-packet after byte 0 leaves the same kind of packet.
     - high
     - The CRC-16 covers the kind bits, so a request payload never checks
       good under a response header. A conversion runs to byte 15 by the
       node's own count, and is verified only with a good HEC, a good
       received CRC-16 and SYNC at its phase from byte 0 to byte 14.
       Otherwise its check bytes carry the failure mark.
     - ``node_hdr_twice``, ``node_lock_move`` (both failed on the earlier
       design), ``node_fresh_check``, ``txrx_kind_swap_*``,
       ``tb_integrity_write``, ``tb_integrity_rmw`` and
       ``tb_integrity_read``
   * - DR-24
     - A TAP request waits at a node whose instrument clock is stopped, and
       255 more TAP requests are accepted. The next one takes the ticket of
       the waiting request, and software cannot tell the two completions
       apart.
     - medium
     - The TAP refuses a request whose next ticket is still outstanding,
       until the Capture-DR that pops that completion ("Test Access
       Port").
     - ``tb_tap_ticket_wrap`` and ``tap_ticket_guard_*`` (all failed on the
       earlier design)
   * - DR-25
     - A node is marked failed in the cycle in which another tag of its ring
       reaches its last deadline. The ring kept the record with the lower
       cause and counted the other as lost, so the ``NODE_FAILED`` record
       never reached ``FAULT_HEAD`` although the log was empty.
     - medium
     - Each ring has a staging queue of eight records in front of the fault
       FIFO. Records of one cycle enter it together in cause order, and one
       record a ring moves to the FIFO every cycle. A record is lost only
       when its staging queue or the FIFO is full ("Registers", Control and
       status registers).
     - ``ring_fault_meet_1`` (failed on the earlier design), ``errlog_1``,
       ``errlog_2`` and the top-level ``tb_faultlog_*`` tests
   * - DR-26
     - A 12-entry list runs on ring 0 node 1 while the instrument holds its
       acknowledge for 60 cycles, and ``SEQ_CTRL`` abort is written while
       a sequencer request is offered to the host 2 ring queue and not yet
       taken. The sequencer drops the request in that cycle, which breaks
       the queue's push handshake, and the entry is neither issued nor
       completed.
     - high
     - A request once offered stays offered through stop and abort until
       its queue takes it, then counts as in flight, and the list ends only
       when no request is held ("Command-List Sequencer").
     - ``seq_1`` to ``seq_3`` (all failed on the earlier design) and
       ``tb_gap_seq_abort``
   * - DR-27
     - The TAP is reset while a TAP poll of 40 ticks and a TAP write are
       still in the core. The TAP port holds its host reset until they end,
       and the engine of every ring took the held reset as a change of its
       node lookups in every cycle, so no ring admitted a request of any
       host. An APB write on another ring completed 15,373 cycles after its
       acceptance, and a poll with a 10 ms timeout could hold every host
       for 10 ms.
     - high
     - A host reset marks the lookups stale only in the cycle in which it
       clears that host's reservations, and clears only reservations that
       the host holds ("Test Access Port").
     - ``tb_tap_reset_held`` (failed on the earlier design), which times
       every APB write accepted on the four rings during the earlier
       session against the retry budget from its acceptance
   * - DR-28
     - Ring 1 carries three nodes of group 0 and ``NODE_COUNT`` gives four,
       with ``ATTEMPT_TIME`` 500, ``RETRY_LIMIT`` 1 and ``FAIL_LIMIT`` 2.
       The first broadcast of host 0 on the ring ended ``TIMEOUT`` with no
       data when the sync phase of node 3 reached its last deadline, and no
       broadcast packet was ever sent. Each later broadcast of the host
       synced every node again and ended the same way until node 3 was
       marked failed, and with ``FAIL_LIMIT`` 0 every one did, for good.
     - high
     - A broadcast's sync op that goes unanswered is sent again on a new
       phase until the node answers or is marked failed. After
       ``FAIL_LIMIT`` + 1 such phases in a row to one node, the broadcast
       ends ``NOT_SENT``, and the nodes that answered stay synchronized
       ("Host Requests and Completions", Retry budget; "Controller
       Behaviour", Tags and sequence numbers and Quarantine and fail-fast).
       With ``FAIL_LIMIT`` 0 no node is marked, so a silent counted node
       ends every broadcast of the host ``NOT_SENT`` after one sync phase,
       with nothing sent, until ``NODE_COUNT`` leaves it out (see DR-36).
     - ``ring_bcast_wait_1`` and ``ring_bcast_wait_fail0`` (both failed on
       the earlier design), ``ring_bcast_absent_1`` and
       ``ring_bcast_short_1``
   * - DR-29
     - A window write of 0x0000_1234 to register 0x0022 of node 1 is cut by
       a core reset after byte 7, and the ring carries zero bytes. The key's
       first 16 bits were the CRC-16 state after header byte 4, so with plain
       bytes 6 and 7 zero the CRC-16 returned to zero and stayed there over
       the zero tail. The node applied 0x0000_03ED, and every read, sync op
       and write below 0x1_0000 cut there checked good as a class.
     - high
     - The key register steps as the CRC-16 register, so over zero plain
       bytes it holds the CRC-16 state, which never reaches zero from a
       nonzero seed. A cut packet now checks good only at the rate of any
       corrupted packet, given per cut position and class ("Packet Format",
       Cut Packets), and the residual is listed under Known Issues.
     - ``pkt_check.py`` (exact counts per cut, class and tail),
       ``node_reset_cut`` and ``tb_reset_cut_write`` (all three failed on
       the earlier design)
   * - DR-30
     - A write is handed over and the instrument clock stops before its
       raise. The timeout meets the stopped clock and the write ends
       ``BRIDGE_TIMEOUT``. A ring-side reset alone follows, and the clock
       runs again. With the clock stopped through the reset the write was
       never raised, but a reset that met the first edge of the restarted
       clock cleared the hold and the abort while the crossing still showed
       the ring side up, and the write was raised and applied.
     - high
     - A ring-side reset sets the raise hold, and the hold stays set until
       the instrument side has seen the reset and dropped every request it
       had not raised. A request handed over before that reset is raised
       after it only by an edge that meets the reset ("Instrument Bridge"
       and its Stopped instrument clock).
     - ``bridge_stop_reset`` (failed on the earlier design in its resets at
       a restart), ``bridge_random_1``, ``bridge_random_2`` and
       ``bridge_clock_stop``, whose check of requests raised after a
       ring-side reset allows one edge
   * - DR-31
     - An access raised before a ring-side reset is held by the instrument.
       The next access is handed over behind it, is raised after it is
       acknowledged, and its clock stops before its own acknowledge and
       stays stopped past its timeout. Were ``inst_req_o`` to stay high from
       one access to the next, the ring side would see no rise since the
       hand-over and end the access ``BRIDGE_TIMEOUT``, and it would be
       applied when the clock runs. The design keeps ``inst_req_o`` low for
       the two instrument cycles in which the next request is taken and
       checked, so the rise is seen and the access completes with its own
       result.
     - high
     - None in the RTL. The port states the gap of at least two cycles
       between accesses ("Ports", Ring node), and assertion
       ``a_inst_req_gap`` checks it.
     - ``bridge_held`` (passed on the earlier design)
   * - DR-32
     - The clock stops between the read's acknowledge and the write of a
       compare-and-write. Were ``inst_req_o`` to fall between them, a hold
       set after the read would keep the write from being raised. The
       design keeps ``inst_req_o`` high from the read's acknowledge to the
       write's, so the hold, which only acts before a raise, never comes
       between them and the pair completes once the clock runs.
     - low
     - None in the RTL. The port and the bridge state that ``inst_req_o``
       stays high between the read and the write ("Ports", Ring node, and
       "Instrument Bridge").
     - ``bridge_held`` (passed on the earlier design)
   * - DR-33
     - Writes of hosts 1 and 2 are queued behind a write of host 0 that the
       instrument holds raised, and the clock stops. The queued writes
       waited for the clock to return, their hosts' retries were answered
       PENDING until their budgets ended ``TIMEOUT``, and both were applied
       after the restart. Behind a write that was not raised they already
       ended ``INST_RESET`` once that write ended ``BRIDGE_TIMEOUT``.
     - low
     - While the node reports the instrument domain in reset, every queued
       access that the bridge has not taken ends ``INST_RESET`` at once,
       also behind an access that the bridge holds ("Instrument Bridge",
       Stopped instrument clock).
     - ``node_stop_queue`` (failed on the earlier design) and
       ``node_clock_stop``
   * - DR-34
     - The TAP reserves the silent node of DR-28, with ``FAIL_LIMIT`` 4,
       while host 0's broadcast waits on it. Had the waiting reserve held
       back the broadcast's next sync phase as a new tag of another host
       for the node, or its broadcast phase as a new broadcast, the
       broadcast would never end, the reserve would never complete, and
       host 0's later requests on the ring would wait behind them. A
       reserve of any other node would hang the same way.
     - high
     - None needed in the RTL. A waiting reserve holds back only requests
       still in the host ring queues and due poll reads. The later phases
       of an admitted request go ahead, and the reserve completes once the
       broadcast has ended and its last tag has left quarantine. The
       specification now says which requests are held back, and that a
       poll is ended ``RESERVED`` by a reserve granted between two of its
       reads ("Ordering and Outcome").
     - ``ring_bcast_reserve_1`` (a reserve at each of the six phases of
       the broadcast, on the silent node and on a member, and one between
       two poll reads, passed on the earlier design as well),
       ``ring_reserve_vs_bcast`` and ``tb_reserve_vs_admitted``
   * - DR-35
     - ``NODE_COUNT`` counts two silent nodes, and firmware clears each new
       failed mark soon after its interrupt. The broadcast marked the first
       node after ``FAIL_LIMIT`` phases and went on to the second. The
       clear made the first node unsynchronized and restarted its count of
       timeouts, so once the second was marked the broadcast went back to
       the first, and the two took turns without end while the broadcast
       held its host's later requests on the ring. A clear within a few
       cycles of the mark sent the broadcast back to the same node for one
       more phase, and it ended ``NOT_SENT``.
     - high
     - A broadcast sends its sync ops in ascending node order and never
       goes back below the node it waits on, which it passes when the node
       answers or is seen failed. A node whose mark is cleared behind it is
       synchronized before the host's next broadcast. The bound of
       ``NODE_COUNT`` x (``FAIL_LIMIT`` + 1) sync phases now holds whatever
       firmware clears. The specification also states that a clear
       restarts the node's count and that a node is marked when the count
       reaches ``FAIL_LIMIT`` or more ("Host Requests and Completions",
       Retry budget; "Controller Behaviour", Tags and sequence numbers and
       Quarantine and fail-fast).
     - ``ring_bcast_clear_1`` (failed on the earlier design, ``NOT_SENT``
       with a clear in the cycle after the mark and no end with a clear 300
       cycles after it)
   * - DR-36
     - A counted node that cannot be marked failed holds every broadcast of
       the host. (a) DR-28's setup with ``FAIL_LIMIT`` 0 ends each
       broadcast ``NOT_SENT`` after one sync phase. (b) With ``FAIL_LIMIT``
       4 a live node whose queue entry for host 0 holds an access raised on
       a stopped instrument clock answers host 0's sync ops PENDING, and
       the TAP's reads of the node clear its count of timeouts. Each
       broadcast of host 0 runs five sync phases and ends ``NOT_SENT``,
       where the requirement expects a broadcast with one silent node to
       count its acknowledgements.
     - medium
     - None in the RTL. ``NOT_SENT`` is a definite outcome: the write was
       applied nowhere and can be issued again, and the wait is bounded by
       ``FAIL_LIMIT`` + 1 phases on the node. Marking the node failed at
       that bound was weighed and not taken. Fail-fast marks a node for
       timeouts in a row over all hosts, and in (b) the node answers the
       TAP, so a mark would end every host's requests to a working node
       with ``NODE_FAILED`` until firmware clears it, for the sake of one
       host's broadcast. In (a) ``FAIL_LIMIT`` 0 is specified to mark no
       node. The requirement's node that never answers is one that misses
       the broadcast phase, which ends ``PARTIAL`` with the acknowledgements
       counted. Both cases are now stated ("Controller Behaviour", Tags and
       sequence numbers), and DR-28 gives the outcome at ``FAIL_LIMIT`` 0.
     - ``ring_bcast_wait_fail0``, which now checks a second broadcast as
       well, and ``ring_bcast_pending_1`` (both passed on the earlier
       design), ``ring_bcast_1`` and ``tb_bcast_silent`` for ``PARTIAL``
   * - DR-37
     - ``NODE_COUNT`` is written during a sync stage, lowered while the
       silent node of DR-28 is retried or raised after the host's
       broadcasts are synchronized. It was not stated when a broadcast
       reads the count, and a raised count unsynchronizes nothing, so a
       node that had missed a whole number cycle would not be synced before
       the next broadcast.
     - low
     - None in the RTL. The count is read each time the next node to sync
       is chosen, so a lowered count ends the wait at the end of the
       current phase. A raised count needs no synchronization. A pair is
       synchronized only by a sync op, which writes the host's current
       broadcast number into the node's record, and after 64 broadcasts or
       a ``PARTIAL`` the host's pairs of all 64 nodes, counted or not, are
       unsynchronized, so a node that the count takes in holds a number at
       most 64 broadcasts old. The specification now states both
       ("Controller Behaviour", Tags and sequence numbers).
     - ``ring_bcast_count_1``, which lowers the count in the second sync
       phase to the silent node and raises it for a node that applied a
       broadcast and then missed 127 (passed on the earlier design)
   * - DR-38
     - ``inst_clk_i`` stops 20 core cycles after a write of host 0 reaches
       node 1, before ``inst_req_o`` rises, with no reset on either side.
       The bridge had no watch of the instrument clock, so its link stayed
       up and the abort at the bridge timeout waited for an instrument
       side that could not answer. The write got no FINAL, host 0 could not
       reach the node, and ``NODE_STATUS[5]`` stayed clear until the clock
       returned.
     - high
     - The ring side counts core cycles without an instrument edge and
       takes the clock as stopped after 48, which it reports within 64
       cycles. At the bridge timeout on a stopped clock it asserts a raise
       hold that reaches the instrument side as an asynchronous clear, and
       answers ``BRIDGE_TIMEOUT`` itself unless the access was raised
       ("Instrument Bridge", Stopped instrument clock).
     - ``bridge_clock_stop``, ``node_clock_stop`` and
       ``tb_clock_stop_queued`` (all three failed on the earlier design),
       ``tb_clock_stop_raised``
   * - DR-39
     - The lock of a node in SYNC moves at DELTA 1 onto a phase one byte
       later after a duplicated byte. ``a_decision_at_hec`` failed on legal
       input, and in the cycle of a move the delineator's byte index still
       counted from the old lock, so a FINAL waiting for insertion was
       inserted at the old phase's boundary inside an idle of the new phase,
       and a conversion could start there as well.
     - high
     - The node starts no packet on the byte after the HEC whose check moved
       the lock, and counts the new phase from the byte after that. The
       receiver ends the old packet in the move cycle and lets a new one
       start. The assertion allows the move cycle ("Delineation").
     - ``node_move_later``, ``node_move_insert`` and ``txrx_move_start``
       (all three failed on the earlier design)
   * - DR-40
     - A garbage burst ends and a payload forms one good header at the old
       phase. The lock moved only after two bad headers in a row, so that
       header reset the count, and the specification had been eased to
       allow one more packet time for each such header, with no cap, and
       DELTA+2 packet times at DELTA 1.
     - medium
     - A bad header that ends a run of DELTA or fewer good headers marks the
       lock failing, and a failing lock moves at its own bad header or at a
       good header of a phase at DELTA. The requirement's DELTA+1 packet
       times is checked with no added time. It is met at DELTA 2 to 15 and
       missed at DELTA 1 (Known Issues), where one good header that the
       data forms is enough to take the lock.
     - ``delin_sweep_bursts`` (failed on the earlier design),
       ``delin_sweep_delta1`` and ``delin_sweep_slips`` (known issues)
   * - DR-41
     - DELTA 1. (a) A long-held lock sees bad, good, bad at its phase. The
       second bad ends a count of 1, so the lock fails and moves to any
       phase holding one good header formed by the data, which a model of
       the rule gave in 614 of 4,000 random streams. (b) Byte 8 of packet 4
       is dropped. The failing lock at phase 5 moves to phase 3, which holds
       one formed header and comes before phase 4 in byte order, so a FINAL
       is inserted at a false boundary and the lock reaches phase 4 45 bytes
       after the slip against 34.
     - medium
     - None in the delineator. DELTA keeps its range of 1 to 15, and the
       specification states that DELTA 1 trusts a single good header and
       that a move at the lock's own bad header takes the next ready phase
       in byte order ("Delineation"). Both cases
       are listed in the verification document, section Known Issues.
     - ``delin_sweep_delta1`` and ``delin_sweep_slips`` (known-ci) cover
       the class; neither case was run as given
   * - DR-42
     - DELTA 15. A bad header at a lock whose count is 15 was read as
       ending a count of DELTA or less, making the lock failing, against the
       rule that a single header error of a held lock never moves it.
     - medium
     - The specification's wording only. The delineator takes a count of 15
       as held at every DELTA, and the rule now says that only a count that
       did not hold the lock makes it failing ("Delineation").
     - none
   * - DR-43
     - DELTA 2, a slip under load. Nodes A and B both have a FINAL waiting.
       A inserts F1 at its now false boundary at the old phase, and B sees
       F1 as a good header there and inserts F2. The receiver counts both as
       good headers at the old phase and settles about 63 bytes after the
       slip against 48.
     - medium
     - None, because a node cannot see the slip before its boundary. The
       effect is stated ("Delineation") and listed
       in the verification document, section Known Issues.
     - none
   * - DR-44
     - The failing flag after a move or an entry to SYNC was not stated. At
       DELTA 1 a lock that moves on the first good header of phase N either
       stays there or moves on to a phase F whose payload forms a good header
       seven bytes later.
     - low
     - The specification states that a move and an entry to SYNC clear the
       flag, as the delineator does, so a new lock fails only at a bad
       header of its own phase ("Delineation").
     - none
   * - DR-45
     - The insertion boundary could not be predicted for results made on
       the ring side (``BRIDGE_TIMEOUT`` on a stopped clock, ``INST_RESET``,
       node-local compare-and-write FINALs and broadcast acknowledgements),
       nor the start of ``INSERT_LIMIT``, nor the effect of a request of the
       same host between decision and commit.
     - low
     - The rule counts from a completion cycle defined for every final
       answer, and ``INSERT_LIMIT`` from the same cycle. The one-cycle
       uncertainty of the crossing is stated for instrument results
       ("Queue and insertion").
     - ``node_insert_timing``, for instrument results and node-local
       compare-and-writes, passed. ``BRIDGE_TIMEOUT``, ``INST_RESET`` and
       the ``INSERT_LIMIT`` start are not timed by a test

Wavelength-Lock Controller
==========================

The plan of the wavelength-lock controller was reviewed in the same way
before design work, and its findings WL-01 to WL-05 are fixed in the plan
from which the specification was written. The specification (Marengo-PSN
Wavelength-Lock Controller Specification) was then reviewed on its own, by
working concrete cases through its cycle rules and recomputing the loop
figures of the reset profile on the ring model of its Targets section. Those
findings are WS-01 to WS-13. WS-14 was found by a top-level test. The
review of release 1.1 found WR-01 to WR-04. Section names in the Fix column
are those of that specification.

The findings of the plan review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WL-01
     - A signed 32-bit Q16.16 integrator ends at code 32,767. A peak found
       at code 40,000 wraps or saturates the preset, and no ring resonating
       in the upper half of the heater range can lock.
     - high
     - The integrator is signed 34 bits in Q18.16, and the window bounds and
       the proportional sum are formed at the same width ("Servo").
     - ``wlock_wl01_range`` (resonance 128 codes from each end and at
       32,768)
   * - WL-02
     - With 32 channels, ``SLOT_CYCLES`` 16 and ``ADC_TIMEOUT`` 508, a
       response at cycle 506 and the channel's skipped slot at 512 both
       entered the engine, and the second write-back erased the first.
     - high
     - A channel is served only when its previous operation has written
       back and its latest code was accepted. A skipped slot makes no event,
       and the timeout is limited below a frame ("Scheduling").
     - ``wlock_wl02_timeout_edge``, the ``wlock_sched`` proof
   * - WL-03
     - The DAC holds ready low for ``MISS_LIMIT`` + 1 frames, every slot is
       skipped and counted as a missing sample, and all locked channels
       enter FAULT with reason ADC.
     - high
     - Only timeouts and flagged responses count toward ``MISS_LIMIT``.
       Skipped slots pause the loop and set a status bit ("Scheduling",
       "Dither and Demodulation").
     - ``wlock_wl03_dac_stall``
   * - WL-04
     - With a DAC queue full behind a stalled DAC, ``hold_i`` rises and the
       bare-bias codes have no room, so heaters stay dithered through the
       hold or the engine stalls.
     - high
     - A code table with the latest code and a pending bit a channel,
       drained round-robin, replaces the queue ("Code Table").
     - ``wlock_wl04_hold_stall``
   * - WL-05
     - One ``SLEW`` served the servo and MOVE. A neighbour's park move at 8
       codes a frame moves a locked channel through the crosstalk faster
       than it may follow.
     - medium
     - MOVE has its own ``MOVE_STEP``, with the limits of "Servo Profiles"
       on ``MOVE_STEP`` and ``SWEEP_STEP``.
     - ``wlock_wl05_neighbours``, ``wlock_wl05_neighbours_long``

The findings of the specification review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WS-01
     - With KP 2048 and KI 16384 the loop gain per update is 1.42 plus
       twice 0.18, a margin of 13 %. After a hold release all neighbours
       restart in step, the crosstalk and the neighbours' dither raise the
       common-mode gain by about 20 %, and 8 to 32 channels oscillate with
       ``|e|`` about 210 and never lock.
     - high
     - Reset profile KP 0 and KI 12800, a gain of 1.11 with margin for the
       common mode ("Servo Profiles").
     - ``wlock_hold_target``, ``wlock_acquire``
   * - WS-02
     - A tick that carries both a change of ``hold_i`` and a grant enters
       HOLD and drops the grant, and the token stays taken with no holder.
     - high
     - A grant is given only on a tick with ``hold_i`` unchanged, and an
       unused grant releases the token ("Sweep Token").
     - ``wlock_hold_pin`` and ``wlock_random_*`` under the scoreboard
   * - WS-03
     - ENABLE or RESTART with ``hold_i`` taken high puts a held channel in
       QUEUED, and it sweeps while held.
     - medium
     - The hold rule is applied at the end of every operation ("Hold").
     - ``wlock_engine_random_*``, ``wlock_hold_pin``
   * - WS-04
     - With the tracking lag of the reset loop, a channel beside a sweeping
       or moving neighbour sees ``|e|`` of 51 to 64, above ``LOCK_THRESH`` 48,
       and cannot lock during the neighbour's sweep.
     - medium
     - ``LOCK_THRESH`` 88, and the Acquisition target is stated per channel
       ("Targets").
     - ``wlock_acquire``
   * - WS-05
     - A sweep over the whole code range moves each neighbour's resonance by
       3,275 codes, and a locked neighbour near a window edge re-acquires.
     - medium
     - A limit for software on the sweep range against the neighbours'
       window margins ("Servo Profiles").
     - no test, a limit for software, and the closed-loop tests use sweep
       ranges around each resonance
   * - WS-06
     - Rail by equality with the window edge counts a resonance 0.3 codes
       inside the window as rail, and it faults after four re-acquisitions.
     - medium
     - Rail tests the code asked for before the anti-windup clamp, outside
       the window ("Servo"). The Range target is stated 128 codes from each
       end.
     - ``wlock_faults`` (rail), ``wlock_wl01_range``
   * - WS-07
     - The event FIFO depth was not given. Sixteen held ADC answers behind a
       channel in flight overfill a short FIFO and drop an event.
     - medium
     - One entry a channel, which cannot overflow ("Events").
     - the ``wlock_sched`` proof (``p_fifo_bound``)
   * - WS-08
     - The two-bit request count returns after four requests, so a response
       five frames late, or one from before a reset, can match a new
       request.
     - medium
     - A port rule: the ADC answers within three frames or never, and drops
       its requests when the block is reset ("ADC Requests").
     - no test, a rule of the port
   * - WS-09
     - After a reset the block took every heater as code 0, so a first code
       of 0 was never written.
     - medium
     - The first output code of a channel after reset is always written
       ("Output Code").
     - ``wlock_reset_mid``, ``wlock_regs``
   * - WS-10
     - A failed sweep or FAULT leaves the heater at the sweep end.
     - low
     - None. FAULT keeps the bias so that software can read where the
       channel stopped, and DISABLE parks it.
     - not applicable
   * - WS-11
     - ``ERR_SHIFT`` in the same register as K and N was not latched, so a
       write in mid-update scaled one update's error by the new shift.
     - low
     - ``ERR_SHIFT`` is latched at the update start ("Dither and
       Demodulation").
     - ``wlock_engine_random_*``, ``wlock_mid_update``
   * - WS-12
     - For a detuning of 330 to 677 codes ``|e|`` stays below ``UNLOCK_THRESH``
       and the power above the loss limit, so a channel stays LOCKED while
       far off.
     - low
     - None at first, because the unlock and loss rules were those of the
       plan. Fixed by WR-02.
     - ``wlock_false_lock_jump``
   * - WS-13
     - The 24-cycle window bound holds only with at most one ADC response in
       any ``SLOT_CYCLES`` cycles.
     - low
     - The condition is stated with the target ("Access", "Targets").
     - ``wlock_apb_waits``
   * - WS-14
     - Window reads of one channel at a steady pace fell on its slot start
       every frame, and the channel made no request for 2.3 million cycles.
     - high
     - A channel is tried in every cycle of its slot, and a skip is counted
       only in its last cycle ("Frame").
     - ``wlock_poll_starve`` (60 frames of back-to-back reads, 60 requests,
       no skip), the ``wlock_sched`` proof

The findings of the release 1.1 review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WR-01
     - With the reset sweep range, the whole code range, a sweep runs on to
       ``SWEEP_STOP`` and the move back to the peak takes about 190
       updates, so 5 channels miss the Acquisition target of 32 updates from
       the end of their sweep.
     - medium
     - A sweep ends at its first resonance: once the held peak has reached
       ``MIN_PEAK``, the first step whose power is below half of it ends the
       sweep and the move to the peak begins ("Sweep"). A sweep that
       reaches ``SWEEP_STOP`` ends as before. The comparisons are registered
       a stage ahead of the mode stage.
     - ``wlock_sweep_first_peak``, ``wlock_sweep_falling_start``,
       ``wlock_sweep_two_peaks``, ``wlock_acquire_reset_small``
   * - WR-02
     - A LOCKED channel detuned by about 330 to 677 codes keeps ``|e|``
       below ``UNLOCK_THRESH``, where the error is quantized to zero in the
       tail, and its power above the loss limit of an eighth of the peak, so
       it stays LOCKED with its bias far off the resonance (WS-12).
     - medium
     - The reset ``LOSS_SHIFT`` is 1, a loss limit of half the peak power
       ("Servo Profiles"). A resonance jump of more than FWHM/2 takes the
       channel out of LOCKED with the UNLOCKED event, by a re-acquisition
       within ``LOSS_COUNT`` + 1 updates above 7/8 FWHM and by the unlock
       rule below it, where the servo pulls the bias back before the loss
       run is full ("Targets").
     - ``wlock_false_lock_jump``
   * - WR-03
     - A LOCKED channel that enters FAULT on an empty window at an update
       start, or on ``MISS_LIMIT`` missing samples, sets neither UNLOCKED
       nor its lock-loss count, so software sees no loss of lock.
     - medium
     - Every exit from LOCKED made by a sample or missing-sample event is a
       loss of lock, which sets UNLOCKED and counts one lock loss. Exits by
       a command or by hold do neither ("Loss of Lock").
     - ``wlock_unlock_on_fault``
   * - WR-04
     - Synthesis met the clock by +1.0 ps on the path from ``dac_ready_i``
       through the round-robin pick into the code table, and changes
       elsewhere in the text moved the report by tens of picoseconds.
     - medium
     - The code table drains into a pair of output registers, the DAC port
       register and a second register behind it, and gives up its
       round-robin pick whenever the second register is empty. The pick and
       the pending bits depend on registers only, ``dac_ready_i`` only
       enables the pair and selects its inputs, and the port still
       transfers back to back ("Code Table", "Cycle Timing"). The paths
       next in line were cut as well: the servo's gains are shifted ahead of the
       products, whose row selects come registered from the error stage,
       the mode stage's power comparisons are registered at S3, and an
       unchanged output code is stored again without a compare.
     - ``wlock_dac_ready_latency``, and ``make synth-mpsn_wlock`` (worst
       slack +57.6 ps in three runs)

Laser-Array Safety Monitor
==========================

The plan of the laser-array safety monitor was reviewed in the same way
before design work, and its findings LS-01 to LS-05 are fixed in the plan
from which the specification (Marengo-PSN Laser-Array Safety Monitor
Specification) was written. Section names in the Fix column are those of
that specification.

The findings of the plan review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LS-01
     - An interlock pulse reached the core at the edge of an accepted ENABLE
       of an OFF laser. The global fault took only lasers that were not OFF
       into FAULT, so the laser entered STARTING and ran, once the catcher
       had cleared, with INTERLOCK latched and no CLEAR_GLOBAL. An
       over-limit sample completing at the edge of an accepted CLEAR lost
       its cause in the same way.
     - high
     - A cause latching at an edge beats any command decided for that edge.
       A laser enabled at the edge of a global rise enters FAULT with
       GLOBAL, and a CLEAR clears the older causes only, so the laser stays
       in FAULT with the new one ("States", "Causes", "Meeting Rules").
     - ``lsafe_ls01_offsets`` (ENABLE and CLEAR at offsets -4 to +4 cycles
       from the interlock rise and from edge 4 of an over-power sample),
       ``lsafe_meet``, ``lsafe_random_1`` to ``_3``
   * - LS-02
     - Lasers 0 to 3 share a group and laser 0 has scope GROUP. Laser 0
       trips while lasers 2 and 3 are OFF. The spread acted once, so ENABLE
       of lasers 2 and 3 and CLEAR of laser 1 were accepted with laser 0
       still in FAULT. The other lasers also fell 3 to 5 cycles after the
       tripped one, since the trip reaches the core through a synchronizer.
     - high
     - A group, or the whole array, is held from registered state while a
       hold source of scope GROUP or ALL is in FAULT. ENABLE of a held laser
       is refused, a GROUP fault cannot be cleared while held, and a GROUP
       fault never spreads again. The spread target counts one edge from
       the source's cause latching and five cycles from the trip line
       falling ("Spread by Scope", "Targets").
     - ``lsafe_ls02_hold``, ``lsafe_scope``, ``lsafe_target_spread``,
       ``lsafe_target_spread_wide`` (one edge from the cause, five cycles
       from the trip line)
   * - LS-03
     - The key lock guarded every register but state, causes and samples,
       the lock register among them. The lock could not be opened, a laser
       could not be disabled with the lock closed, and a level interrupt
       could not be acknowledged.
     - medium
     - ``LOCK``, DISABLE, the write-one-to-clear events, ``IRQ_ENABLE`` and
       the counters are always writable. The key value opens the lock and
       any other value closes it ("Key Lock").
     - ``lsafe_ls03_lock``, ``lsafe_lock``
   * - LS-04
     - With ``ref_clk_i`` at 25 MHz the core watch started within 3 core
       cycles of reset, while the reference domain sent its first toggle 35
       to 72 core cycles later. A tight reset limit raised REF_CLOCK after
       nearly every reset, and CLOCK had the same start-up offset.
     - medium
     - The reset limits cover the start-up time and one toggle at every
       allowed ratio: ``CLK_LIMIT`` 64 reference cycles and ``REF_LIMIT``
       128 core cycles. No watch waits for a first toggle ("Resets",
       "Global Faults").
     - ``lsafe_ls04_reset_ratio`` (eight resets at 25 and 112.5 MHz),
       ``lsafe_target_startup`` (18 resets at six ratios)
   * - LS-05
     - With ``clk_i`` stopped the reference-domain latch turned every laser
       off, but ``fault_o`` came from a core register that cannot change
       without ``clk_i``, so the lasers went dark with no fault reported.
     - medium
     - ``fault_o`` is the OR, in a gate cell, of the core fault register and
       the reference-domain CLOCK latch ("Events, Record and Interrupt").
     - ``lsafe_ls05_fault_stopped``, ``lsafe_target_clk_stop``,
       ``lsafe_reset_domains``

Monitor-Converter Sequencer
===========================

The plan of the monitor-converter sequencer was reviewed in the same way
before design work, and its findings AS-01 to AS-05 are fixed in the plan
from which the specification (Marengo-PSN Monitor-Converter Sequencer
Specification) was written. Section names in the Fix column are those of
that specification.

The findings of the plan review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 30 8 30 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AS-01
     - The scan dispatched in list order and waited on a full slot. With
       lasers 0 to 3 routed to converter 0, lasers 4 to 7 to converter 1,
       and so on, and the list in laser order, converters 1 to 3 stood idle
       behind converter 0's slot. The last entry went out after about 52
       job times, against the scan bound of 17.
     - high
     - Each converter takes its own entries of a pass in list order, and no
       converter's entries wait on another converter's slot. A pass ends
       when every converter has taken its last entry ("Scan").
     - ``adcseq_as01_scan_grouped`` (list in laser order, routes grouped by
       converter), ``adcseq_target_scan``
   * - AS-02
     - A host read of the calibration window took the table's only read
       port ahead of the pipeline. Each read added a cycle to a result, and
       reads every third cycle broke the one-result-a-cycle and latency
       targets.
     - high
     - The pipeline keeps the read port first. Only conversion results read
       the table, at most one per converter in any 20 cycles, so a host
       read waits at most ``NumConv`` + 2 cycles. The pipeline bound is 10
       cycles alone and ``NumConv`` + 11 always, host reads included
       ("Calibration Window", "Budgets and Targets").
     - ``adcseq_as02_cal_reads`` (eight converters under full load with
       back-to-back host reads), ``adcseq_target_pipeline``
   * - AS-03
     - The wavelength-lock controller times a request out and asks for the
       channel again in its next frame. A stopped converter, not yet at
       ``FAIL_LIMIT``, held its queue while copies of timed-out requests
       piled up, the queue filled, the intake held ready low, and the
       channels of healthy converters skipped their slots while the fault
       lasted.
     - high
     - A channel has at most one queued job. A new request of a channel
       whose job is still queued takes over its place and tag, and the
       replaced request ends at once with an error response, which the
       client drops as unmatched ("Lock Intake").
     - ``adcseq_as03_stopped_conv`` (a converter stopped, the client timing
       out faster than the converter fails), ``adcseq_lock_replace``
   * - AS-04
     - A conversion was aborted at its timeout, the converter ignored the
       abort, and its end of conversion came after the next job had
       started and was taken as that job's result. A ring monitor reading
       reached the safety monitor as a laser's POWER sample, and results
       could stay shifted by one. A spurious end mid-conversion did the
       same.
     - high
     - Each converter has a window, and only an end inside it is a result.
       An early end is an error. After an abort, an early end or a reset
       the converter starts again only after ``CONV_MAX`` cycles with no
       end of conversion, and failed conversions of every kind count
       toward ``FAIL_LIMIT`` ("Failures", "Quiet Periods").
     - ``adcseq_as04_late_ends`` (late ends after an abort, an ignored
       abort, spurious ends before and inside the window),
       ``adcseq_early_end``, ``adcseq_quiet_end``, ``adcseq_timeout_abort``
   * - AS-05
     - At ``AdcW`` 16 the mean reaches 65,535, and with an offset of -1 a
       17-bit difference wrapped to -65,536 and clamped to 0. An
       over-range CURRENT sample reached the safety monitor as a good 0, so
       OVER_CURRENT could never trip.
     - high
     - The difference is 18 bits signed and the multiply 18 by 16 bits, in
       two stages ("Calibration Entries", "Result Pipeline").
     - ``adcseq_as05_cal_extremes`` (every extreme at ``AdcW`` 16),
       ``adcseq_target_calibration``
