===============================================
Marengo-PSN Architecture
===============================================

.. sectnum::

Block Structure
===============

The controller ``mpsn_ctrl`` contains the host ports, the CSR block and four
identical ring controllers ``mpsn_ring_ctrl``. The ring controllers share
nothing but the host ports, the completion router, the CSR block and the poll
timebase. A ring node ``mpsn_node`` contains the ring datapath, the shared
delineator and the instrument bridge. The packet format, register map and
port behaviour are given in the interface specification. This document
describes how the units are built and how they connect.

The controller units and their files are listed below.

==================  ====================  =================================================================
Unit                Module                Function
==================  ====================  =================================================================
top                 ``mpsn_ctrl``         host ports, CSR block, four ring controllers
APB slave           ``mpsn_apb_slave``    decode, descriptor staging, completion FIFO
CSR block           ``mpsn_csr``          configuration, status views, counters
host ring queues    ``mpsn_host_router``  request routing by ring, completion routing to hosts
timebase            ``mpsn_timebase``     poll tick every ``TICK_DIV`` cycles
TAP                 ``mpsn_tap``          1149.1 controller, PACKET register, crossings, completion entries
sequencer           ``mpsn_seq``          list RAM, issue with fences and skips, completion queue
fault log           ``mpsn_error_log``    32-entry fault-record FIFO, lost-record count
ring controller     ``mpsn_ring_ctrl``    engine, transmitter, receiver, recovery of one ring
transaction engine  ``mpsn_engine``       host queues, tag allocation, tag table, operations
engine parts        ``mpsn_engine_*``     queue, pairs (sequence, sync and busy state), table, send, poll
packet transmitter  ``mpsn_tx``           slot framing, scrambling, HEC and CRC-16, idle fill
response receiver   ``mpsn_rx``           delineation, checks, classification, tag match
recovery manager    ``mpsn_recovery``     deadlines, quarantine, fail-fast, resynchronization
delineator          ``mpsn_delin``        16-phase HEC delineation, shared with the node
==================  ====================  =================================================================

The node units are listed below.

====================  ====================  ========================================================
Unit                  Module                Function
====================  ====================  ========================================================
top                   ``mpsn_node``         reset synchronizers, ring side, bridge
ring datapath         ``mpsn_node_ring``    forwarding, conversion, rewrite, commit
records               ``mpsn_node_record``  decision rules, records, queue entries, bridge hand-over
insertion             ``mpsn_node_insert``  insertion slots, packet build, 16-byte buffer
node-local registers  ``mpsn_node_regs``    registers with address bit 15 set, counters
instrument bridge     ``mpsn_node_bridge``  crossing, bridge timeout, abort, instrument port
====================  ====================  ========================================================

Common wrappers sit in ``rtl/common``: the synchronizer ``mpsn_cdc_sync``,
the reset synchronizer ``mpsn_rst_sync``, the handshake crossing
``mpsn_cdc_handshake``, the flop FIFO ``mpsn_fifo``, the RAMs
``mpsn_ram_1p`` and ``mpsn_ram_1r1w`` and the clock gate
``mpsn_clock_gate``.

Ring Controller
===============

Engine and transmitter
----------------------

The engine owns the tag table and is its only writer. It selects the next
packet to send, in the order retransmission, due poll read, new phase in tag
allocation order, and offers it to the transmitter with the plain payload.
The transmitter takes at most one packet per slot and adds flush idles and
the idle minimum ahead of the engine's offer. The interface is given below.

==============  ====  =========  =========================================
Signal          Dir   Type       Meaning
==============  ====  =========  =========================================
``pkt_valid``   e->t  logic      a packet is offered
``pkt``         e->t  ``pkt_t``  header and plain payload
``pkt_ready``   t->e  logic      taken in this cycle, at a slot start
``flush``       r->t  logic      pulse, send ``flush_len`` idle packets
``flush_busy``  t->r  logic      a flush is in progress
==============  ====  =========  =========================================

The transmitter sends one packet every 16 cycles. It registers the offered
packet at the slot start, computes the scrambling key and CRC-16 seed from
the header, and emits one byte per cycle, inserting the HEC at byte 5 and
the CRC-16 at bytes 14 and 15.

Receiver and engine
-------------------

The receiver delineates the stream with ``mpsn_delin``, checks the HEC and
the CRC-16, descrambles the payload with a key register that is loaded at
the HEC and makes eight steps for each payload byte, and compares each FINAL response with
the entry of its tag in ``tag_view`` (type ``tag_view_t``), which the engine
exports as registers. It passes to the engine only packets that pass both
checks and match: a FINAL response of a waiting tag (``RxFinal``), a
broadcast acknowledgement (``RxAck``), an unserved request of a waiting tag
(``RxUnserved``) and a returned broadcast (``RxBroadcast``). It counts the
rest as stale. The engine checks every event again against the tag state in
the cycle it applies it, so an event for a tag that ended in the same cycle
is dropped and counted as stale.

=============  ====  ==================  =====================================
Signal         Dir   Type                Meaning
=============  ====  ==================  =====================================
``tag_view``   e->r  ``tag_view_t[16]``  state and header fields of each tag
``evt_valid``  r->e  logic               one event
``evt``        r->e  ``rx_evt_t``        kind, header, status and data
``state``      r->*  ``delin_state_e``   delineation state
=============  ====  ==================  =====================================

Engine and recovery manager
---------------------------

The recovery manager keeps the attempt deadlines and quarantine timers of the
16 tags, the fail-fast counters of the 64 nodes and the resynchronization
state of the ring. It reports events to the engine, which applies them to
the tag table. A response accepted in the same cycle as the last deadline of
its tag completes the phase with the response.

==============================  ====  ==========  ===========================================
Signal                          Dir   Type        Meaning
==============================  ====  ==========  ===========================================
``alloc_valid``, ``alloc_tag``  e->r  logic, tag  a phase started on this tag, time t0
``end_valid``, ``end_tag``      e->r  logic, tag  the phase of this tag ended
``end_quarantine``              e->r  logic       the ended tag must be quarantined
``deadline_valid``              r->e  logic       an attempt deadline of a waiting tag passed
``deadline_tag``                r->e  tag         its tag
``deadline_last``               r->e  logic       it is the last deadline, t0 + (R+1) x T
``release_valid``               r->e  logic       a quarantine ended
``release_tag``                 r->e  tag         its tag, free again
``result_valid``                e->r  logic       a unicast phase ended
``result_node``                 e->r  node        its node
``result_timeout``              e->r  logic       it ended with ``TIMEOUT``
``failed``                      r->e  logic[64]   failed node bitmap
``ring_up``                     r->e  logic       tags may be allocated
``ring_down``                   r->e  logic       new requests end ``RING_DOWN``
==============================  ====  ==========  ===========================================

At most one of ``deadline_valid`` and ``release_valid`` is raised per cycle,
and a deadline is raised only for a tag that the recovery manager holds as
waiting. The engine raises ``end_valid`` for every tag whose phase ends,
whatever the cause, in the cycle the tag leaves the waiting state.

A broadcast's sync phase that reaches its last deadline with its sync op
sent ends the phase but not the request while the count of unanswered sync
phases to that node is below ``FAIL_LIMIT``. The tag is quarantined with its
continuation, the timeout result goes to the recovery manager, and the
broadcast moves to a free tag as the compare-and-write of an rmw does. The
count restarts when the broadcast's next phase names another node. The next
node to sync is held stale until every timeout result has reached the
recovery manager and the failed map it may change has been seen, so a node
marked failed by the last result is skipped.

A ring has one broadcast in flight at a time, so the state of its sync stage
is kept once per ring, beside the pair state, and not in the tag slots. It
holds the count above with the node it counts, and the lowest node the
stage may still sync. The admission of a broadcast sets that node to 0, the
start of each sync phase to the phase's node, and it moves one node up when
that node answers or is seen failed. Only nodes from there up are
candidates, so a node whose failed mark is cleared behind the stage waits
for the host's next broadcast.

Ring controller ports
---------------------

The ports of ``mpsn_ring_ctrl`` are listed below.

=====================  ===  =================  =================================================
Port                   Dir  Type               Meaning
=====================  ===  =================  =================================================
``clk_i``, ``rst_ni``  in   logic              core clock and synchronized reset
``cfg_i``              in   ``ring_cfg_t``     configuration from the CSR block
``tick_i``             in   logic              poll timebase tick
``resync_i``           in   logic              pulse, resynchronize this ring
``failed_clear_i``     in   logic[64]          pulse per node, clear the failed mark
``host_reset_i``       in   logic[3]           a host port is in reset, release its reservations
``req_valid_i``        in   logic[3]           request of each host for this ring
``req_i``              in   ``host_req_t[3]``  the requests
``req_ready_o``        out  logic[3]           the host's ring queue takes the request
``cpl_valid_o``        out  logic              a completion
``cpl_o``              out  ``host_cpl_t``     the completion
``cpl_ready_i``        in   logic              the completion router takes it
``status_o``           out  ``ring_status_t``  status for the CSR views
``events_o``           out  ``ring_events_t``  one-cycle counter events
``tx_data_o``          out  byte               ring transmit byte
``rx_data_i``          in   byte               ring receive byte
=====================  ===  =================  =================================================

Host ring queues hold eight requests per host and ring. The engine reads
the first four entries of each queue as its admission window. The
eligibility of each window entry is registered, and the round-robin pick
works from that register a cycle later, which is exact because only an
admission makes an entry ineligible. The picked request is written into the
free tag every cycle, and only the slot state and the completion notice
wait for the admission decision, so an admission takes three cycles and
the engine can admit one request every third cycle.

The receiver presents an event two cycles after byte 15 of its packet and a
bad-header count at byte 7. The tag table matches the event against its slot
in one cycle and applies it in the next, after each tag has checked its own
state again, so an event takes effect three cycles after byte 15. Admission
uses reserved, owner and failed lookups taken a cycle ahead, and waits one
cycle when a reserve grant, a host reset, a failed-mark clear or a timeout
result may have changed them. The recovery manager scans the 16 tags in a read
stage and a compare stage, so a deadline or a quarantine release acts 1 to
16 cycles after its time. Each tag holds the start and the length of its
running attempt or quarantine, and the read stage adds the two for its due
check. ``ATTEMPT_TIME`` and ``RETRY_LIMIT`` are taken per tag when it is
allocated. The first slot of the transmitter starts two cycles after reset,
and the flush after reset is requested in the second cycle after it.

Host Ports
==========

The APB slave answers writes, window writes and reads of the descriptor,
ticket and completion registers without a wait state and other register
reads with one, so a window write and a completion read take four cycles.
The 128 completion entries are held in the 1R1W RAM wrapper, and the oldest
one or two are prefetched into registers, so a completion is readable at
``CPL_HEAD`` two cycles after it leaves the host router. A completion pop is
decided when the transfer is captured and applied in its access cycle.
It decides a push from the target queue's ready in the cycle it captures the
transfer and raises the request one cycle later, which holds because a
queue that is ready stays ready until its host pushes.

The TAP runs its state machine on ``tck_i`` with ``trst_ni`` taken directly,
and hands requests to the core and completions back through two handshake
crossings. Eight completion entries on the TCK side are reserved at
Update-DR. The ticket carried through the rings is the entry index, and the
TAP restores its own ticket when the completion arrives. Because an
outstanding TAP ticket always sits in one of the eight entries, the TAP
compares its next ticket with theirs and refuses a request whose ticket is
still held, where the APB slave keeps a 256-bit map. A session bit
carried with each request lets the TAP discard the completions of requests
sent before a TAP reset.

Each ring controller passes the fault records of a cycle, one from each
source, through a register to its own staging queue of eight records in the
fault log. A record takes the place given by its cause number, so records of
one cycle enter together in cause order. Every cycle the oldest record of
each queue moves to the 32-entry FIFO, up to four a cycle in ring order, so
a burst on all four rings fills the FIFO in eight cycles. The number of
records lost in a cycle is registered before the overflow count adds it, so
a loss shows in ``FAULT_OVERFLOW`` two cycles later, and a read restarts the
count with the registered number.

The sequencer reads its list RAM one entry ahead into a three-slot prefetch,
so it can issue one entry per cycle. A completion entry is reserved at
issue, and an index table maps each host 2 ticket back to its list index.
The list RAM is one port and 141 bits wide, and the completion queue is a
second RAM.

Ring Node
=========

Ring datapath
-------------

The ring passes through two registers. The first stage holds the incoming
byte and its byte index from the delineator, the second drives
``ring_data_o``. Conversion of byte 0 and of the HEC, and the payload rewrite
with its CRC-16 correction, act between the two stages. The decision of the
payload is registered at byte 6 from the header fields, the queue entries and
the records, which are all known by then.

The timing of a packet whose byte 0 is on ``ring_data_i`` in cycle T is
given below.

=========  ==========================================================================
Cycle      Event
=========  ==========================================================================
T+1        byte 0 in stage 1, kind and address matched, kind bits flipped
T+6        HEC corrected by 0x5F, HEC verdict, decision and scrambling key registered
T+7..T+14  payload rewritten
T+15,T+16  CRC-16 bytes corrected
T+16       request CRC-16 verdict
T+17       effects committed
T+k+2      byte k on ``ring_data_o``, or T+k+18 while the buffer holds traffic
=========  ==========================================================================

The rules are decided at T+6 and committed at T+17. A completion of the
same host's access waits while that host's request is between decision and
commit, so the rules act as if each request were applied in one step.

An insertion starts with byte 0 in stage 1, so an inserted byte 0 leaves two
cycles after the insertion begins. A packet is dropped from the buffer at
its byte 15, and the direct path resumes in the next cycle. Each host has an
insertion slot that holds its final response until it is inserted, so a
node holds about 2,250 flops, most of them in the slots and records.

Node datapath and bridge
------------------------

The ring datapath hands queued accesses to the bridge and receives their
results with the interface below.

==============  ====  ================  ======================================================
Signal          Dir   Type              Meaning
==============  ====  ================  ======================================================
``req_valid``   n->b  logic             an access is offered
``req``         n->b  ``bridge_req_t``  op, instrument address, ``word0``, ``word1``
``req_ready``   b->n  logic             taken
``rsp_valid``   b->n  logic             one-cycle pulse, the access ended
``rsp``         b->n  ``bridge_rsp_t``  code, side-effect flag, data
``timeout``     n->b  logic[16]         bridge timeout in core cycles
``stalled``     b->n  logic             an abort is raised and not confirmed
``inst_reset``  b->n  logic             the instrument domain is in reset or its clock stopped
==============  ====  ================  ======================================================

The bridge takes one access at a time. Its response code is ``OK``,
``CAS_MISMATCH``, ``BRIDGE_TIMEOUT`` or ``INST_RESET``. It is built from the
synchronizer wrappers alone, because the generic handshake crossing has no
abort. The crossing carries the request toggle, an abort level, each side's
ready flag and the other side's reset. Each side clears its half when it
sees the other side's reset and trusts the far ready flag again only after
seeing it low. The request and result words have no reset, so a reset of one
side cannot change a word that the other side is reading. The instrument
side waits one cycle after a toggle before it raises the access. A request
reaches ``inst_req_o`` four to five instrument cycles after the hand-over,
and a result reaches the ring side four to five core cycles after
``inst_ack_i``. The design relies on reset skew below one clock cycle and on
a maximum delay of one core cycle on the request and result words, which
the constraints must state.

The instrument side also sends a toggle that changes at every instrument
edge, and its request flop itself. The ring side counts the core cycles
since the toggle last moved and takes the clock as stopped at 48. A
synchronizer cannot cancel a request that sits in the crossing of a stopped
clock, because its stages keep their old value until the clock runs and the
request could be raised on the first edge. When the timeout meets a stopped
clock, the ring side therefore sets a hold that clears a reset synchronizer
of the instrument clock asynchronously, and the instrument side raises
nothing while that synchronizer is low. Only the request flop reads the
hold, and the raise moves that flop alone, so a hold that meets an edge
leaves no two flops in disagreement. The ring side waits eight cycles after
the hold, long enough for a raise that beat it to show, and then answers
``BRIDGE_TIMEOUT`` unless it has seen the request flop rise since the
hand-over. A rise counts only after the hand-over, because a request raised
before a ring-side reset can still be on the port. The request flop stays
low for at least two instrument cycles between accesses, so the ring side
sees it fall before the next rise. The hold stays set until the instrument
side has answered the abort, which it does without a raise once its clock
runs.

A ring-side reset sets the hold as well, and the ring side releases it only
after seeing the instrument side's ready flag low. That side drops the flag
on the edge at which it sees the reset, and on the same edge drops every
request that it has not raised. The release and the reset cross through
separate synchronizers, so without this order the instrument side could
find the hold released and the abort cleared one edge before it saw the
reset, and raise an access that had already ended with ``BRIDGE_TIMEOUT``.

The node ends a queued access with ``INST_RESET``, without handing it over,
while the bridge reports the instrument domain in reset. An access queued
behind one that the bridge holds is ended the same way through the
completion path, in a cycle in which no commit or completion uses it, so no
entry waits for a stopped clock to return.

Delineator
==========

``mpsn_delin`` is used by the controller receiver and by every node. Its
ports are listed below.

=====================  ===  =================  ============================================================
Port                   Dir  Type               Meaning
=====================  ===  =================  ============================================================
``clk_i``, ``rst_ni``  in   logic              core clock and reset
``data_i``             in   byte               the ring byte of this cycle
``alpha_i``            in   logic[4]           ALPHA, 0 taken as 1
``delta_i``            in   logic[4]           DELTA, 0 taken as 1
``state_o``            out  ``delin_state_e``  HUNT, PRESYNC or SYNC
``byte_index_o``       out  ``phase_t``        index in its packet of the byte on ``data_i``, valid in SYNC
``hdr_valid_o``        out  logic              one-cycle pulse, the header at the locked phase was checked
``hdr_good_o``         out  logic              its verdict, valid with ``hdr_valid_o``
``last_good_o``        out  logic              the last header at the locked phase was good
``lock_moved_o``       out  logic              pulse, the lock moved to another phase
``sync_lost_o``        out  logic              pulse, SYNC was left
=====================  ===  =================  ============================================================

``hdr_valid_o`` is raised in the cycle in which byte 6 of the locked packet
is on ``data_i``, one cycle after its HEC byte. The state, byte index,
``last_good_o``, ``lock_moved_o`` and ``sync_lost_o`` change one cycle later.
The first header is checked once five bytes have arrived after reset. The delineator keeps the last
five bytes in a shift register and checks the header ending at every byte,
so each byte phase is checked once every 16 cycles.

Beside the count of bad headers at the lock, a failing flag records that
the last bad header there ended a short run, so a good header that the data
forms at the old phase after a slip cannot hold a failing lock. In the cycle
of ``lock_moved_o`` the byte index already counts from the new lock, but the
byte of the cycle before was counted from the old one. The node holds that
byte in its first stage and the receiver has already taken it, and neither
starts a packet on it.

Budgets
=======

The budgets of the plan are recomputed below for the design as built.

====================  ===============================================================================================================================
Item                  Figure
====================  ===============================================================================================================================
slot rate per ring    450 MHz / 16 = 28.1 M packets/s
write target          20 M/s per ring = 71 % of slots, below the 26.4 M/s left after the idle minimum of one in 16
round trip, 64 nodes  128 forwarding + 16 request + node access + 16 response + controller, about 240 cycles unloaded, 280 cycles (0.62 us) at 20 M/s
tag limit             16 tags in flight / 0.62 us = 25.7 M/s
completion FIFO       about 60 requests in flight at 4 x 21 M/s and 0.7 us, plus queued and held completions, so 128 entries
attempt time default  4096 cycles (9.1 us), above 64 x 18 cycles of loaded ring plus the bridge timeout and insertion limit of 1024 cycles each
quarantine default    4096 cycles, the longest life of a response
resynchronization     first good header within 21 bytes, then DELTA-1 more at 16 bytes = 101 bytes, below 112
logic per stage       one 32-bit add or one 6-byte CRC per 2.22 ns
====================  ===============================================================================================================================
