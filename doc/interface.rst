===============================================
Marengo-PSN Interface Specification
===============================================

.. sectnum::

Design
======

Marengo-PSN connects a management core and a JTAG port to up to 256
instrument nodes on the electronic die of a silicon-photonics engine. The
controller ``mpsn_ctrl`` drives four byte-wide unidirectional rings. Each
ring leaves the controller transmit port, passes through up to 64 ring nodes
``mpsn_node`` in order of their position and returns to the controller
receive port. A node forwards every byte with a latency of two core cycles,
converts requests addressed to it into responses in place and inserts late
responses at packet boundaries. Behind every node an instrument bridge
crosses to the instrument register clock of that node.

Three hosts issue requests: the APB slave (host 0), the TAP (host 1) and the
command-list sequencer (host 2). Every request ends with exactly one
completion record. Requests are protected end to end by a header check, a
payload CRC, attempt deadlines, retransmission and a per-node record of the
last request of each host, so a retransmitted write is never applied twice.

The clock domains are given in the table below.

==========  ==============  ============  ======================================
Domain      Clock           Frequency     Contents
==========  ==============  ============  ======================================
core        ``clk_i``       450 MHz       controller, ring links, node ring side
TAP         ``tck_i``       up to 50 MHz  TAP controller, packet data register
instrument  ``inst_clk_i``  112.5 MHz     instrument side of one node's bridge
==========  ==============  ============  ======================================

Every node takes the core clock of its ring from the SoC clock tree, so each
ring hop is a register-to-register transfer in one clock domain. The
instrument clocks are asynchronous to the core clock and to each other.

Ports
=====

Controller
----------

The ports of ``mpsn_ctrl`` are listed below. All core-domain inputs are
sampled and all outputs are driven on the rising edge of ``clk_i``.

==================  ===  =====  ==========================================
Port                Dir  Width  Function
==================  ===  =====  ==========================================
``clk_i``           in   1      core clock
``rst_ni``          in   1      core reset, active low, asynchronous
``paddr_i``         in   32     APB4 address
``psel_i``          in   1      APB4 select
``penable_i``       in   1      APB4 enable
``pwrite_i``        in   1      APB4 write
``pwdata_i``        in   32     APB4 write data
``pstrb_i``         in   4      APB4 write strobes
``pprot_i``         in   3      APB4 protection, ignored
``prdata_o``        out  32     APB4 read data
``pready_o``        out  1      APB4 ready
``pslverr_o``       out  1      APB4 slave error
``tck_i``           in   1      JTAG test clock
``trst_ni``         in   1      JTAG reset, active low, asynchronous
``tms_i``           in   1      JTAG mode select
``tdi_i``           in   1      JTAG data in
``tdo_o``           out  1      JTAG data out, changes on the falling edge
``tdo_en_o``        out  1      JTAG data out enable
``ring_tx_data_o``  out  4 x 8  transmit byte of each ring
``ring_rx_data_i``  in   4 x 8  receive byte of each ring
``irq_o``           out  1      level interrupt
==================  ===  =====  ==========================================

The build parameters of ``mpsn_ctrl`` are listed below.

===============  =======  ===================================================
Parameter        Default  Function
===============  =======  ===================================================
``TapEnable``    1        the TAP is built
``SeqEnable``    1        the command-list sequencer is built
``BcastEnable``  1        broadcast writes are built
===============  =======  ===================================================

A reduced build keeps every port. A TAP left out drives ``tdo_o`` and
``tdo_en_o`` low. A request for a feature that is left out ends with the code
``UNSUPPORTED`` and produces no ring traffic. The register ``BUILD`` reports
the features present.

Ring node
---------

The ports of ``mpsn_node`` are listed below. The instrument port belongs to
the instrument domain and every other port to the core domain.

======================  ===  =====  =====================================================
Port                    Dir  Width  Function
======================  ===  =====  =====================================================
``clk_i``               in   1      core clock
``rst_ni``              in   1      ring-side reset, active low, asynchronous
``node_id_i``           in   6      node address strap, static
``ring_data_i``         in   8      ring byte from the upstream neighbour
``ring_data_o``         out  8      ring byte to the downstream neighbour
``inst_clk_i``          in   1      instrument register clock
``inst_rst_ni``         in   1      instrument reset, active low, asynchronous
``inst_req_o``          out  1      instrument access request
``inst_write_o``        out  1      access is a write
``inst_addr_o``         out  15     instrument register address
``inst_wdata_o``        out  32     write data
``inst_ack_i``          in   1      access completes in this cycle
``inst_rdata_i``        in   32     read data, valid with ``inst_ack_i``
``inst_side_effect_i``  in   1      the read had a side effect, valid with ``inst_ack_i``
======================  ===  =====  =====================================================

The instrument port uses a request and acknowledge handshake on
``inst_clk_i``. The node holds ``inst_req_o`` and the address, write flag and
write data stable from the cycle the request is raised until the cycle in
which ``inst_ack_i`` is high, and that cycle completes the access. Between
two accesses ``inst_req_o`` is low for at least two cycles, except between
the read and the write of a compare-and-write, where it stays high from the
read's acknowledge to the write's. A read returns
``inst_rdata_i`` and ``inst_side_effect_i`` in its acknowledge cycle. The
side-effect flag is set by registers whose read changes their state, such as
clear-on-read status. An instrument can hold ``inst_ack_i`` low for any
number of cycles.

Packet Format
=============

Layout
------

Every packet is 16 bytes long and packets follow each other with no gap.
Byte 0 of a packet is sent first, and within a multi-byte field the most
significant byte is sent first. The layout is given below.

=======  ========================================================
Bytes    Content
=======  ========================================================
0 to 4   header (type ``hdr_t``)
5        HEC
6 to 13  payload, scrambled
14, 15   CRC-16, most significant byte in byte 14
=======  ========================================================

The header fields are listed below, from the most significant bit of byte 0.

=====  ====  ======  ==================================================
Field  Bits  Byte    Meaning
=====  ====  ======  ==================================================
kind   2     0[7:6]  0 idle, 1 request, 2 response, 3 broadcast
node   6     0[5:0]  target node, or group number of a broadcast
tag    4     1[7:4]  controller tag of the transaction
host   2     1[3:2]  0 APB, 1 TAP, 2 sequencer
op     2     1[1:0]  0 read, 1 write, 2 compare-and-write, 3 sync
retry  1     2[7]    set on every retransmission
seq    7     2[6:0]  sequence number of the host and node pair
addr   16    3, 4    register address, bit 15 set selects node-local
=====  ====  ======  ==================================================

A request payload holds ``word0`` in bytes 6 to 9 and ``word1`` in bytes 10
to 13. A write carries its data in ``word0`` and zero in ``word1``. A
compare-and-write carries the expected value in ``word0`` and the new value
in ``word1``. A read carries zero in both words. A sync op carries zero in
both words and uses the header fields described in the section on the node
record.

A response payload holds the fields below.

=======  ========  ===========================================================
Byte     Field     Meaning
=======  ========  ===========================================================
6[7]     final     0 PENDING, 1 FINAL
6[6:3]   code      node status code
6[2]     effect    the read had a side effect
6[1]     replay    the answer was taken from the node's cache
6[0]     reserved  zero
7        info      zero
8 to 11  data      read data, current value or record
12, 13   reserved  zero
=======  ========  ===========================================================

The node status codes are listed below.

====  ==================  =============================================================
Code  Name                Meaning
====  ==================  =============================================================
0     ``OK``              done, read data or old value in ``data``
1     ``CAS_MISMATCH``    compare failed, not written, current value in ``data``
2     ``BUSY``            host's queue entry holds another sequence number, not applied
3     ``STALLED``         bridge stalled on an unconfirmed abort, not applied
4     ``BRIDGE_TIMEOUT``  instrument clock did not answer, not applied
5     ``INST_RESET``      instrument domain in reset or its clock stopped, not applied
6     ``NO_RECORD``       retry without a record, not applied
7     ``BAD_REG``         node-local register missing or read-only, not applied
====  ==================  =============================================================

An idle packet has kind idle, every other header bit zero and a zero
payload before scrambling. Its 16 bytes are fixed (vector V1 below).

Header Error Control
--------------------

The HEC is the CRC-8 of header bytes 0 to 4 with generator x^8+x^2+x+1,
initial value zero, most significant bit first and no reflection, with
01010101 added (XOR) before insertion. A header is good when its received
HEC equals the value computed from its received bytes 0 to 4. Header errors
are detected and never corrected.

When a node changes the kind of a request to response it flips bits 7 and 6
of byte 0. It then adds the constant 0x5F, the CRC-8 of the bytes C0 00 00 00
00, to the HEC as that byte passes, so a header that was good stays good and
a header that was corrupted stays bad. Because a header error met before the
node keeps its syndrome, the node also marks the CRC-16 of every packet it
could not verify (see Conversion).

Payload Scrambling and CRC-16
-----------------------------

The CRC-16 uses the polynomial x^16+x^12+x^5+1 with initial value FFFF, most
significant bit first, no reflection and no final XOR. It runs over header
bytes 0 to 4, kind bits included, and then over payload bytes 6 to 13 as
they are sent on the ring. A request payload therefore never checks good
under a response header, and a corrupted header address is caught by the
CRC-16 even where the HEC misses it.

The payload is scrambled so that repeated register data cannot form good
headers at a false byte phase. The key register is a 16-bit register loaded
with the CRC-16 state after header byte 4. Each step outputs bit 13 of the
register and then steps it as the CRC-16 register steps with that bit as its
data bit: the register shifts left by one, and 0x1021 is added (XOR) when
bits 15 and 13 differed. The first 64 output bits, most significant bit of
byte 6 first, are added (XOR) to the payload. Over a zero plain payload the
key register therefore holds the CRC-16 state of the bytes sent. Its states
form one cycle of the 65,535 nonzero values, so that state is never zero for
a nonzero seed. The functions ``hec_of``, ``crc16_hdr``, ``scramble_key``
(the whole key), ``scramble_step`` (one key byte) and ``crc16_payload`` of
``mpsn_pkg`` compute these values.

A node that converts a request sends fresh check bytes, the CRC-16 of bytes
0 to 13 as it sends them. When the conversion was not verified it adds the
failure mark 0x5AC3 (``CrcFailMark``) to them. No single byte error at any
position of a packet changes the CRC-16 check by 0x5AC3, so a marked packet
fails its check at the controller after no error or one further byte error.
A response that a node builds from nothing also gets fresh check bytes.

Worked Vectors
--------------

The vectors below were computed by an independent implementation of the
rules above (``dv/tests/pkt_check.py``) and are given in wire order. They are
used by the test ``pkt_vectors``.

==  =================================================  ===============================================
ID  Packet                                             Bytes 0 to 15
==  =================================================  ===============================================
V1  idle                                               00 00 00 00 00 55 54 44 D7 13 14 C9 71 20 00 68
V2  write, node 5, tag 3, host 0, seq 5, addr 0010,    45 31 05 00 10 7F 38 CA A4 7A EE 52 11 00 F5 C7
    data 12345678
V3  V2 converted by node 5 to PENDING                  85 31 05 00 10 20 D4 26 CC F1 5A B4 62 67 C5 3E
V4  FINAL OK response to V2                            85 31 05 00 10 20 54 26 CC F1 5A B4 62 67 38 BF
V5  FINAL OK read response, node 63, tag 15, host 1,   BF F4 FF 80 00 62 C8 C3 13 55 D4 92 4D 32 59 EF
    retry, seq 127, addr 8000, data CAFEF00D
V6  broadcast write, group 2, tag 7, host 2, seq 9,    C2 79 09 01 23 9C 82 A0 06 03 2D 9A F7 7C 1E 8B
    addr 0123, data 0000ABCD
V7  compare-and-write, node 9, tag 0, host 0, seq 33,  49 02 21 00 42 2B 45 66 86 BE 60 D2 3C 12 E5 29
    addr 0042, expected 10, new 11
V8  V2 with byte 3 XOR 10 before node 5, converted     85 31 05 10 10 20 38 CA A4 7A EE 52 11 00 D4 E2
    with a bad HEC and marked
==  =================================================  ===============================================

In a stream of idle packets only byte phase 0 holds a good header.

Cut Packets
-----------

A core reset can cut a packet after any byte. The ring then carries zero
bytes until the release and the idle packets of the flush after it, and a
node that has converted byte 0 follows the packet to byte 15 over those
bytes. A cut packet that checks good at the node is applied with the tail as
the rest of its payload. For every tail of this form and every packet class
(idle, read, sync op, write, compare-and-write, broadcast and response), the
cut packets that check good with bytes other than their own are limited as
listed below.

==============  ===========================================================
Cut after byte  Cut packet checks good
==============  ===========================================================
0 or 1          never
2               for at most one value in 2^20 of the header bytes sent
                within a class
3 or 4          for at most one value in 2^23 of the header bytes sent
                within a class
5 to 12         for at most one CRC-16 seed in 65,536, given the plain
                bytes sent and the tail, so for one register address in
                65,536 when the other fields are fixed
13 or 14        never, because the CRC-16 detects every burst of 16 bits
                or less
==============  ===========================================================

These are the rates at which any corrupted packet passes the HEC and the
CRC-16, and a format with no more check bits cannot remove them. No class of
packets checks good as a whole at any cut, because the key register keeps
the CRC-16 from returning to zero over zero plain bytes. The script
``dv/tests/pkt_check.py`` counts these shares exactly for every cut and tail.

A reset of a node's ring side alone cuts the packet that the node is sending
in the same way, but the zero bytes are then followed by the traffic that
reaches the node after its release. Such a tail passes the checks only as a
random corruption of the packet does, and ``pkt_check.py`` does not count it.

Delineation
===========

The controller receiver and every node find packet boundaries from the HEC
alone, with the state machine of the reference (Hadjiahmad, *An ATM Switch
Using Starburst Packet Switch Fabric*, section 1.2.1) applied to all 16 byte
phases in parallel. A byte phase is the position of a byte modulo 16. At
every byte the delineator checks whether the six bytes ending there form a
good header, and records the result for that phase.

Each phase keeps a count of consecutive good headers, saturating at 15, which
a bad header at that phase clears. The state and the locked phase follow the
rules below.

* HUNT: no phase has a good header in its last check. PRESYNC: some phase
  has at least one good header and no phase is locked.
* The delineator enters SYNC on the first phase whose count reaches DELTA,
  with the first good header counted, or at the next good header of a phase
  whose count was kept at DELTA or more when SYNC was left. Where two phases reach DELTA in one
  cycle the earlier byte wins.
* In SYNC the locked phase keeps a count of consecutive bad headers. At
  ALPHA bad headers the delineator returns to HUNT (or PRESYNC), the
  counts of the other phases kept.
* A lock whose phase has a count above DELTA, or of 15, is held. A bad
  header at the locked phase that ends a count which did not hold the lock
  (none included) makes the lock failing, so at DELTA 15 a count of 15
  still holds it. The lock stays failing until the count of its phase holds
  it again.
* A failing lock moves to another phase whose count is at least DELTA. At
  its own bad header it moves to the next such phase in byte order after its
  own, whatever the counts, and otherwise at the first good header of
  another phase that leaves the count of that phase at DELTA or more. A
  single header error of a held lock never moves it, and where a move and
  ALPHA apply at once the move wins.
* A move and an entry to SYNC clear the failing flag, so a new lock becomes
  failing only at a bad header of its own phase.
* A lock move acts from the second byte after the HEC byte whose check
  moved it, and the byte between continues a packet of the old phase but
  starts none at either phase.
* The counts of every phase keep running in every state.

ALPHA and DELTA come from registers with defaults 7 and 6 and a range of 1
to 15. After a garbage burst ends, the delineator is back in SYNC at the
phase of the packets within DELTA+1 packet times (112 bytes at the
defaults). After a dropped or duplicated byte the same bound holds at DELTA
2 and above. At DELTA 1 a held lock fails only at its second bad header
after the slip, and the delineator is back within 34 bytes of the slip.
Good headers that the data forms at a false phase can delay the return past
these bounds. DELTA 1 trusts a single good header, so at DELTA 1 one header
formed by the data can take or hold the lock, and a failing lock can move to
its phase, ahead of the true phase, when that phase comes first in byte
order. At DELTA 2 one formed at the old phase just after a slip can hold the
lock, and otherwise it takes a run of DELTA or more at one phase.

A node cannot see a slip upstream before the boundary it inserts at, so a
FINAL that a node inserts at the old phase after a slip is a good header at
that phase for every later node and for the receiver. Once DELTA-1 such
insertions follow the slip, each one holds the old phase for about one more
packet time, and the packet whose bytes it replaces is lost.

A node forwards every byte in every state. It converts and answers requests
only in SYNC, and inserts a packet only while the last header at the locked
phase was good.

Host Requests and Completions
=============================

Operations
----------

A host request (type ``host_req_t``) names one of the operations below, a
ring, a node or group, a register address and the data, mask and poll
fields.

=========  =============================================================  =========
Operation  Action                                                         Data back
=========  =============================================================  =========
read       one read packet                                                yes
write      one write packet                                               no
rmw        read, then compare-and-write of (old & ~mask) | (data & mask)  yes
poll       reads every interval until (value & mask) = data or timeout    yes
broadcast  one write to every member of a group                           yes
reserve    exclusive access to one node for this host                     no
release    ends this host's reservation of one node                       no
=========  =============================================================  =========

Each host has a queue of eight requests on each ring, and a request stays in
it until the engine accepts it.

An rmw whose compare-and-write finds the register changed merges the current
value returned by the node with the host data and mask again and sends a new
compare-and-write, up to ``RMW_LIMIT`` compare-and-writes in all, after which
it ends with ``CONFLICT``. The data returned is the value written. A poll
returns the last value read. A broadcast returns the number of ``OK``
acknowledgements in ``data``, and the node bitmap of those acknowledgements
stays readable in ``BCAST_MAP``. It ends ``OK`` when that number reaches the
expected count, and ``PARTIAL`` at its last deadline otherwise, or at once
when an acknowledgement carries any other code. An expected count of 0 is
met by the first ``OK`` acknowledgement (data 1), or at the last deadline
when no acknowledgement has come (data 0).

Poll interval and timeout are counted in ticks of a shared timebase,
``TICK_DIV`` core cycles each (1 us at the default). The first read is sent
at once. A further read is sent one interval after the previous read
completed. A read answered ``BUSY`` or ``STALLED`` is also read again one
interval later, and a read ending with any other code except ``OK`` ends the
poll with that code and no data. The timeout is a timer of its own, started
when the poll is accepted by the engine, and fires on the first tick at which
the programmed number of ticks has passed, so a poll ends with
``POLL_TIMEOUT`` no earlier than programmed and no later than one tick after
that. A timeout of 0 fires at the first tick, so the poll can end
``POLL_TIMEOUT`` before any read is answered. A read in flight when the
timeout fires is abandoned and its tag quarantined.

Completion codes
----------------

Every request ends with exactly one completion record (type
``host_cpl_t``) holding the host, ring, ticket, code and data. Every request
that a host port accepts takes the next ticket of that host, including a
request that ends at once. Tickets are 8 bits wide and wrap. No host ever
issues a ticket that is still outstanding. A request whose next ticket is
outstanding is refused, as given for each host port, and the ticket is not
advanced. The record carries data (``has_data``) for a read or rmw that ends ``OK``,
a poll that ends ``OK`` or ends ``POLL_TIMEOUT`` after at least one read
completed, and a broadcast that ends ``OK`` or ``PARTIAL``, and no data
otherwise (``CONFLICT`` included). A TAP completion ended by a core reset is
the exception given in "Test Access Port". The one exception to exactly one completion is a core reset,
which ends every request held in the controller without a record (see
Resets). The codes are
listed below.

====  ================================================================  ===============================================================
Code  Name                                                              Meaning
====  ================================================================  ===============================================================
0     ``OK``                                                            done
1     ``CONFLICT``                                                      rmw found the register changed ``RMW_LIMIT`` times, not written
2     ``TIMEOUT``                                                       no final answer within the retry budget, outcome unknown
3     ``NOT_SENT``                                                      last deadline passed before the first transmission, not applied
4     ``BUSY``                                                          node answered ``BUSY`` or ``STALLED``, not applied
5     ``BRIDGE_TIMEOUT`` node answered ``BRIDGE_TIMEOUT``, not applied
6     ``INST_RESET``                                                    node answered ``INST_RESET``, not applied
7     ``NO_RECORD``                                                     node answered ``NO_RECORD``, outcome unknown
8     ``BAD_REG``                                                       node answered ``BAD_REG``, not applied
9     ``RESERVED``                                                      node reserved by another host, not sent
10    ``NODE_FAILED``                                                   node marked failed, not sent
11    ``RING_DOWN``                                                     ring down, not sent
12    ``POLL_TIMEOUT``                                                  poll did not match before its timeout
13    ``PARTIAL``                                                       broadcast ended with fewer acknowledgements than expected
14    ``UNSUPPORTED``                                                   operation invalid or not built, not sent
15    ``CORE_RESET``                                                    TAP request ended by a core reset
====  ================================================================  ===============================================================

``TIMEOUT`` and ``NO_RECORD`` are the only codes that leave the outcome of a
write open. Software reads the node's record registers (``RECORD``) to learn
the last sequence number the node received and whether it completed.

Retry budget
------------

A packet phase is one read, write, compare-and-write, sync or broadcast
packet of a transaction. Each phase starts when its tag is allocated at time
t0. Attempt k (k = 1 to R) is retransmitted at t0 + k x T when no final
answer has been accepted, and the phase ends with its failure code at
t0 + (R+1) x T, where T is ``ATTEMPT_TIME`` and R is ``RETRY_LIMIT``, both
taken when the tag is allocated. Deadlines are found by a scan of the tags
and act 1 to 16 cycles after their time, and the completion is presented to
its host within 32 cycles of the end of the phase.
The budgets per operation are listed below. A unicast budget is increased
by one sync phase when the host and node pair must be synchronized first.

===========  ====================================================================================================
Operation    Budget
===========  ====================================================================================================
read, write  one phase
rmw          one read phase and up to ``RMW_LIMIT`` compare-and-write phases
poll         until its timeout plus one tick, each read one phase
broadcast    one phase, after up to ``FAIL_LIMIT`` + 1 sync phases for each node of the ring when the host's
             broadcasts on the ring must be synchronized first
reserve      until no other host's tag names the node, see below
===========  ====================================================================================================

A request whose sync phase ends without a final answer ends ``TIMEOUT``, or
``NOT_SENT`` when the sync op was never sent. A broadcast whose sync op was
sent is the exception. It sends its sync ops one node at a time, and a node
whose sync phase ends without a final answer is sent its sync op again on a
new phase, until the node answers or is marked failed. After
``FAIL_LIMIT`` + 1 sync phases in a row to one node without a final answer
the broadcast ends ``NOT_SENT`` with no data, at the last deadline of the
last of them, so with ``FAIL_LIMIT`` 0 at the first. A broadcast whose sync op was never sent
also ends ``NOT_SENT``. Its write was then sent to no node. Because a
broadcast never returns to a node it has passed (see "Controller
Behaviour", Tags and sequence numbers), it starts at most ``NODE_COUNT`` x
(``FAIL_LIMIT`` + 1) sync phases before its broadcast phase, whatever failed
marks firmware clears meanwhile. When firmware writes ``NODE_COUNT`` or
``FAIL_LIMIT`` during the broadcast, the largest value each held then
applies, so no broadcast starts more than 64 x 16 sync phases.

A request waits in its host's ring queue before its tag is allocated, and
that time is not part of its budget.

An unserved request (one that returns to the controller with kind request) is
retransmitted at once, without waiting for its deadline, and does not count
as an attempt.

Node Behaviour
==============

Conversion
----------

A node in SYNC converts a packet whose byte 0 holds kind request and its own
address into a response as byte 0 passes, before the HEC is known. When the
HEC turns out good, the node decides the payload by the rules below, in
order, for a request from host h with sequence number s.

#. op sync: PENDING while the queue entry of host h is occupied, otherwise
   FINAL ``OK`` with the host's record in ``data`` (see below).
#. The queue entry of host h holds a unicast request with sequence number s:
   PENDING.
#. Retry flag set and no record for host h: FINAL ``NO_RECORD``.
#. Retry flag set and the record of host h holds s, op and register address
   of this request and is done: FINAL from the cached response, with the
   replay flag set.
#. Node-local register: FINAL at once.
#. The queue entry of host h holds another request: FINAL ``BUSY``.
#. The instrument domain is in reset: FINAL ``INST_RESET``.
#. The bridge is stalled: FINAL ``STALLED``.
#. Otherwise: PENDING, and the request is queued in the entry of host h.

When the HEC is bad the payload passes unchanged. Once byte 0 is converted
the node follows the packet by its own byte count to byte 15, whatever its
delineator does meanwhile, and converts no other packet before that. The
conversion is verified when the HEC is good, the received CRC-16 of the
request is good, and the delineator stayed in SYNC at the packet's phase
from byte 0 to byte 14. The node decides this as byte 14 leaves, when
byte 15 has already arrived. A verified conversion leaves with the fresh
CRC-16 of the bytes sent, and any other with that value plus the failure
mark. Every effect of the rules above (queueing, record update, register
write) takes place only for a verified conversion. Otherwise nothing
changes in the node, the controller sees a bad CRC-16 and retransmits, and
the retry is decided afresh by the rules above.

The record
----------

The node keeps a record for each host: a valid flag, the sequence number, op
and register address of the last request from that host whose checks were
good, a done flag and the cached final response (code, effect flag and
data). A request that passes its checks and is not a sync op, and is not
answered by rule 3, sets the record to its sequence number, op and address.
The done flag is set with the cached response when the request reaches a
final answer in place by rules 4 to 8, refusals included, or when its queued
access completes while the record still holds its sequence number. It is
clear after rule 9, and rule 2 leaves it as it was. A refusal is therefore replayed to a retry of the same
request, and an access that completes after the record has moved on leaves
the record alone. A ``NO_RECORD`` answer leaves the record invalid, so every
retry is refused until a sync op.
A write response carries zero in ``data``. A request whose host field is 3
is answered ``BUSY`` and changes nothing. A record therefore never keeps an old sequence
number across a run of requests that were not done.

A sync op carries the controller's proposed sequence number in ``seq`` and
its proposed broadcast sequence number in ``addr[6:0]``. When the host's
record is not valid the node makes it valid with the proposed number and the
done flag clear. The response carries the record as it stands after that in
``data`` (type ``sync_record_t``): bit 8 valid, bit 7 done, bits 6 to 0 the
sequence number. The sync op sets the host's broadcast record to the
proposed broadcast number with the applied flag clear, and it drops any
response of that host still waiting for insertion. It does not change the
cached response. Because a sync op is answered PENDING while the host's queue
entry is occupied, an access caught by a controller reset ends before the
pair is synchronized again. The controller continues the pair with the number after
the one returned.

After a reset of the ring side every record is invalid, so a retry that
arrives before a sync op is answered ``NO_RECORD``, because the node cannot
tell whether its first attempt was applied.

Queue and insertion
-------------------

Each host has one queue entry in the node. The bridge serves the entries
one access at a time, oldest first. When an access completes the node sets
the record done with the response and inserts a FINAL response, built with
fresh check bytes, at the first packet boundary at the locked phase whose
byte 0 reaches the node 4 or more core cycles after the completion cycle,
and never at the boundary at which an insertion ends, even when the buffer
has drained there. The completion cycle of a node-local compare-and-write,
and of a broadcast acknowledgement that needs no instrument access, is the
commit of its request. That of a bridge result (an instrument result,
``BRIDGE_TIMEOUT`` or ``INST_RESET``) is the first core cycle after the
bridge presents it in which the node makes no commit and no request of the
same host is between its decision and commit. An ``INST_RESET`` given to an
entry that finds the instrument domain down is presented in the cycle the
entry reaches the bridge. One given to an entry queued behind an access that
the bridge holds is presented while the node reports the domain in reset,
to one such entry at a time, lowest host first.

An instrument result is presented four to five core cycles after the
acknowledge (the rising edge of ``inst_clk_i`` that samples ``inst_ack_i``
high), so the FINAL takes the first such boundary whose byte 0 reaches the
node 10 or more core cycles after the acknowledge. A synchronizer that
resolves late adds a cycle, so a boundary within one core cycle of that
limit can be taken or passed over.

A packet that arrives while a response is being inserted enters the 16-byte
insertion buffer, which adds 16 cycles to the forwarding latency of every
later byte. The inserted response carries the header of the queued request,
so its retry flag and tag are those of the attempt that was queued. The buffer drains by dropping the next idle packet or PENDING
response that reaches it with a good HEC and CRC-16, which restores the
two-cycle path. The node's own PENDING answers count, and so does the packet
pushed into the buffer by the insertion, so a host can see an inserted FINAL
without the PENDING answer before it. While the buffer
is occupied the node inserts nothing more. A response not inserted at a boundary whose byte 0
reaches the node within ``INSERT_LIMIT`` - 1 core cycles of its completion
cycle is dropped from the insertion path (every response at a limit of 4 or
less) but
stays in the record, so a retry is answered from the cache. A newer
response of a host replaces that host's response still waiting for
insertion.

Broadcast
---------

A broadcast packet passes every node unchanged. A node in SYNC that finds
its HEC and CRC-16 good records the host and sequence number in its broadcast
record for that host, member or not. A node is a member of group g (g below
32) when bit g of ``GROUP_MASK`` is set. The rules are:

#. Retry flag set and no broadcast record for the host: no action, and an
   acknowledgement with code ``NO_RECORD`` is inserted by a member.
#. The broadcast record holds s and is applied: a member inserts the
   acknowledgement again and the write is not repeated.
#. Otherwise a member with a free queue entry for the host queues the write,
   marks the record applied when it completes and inserts an
   acknowledgement. A member whose entry is busy and every non-member record
   s as not applied.

An acknowledgement is a FINAL response whose header is that of the broadcast
with kind response and the node field set to the node's own address. It
carries the code of the write and zero data, and the record is marked
applied only when that code is ``OK``. The controller counts and maps only
acknowledgements with code ``OK``. Only broadcasts with op write are
recorded or applied, and a member with a free queue entry applies a
broadcast to a node-local register at once.

Node-local registers
--------------------

Registers with address bit 15 set are answered in place by the node. Reads
and writes are 32 bits. A write to a read-only or missing register, and any
access to a missing register, is answered ``BAD_REG``. A compare-and-write
to a writable register compares and writes like an instrument register, but
because its expected value arrives after the status byte it is answered
PENDING in place and its FINAL response is inserted. A compare-and-write to
a read-only register is answered ``BAD_REG`` in place. It does not take the host's queue entry. The counters
saturate and are not cleared by a read. ``CRC_ERRORS`` counts requests to
this node with a good HEC and a bad CRC-16. ``NODE_STATUS[10:8]`` holds one bit per host
whose queue entry is busy. A read of ``RECORD[h]`` by host h returns the
record as it stood before that read.

========  ======================  ======  =============================================  ========================================================================================
Address   Name                    Access  Reset                                          Fields
========  ======================  ======  =============================================  ========================================================================================
0x8000    ``NODE_INFO``           RO      see fields                                     [5:0] node address, [15:8] version 1
0x8001    ``GROUP_MASK``          RW      0                                              bit g: member of group g
0x8002    ``DELIN``               RW      0x0000_0607                                    [3:0] ALPHA, [11:8] DELTA, 0 taken as 1
0x8003    ``BRIDGE_TIMEOUT``      RW      0x0000_0400                                    [15:0] core cycles, 0 taken as 1
0x8004    ``INSERT_LIMIT``        RW      0x0000_0400                                    [15:0] core cycles
0x8005    ``HEC_ERRORS``          RO      0                                              [15:0] bad headers at the locked phase, saturating
0x8006    ``CRC_ERRORS``          RO      0                                              [15:0] own requests with bad CRC-16, saturating
0x8007    ``INSERT_DROPS``        RO      0                                              [15:0] responses dropped by the insertion limit
0x8008    ``NODE_STATUS``         RO      0                                              [1:0] delineation state, [4] stalled, [5] instrument in reset or clock stopped, [10:8] busy queue entries
0x8010+h  ``RECORD[h]``           RO      0                                              [8] valid, [7] done, [6:0] sequence number
0x8014+h  ``BCAST_RECORD[h]`` RO  0       [8] valid, [7] applied, [6:0] sequence number
========  ======================  ======  =============================================  ========================================================================================

Instrument Bridge
=================

The ring side hands a queued access to the instrument side through a toggle
handshake crossing with the request held stable. The instrument side runs a
read, a write, or a compare-and-write as a read followed in the next cycle by
a write when the value read equals ``word0``, with no other access between
them. A compare-and-write that finds another value ends with
``CAS_MISMATCH`` and the value read.

The bridge timeout is counted on the core clock from the hand-over. When it
expires the ring side raises an abort. The instrument side gives the abort
priority over an access it has not yet raised on ``inst_req_o``, and an access
already raised completes normally. The queued request then ends with
``BRIDGE_TIMEOUT`` when the abort was confirmed before the access was raised,
and with the access's own result otherwise, so ``BRIDGE_TIMEOUT`` always
means not applied. Until that outcome has crossed back, or the ring side has
ended the access itself on a stopped clock, the bridge is stalled. A retry of
the stalled request is answered PENDING by rule 2, never ``STALLED``.

An access is raised on ``inst_req_o`` four to five instrument cycles after
the hand-over, and its result reaches the ring side four to five core cycles
after the acknowledge. Once the read of a compare-and-write is raised, its
write follows even when an abort or a hold arrives, because ``inst_req_o``
does not fall between them. ``BRIDGE_TIMEOUT`` and
``INST_RESET`` carry zero data and no side-effect flag. The node reports the
instrument domain in reset (rule 7 and ``NODE_STATUS[5]``) whenever the
crossing is down or the instrument clock is stopped. The crossing is down
for about 20 core cycles after a ring-side reset, and for as long as the
instrument clock stays stopped after one. The ring side sees an instrument
reset or a stopped clock within 64 core cycles.
A ring-side reset sets the raise hold described below, and the hold stays
set until the instrument side has seen that reset and dropped every request
it had not raised. A request handed over before a ring-side reset is
therefore raised after it only by an instrument edge that meets the reset.
An access raised before the reset, and the write of its compare-and-write,
still complete, and their results are dropped. The instrument registers are
expected to be reset by
``inst_rst_ni``, so an access caught by an instrument reset is either not
applied or cleared with the register.

Stopped instrument clock
------------------------

The ring side takes the instrument clock as stopped when it has seen no
rising edge of ``inst_clk_i`` for 48 core cycles, so it reports the stop
within 64 core cycles of the last edge, and a clock of 10 MHz or more is
never taken as stopped. It stops reporting it within 64 core cycles of the
first edge after the stop. While the node reports the instrument domain in
reset, for a stopped clock or a reset, no access is handed over, and every
queued access that the bridge has not taken ends with ``INST_RESET``
within a few core cycles, also one queued behind an access that the bridge
holds.

When the bridge timeout of an access meets a stopped clock, the ring side
holds the instrument side from raising it. The hold acts without an
instrument edge and is released on the instrument clock, so an access still
in the crossing when the clock stopped cannot be raised after the ring side
has answered. Unless the access was seen raised after its hand-over, the
ring side then ends it with ``BRIDGE_TIMEOUT`` with the clock still stopped.
A ring-side reset after that answer keeps the hold set, and an instrument
reset clears the request, so an access that ended with ``BRIDGE_TIMEOUT`` is
not raised after either reset, whenever the clock runs again.
The bridge takes no further access until the instrument side has dropped
the request, which it does in a few instrument cycles once its clock runs.
The outcome for an access handed over before the clock stopped is listed
below.

===============================  ==============================================================
Access when the clock stopped    Outcome
===============================  ==============================================================
handed over, not yet raised      ends with ``BRIDGE_TIMEOUT`` within 64 core cycles of the later
                                 of the timeout and the last instrument edge, and is never
                                 raised afterwards
raised, not acknowledged         held on ``inst_req_o`` with the bridge stalled from the timeout
                                 and its retries answered PENDING, then completes once with its
                                 own result when the clock runs again, while the accesses
                                 queued behind it end with ``INST_RESET``
acknowledged                     ends with its own result, with the clock still stopped
===============================  ==============================================================

An access whose clock runs again before the timeout goes on as if it had
not stopped. One whose clock runs again between the timeout and the ring
side's own answer ends as with a running clock, with its own result if it
was raised first and with ``BRIDGE_TIMEOUT`` otherwise, and one whose clock
runs again later has already ended. In each case it is answered once.

Controller Behaviour
====================

Tags and sequence numbers
-------------------------

Each ring has 16 tags. A request receives a tag only when it can be sent:
its host has no other tag naming the same node on that ring, its node is not
reserved by another host, not failed, and the ring is up. Reservation,
failure and ring-down checks are made when the tag would be allocated, and a
request that fails them completes at once. The checks are made in the order
``UNSUPPORTED``, ``RING_DOWN``, ``NODE_FAILED``, ``RESERVED``. Reserve and
release skip the failed and ring-down checks, one reserve at a time waits on
each ring, and a release of a node the host does not hold ends ``OK``. The
engine looks at the first four entries of each host's ring queue and takes,
round robin over the hosts, the oldest entry whose node is free for that
host and that no older entry in the window names. A later phase of the same
request (the compare-and-write of an rmw, a further poll read) that meets a
ring that is down or a failed node ends ``RING_DOWN`` or ``NODE_FAILED``. A
poll holds its host and node pair from its acceptance to its completion, so
the host's later requests to that node complete after it, but it holds no
tag between its reads. ``req_ready`` of a ring queue is low during reset and
for one cycle after it.

The engine keeps a 7-bit sequence number for each host and node and a 7-bit
broadcast sequence number for each host on each ring. After a reset of the
controller every pair is unsynchronized, and no tag is allocated until
``QUARANTINE_TIME`` has passed, so an answer to a packet sent before the
reset can never match. Before the first request to an unsynchronized pair
the engine sends a sync op. A pair becomes unsynchronized again when
firmware clears the node's failed mark, when the node answers
``NO_RECORD``, and when a phase to it ends with ``TIMEOUT`` or ``NOT_SENT``,
because the node's record may then hold a number the engine will reuse.

A host's first broadcast on a ring waits until every node of that ring
(``NODE_COUNT``) is synchronized for that host or failed. A node that does
not answer its sync op is sent another, so that fail-fast can mark it failed
(see Retry budget for the limit). The host's broadcasts on the ring become
unsynchronized again when a broadcast ends with ``PARTIAL``, and after 64
broadcasts since the last synchronization, so a node that missed every
broadcast of a whole sequence number cycle still holds no record that a new
broadcast can match. Either event unsynchronizes the host's pairs of all 64
nodes, counted or not. A broadcast that ends ``NOT_SENT`` leaves the nodes
synchronized that answered its sync ops.

A broadcast sends its sync ops in ascending node order, from node 0. It
passes the node it waits on when that node answers or is seen failed, and it
never goes back to a node below the one it waits on. A node it has passed
whose failed mark is then cleared is synchronized before the host's next
broadcast, as if the clear had come after this broadcast ended.
``NODE_COUNT`` is read each time the next node to sync is chosen, so a write
during the sync stage applies from the next node on. Raising it leaves every
pair as it was. A pair becomes synchronized only by a sync op, which writes
the host's current broadcast number into the node's record, and it is
unsynchronized again within 64 broadcasts, so a node that the count takes in
never holds a number that a new broadcast of the host can match.

A counted node that never gives a host a final answer to its sync op, and
is not marked failed, ends every broadcast of that host that must sync it
``NOT_SENT`` after ``FAIL_LIMIT`` + 1 sync phases. With ``FAIL_LIMIT`` 0 this
holds for a silent node, after one sync phase, until ``NODE_COUNT`` leaves it
out. With a non-zero ``FAIL_LIMIT`` it holds for a node whose count of
timeouts is cleared by the final answers of other hosts, for example a node
that answers the host's sync ops PENDING while the host's queue entry there
holds an access raised on a stopped instrument clock.

Matching
--------

A FINAL response is accepted only if its tag is waiting and the node, host,
sequence number, op and register address all equal those of the tag. A
broadcast acknowledgement is accepted once for each node address. Every other
response is rejected as stale or duplicate and counted. PENDING responses are
informational.

Quarantine and fail-fast
------------------------

A tag is quarantined after every broadcast phase, after every phase that
ended without a final answer, and after a phase in which more than one
attempt was sent. A tag whose phase ended while another attempt may still be
answered is quarantined for ``QUARANTINE_TIME`` cycles before it is reused, so a late
response never matches a later transaction. An attempt that the transmitter
takes in the cycle the phase ends counts as sent. Each node has a counter of
consecutive unicast phases that ended with ``TIMEOUT``, which any other final
answer clears and which ``NOT_SENT`` leaves alone. A sync phase of a broadcast
that ends without a final answer after its sync op was sent counts as a
``TIMEOUT`` of its node here and in the fault log, whether or not the
broadcast ends with it. The timeout that brings the count to ``FAIL_LIMIT``
or above marks the node failed, and requests to it end with ``NODE_FAILED``
until firmware clears the mark. ``FAIL_LIMIT`` 0 marks no node. A clear of
the mark also restarts the node's count at zero.

Resynchronization
-----------------

A ring is resynchronized when its receiver leaves SYNC, after reset, or when
firmware sets its bit in ``RING_CTRL``. The engine stops allocating tags on
that ring, the transmitter sends ``FLUSH_LEN`` idle packets, and allocation
resumes once the receiver is in SYNC. Deadlines keep running. If the
receiver has not regained SYNC ``DOWN_TIME`` cycles after the flush started
the ring is reported down and raises its interrupt cause. The other rings
are not affected.

Transmission
------------

The transmitter sends one packet every 16 cycles, in the priority order flush
idles, retransmissions, due poll reads, new phases in tag allocation order,
resends of unserved requests, idles. Unserved resends come after new phases
so that requests to an absent node cannot take every slot. At least one
packet in every ``IDLE_MIN`` packets is idle, so nodes near the start of the
ring can insert. ``IDLE_MIN`` 1 makes every packet idle.

Ordering and Outcome
====================

The rules below state the outcome wherever two requests can meet on one
register or resource. Where a rule says that the order is free, either order
is a correct outcome.

=======================================  =======================================================================================================
Case                                     Outcome
=======================================  =======================================================================================================
one host, one node, several requests     applied and completed in acceptance order
one host, different nodes                order free
two hosts, one register, read or write   order free, each request applied exactly once
rmw against a write from another host    the compare-and-write never overwrites the write, the rmw merges again or ends ``CONFLICT``
two rmw on one register                  both merges take effect, in either order, or one ends ``CONFLICT``
poll against a write of the same host    the poll's reads follow the earlier write
poll against a write of another host     order free
broadcast against unicast, same host     a broadcast waits for the host's earlier requests on the ring and the host's later requests wait for it
broadcast against unicast, two hosts     order free, except that a reserved node refuses other hosts' broadcasts
reserve against queued requests          requests of other hosts allocated after the reserve completes end ``RESERVED``
node-local register against instruments  answered at once, independent of the queued access
=======================================  =======================================================================================================

A reserve completes only when no other host has a tag in flight or in
quarantine that names the node, and no other host has a broadcast in flight
or in quarantine on that ring. While a reserve waits, other hosts' requests
still in their ring queues are held back if they name that node or are
broadcasts, and so are their due poll reads of that node. The later phases
of a request already taken from its queue go ahead: the sync ops and the
broadcast phase of a broadcast, and the compare-and-write of an rmw. The
reserve therefore completes once those requests have ended within their
budgets and their tags have left quarantine. A poll holds no tag between its
reads, so a reserve can complete between two of them, and the poll's next
read then ends it ``RESERVED``.
While any node of a ring is reserved, broadcasts of other hosts on that ring
end with ``RESERVED``. A host's reservations are released when its port is
reset.

Resets
======

Every domain has its own active-low reset, asserted asynchronously and
released through a two-stage reset synchronizer, so logic leaves reset on
the second rising edge of its clock after the reset input rises. No port accepts a transfer while the
logic behind it is in reset. The effect of each reset alone is listed below.

===========================  =====================================================================
Reset                        Effect
===========================  =====================================================================
core (``rst_ni``)            controller cleared, requests held in it and the completion FIFO
                             dropped without a record, every pair unsynchronized, ``pready_o`` low
                             until the synchronized reset is released, rings transmit zero
                             bytes during reset and start with a flush
                             after release, handed-over TAP requests complete on the TAP side
                             with ``CORE_RESET``, Update-DR refused while in reset
TAP (``trst_ni``)            TAP controller to Test-Logic-Reset, TAP requests already in the
                             core run to completion and their records are discarded, TAP
                             reservations released
node ring side (``rst_ni``)  delineator to HUNT, queue, records and caches cleared, node-local
                             registers to reset values, insertion buffer emptied, bytes keep
                             forwarding unchanged on the two-cycle path, the bridge crossing
                             reset on both sides, an instrument access in progress is held
                             until acknowledged and its result discarded
node instrument side         acts as an abort, the access in flight ends with ``INST_RESET``,
(``inst_rst_ni``)            requests meanwhile are answered ``INST_RESET``
===========================  =====================================================================

A packet that a core reset cuts on the ring checks good at a node only as
given in "Packet Format", Cut Packets.

Registers
=========

APB access
----------

The APB slave decodes ``paddr_i`` as below. Every access is 32 bits wide,
and a CSR or window write with ``pstrb_i`` other than 1111 ends with
``pslverr_o`` and has no effect. ``paddr_i[1:0]`` is ignored. Writes, window
writes and reads of ``DESC_*``, ``TICKET`` and ``CPL_*`` complete without a
wait state, and other register reads with one. A transfer that is caught by
a core reset is dropped, and the same transfer presented after the release
is handled as new.

==========================  ==================================================================
Address                     Use
==========================  ==================================================================
0x0000_0000 to 0x0FFF       control and status registers
0x8000_0000 to 0xBFFF_FFFF  instrument window: ring ``paddr_i[25:24]``, node ``[23:18]``,
                            register ``[17:2]``, bits 29 to 26 ignored
other                       ``pslverr_o``
==========================  ==================================================================

A write to the instrument window is one posted write request of host 0, and
takes the ticket in ``TICKET``. An APB ticket is outstanding from the acceptance of its request
until the read of ``CPL_HEAD`` or ``CPL_DATA`` that pops its completion. A
window write or descriptor push whose ticket in ``TICKET`` is outstanding
ends with ``pslverr_o``, has no effect and leaves ``TICKET`` unchanged, so a
completion left unread for 256 requests holds back further pushes until it
is read. A read of the window ends with
``pslverr_o``. A window write or a descriptor push that finds its ring queue
full, or no free completion entry, ends with ``pslverr_o`` and has no effect.

Control and status registers
----------------------------

The controller registers are listed below. Offsets are in bytes. RW1C bits
are cleared by writing one, RW1S bits are set by writing one and clear
themselves.

======  ===================  ======  ===========  =======================================================================================================
Offset  Name                 Access  Reset        Fields
======  ===================  ======  ===========  =======================================================================================================
0x000   ``ID``               RO      0x4D50_0103  [31:16] block 0x4D50, [15:8] major release 1, [7:0] minor release 3
0x004   ``BUILD``            RO      see fields   [0] TAP, [1] sequencer, [2] broadcast, [7:4] rings 4, [15:8] tags 16
0x008   ``RING_CTRL``        RW1S    0            [3:0] resynchronize ring r
0x010   ``DESC_OP``          RW      0            [2:0] op, [5:4] ring, [13:8] node or group, [22:16] acknowledgements expected
0x014   ``DESC_ADDR``        RW      0            [15:0] register address
0x018   ``DESC_DATA``        RW      0            data, or expected value of a poll
0x01C   ``DESC_MASK``        RW      0            rmw or poll mask
0x020   ``DESC_POLL``        RW      0            [15:0] interval in ticks, [31:16] timeout in ticks
0x024   ``DESC_PUSH``        WO      --           any write pushes the descriptor as one request
0x028   ``TICKET``           RO      0            [7:0] ticket of the next accepted APB request
0x030   ``CPL_HEAD``         RO      0            [31] valid, [30] data follows, [27:24] code, [21:20] ring, [7:0] ticket
0x034   ``CPL_DATA``         RO      0            data of the head entry
0x038   ``CPL_LEVEL``        RO      0            [7:0] entries held, [15:8] entries reserved
0x040   ``ATTEMPT_TIME``     RW      0x0000_1000  [23:0] T in core cycles
0x044   ``RETRY_LIMIT``      RW      3            [3:0] R
0x048   ``QUARANTINE_TIME``  RW      0x0000_1000  [23:0] core cycles
0x04C   ``FAIL_LIMIT``       RW      4            [3:0] consecutive timeouts, 0 never marks
0x050   ``RMW_LIMIT``        RW      4            [3:0] compare-and-writes, 0 taken as 1
0x054   ``TICK_DIV``         RW      450          [11:0] core cycles per tick, 0 taken as 1
0x058   ``IDLE_MIN``         RW      16           [4:0] one idle in at most this many packets, 0 no minimum
0x05C   ``FLUSH_LEN``        RW      32           [7:0] idle packets in a flush
0x060   ``DELIN``            RW      0x0000_0607  [3:0] ALPHA, [11:8] DELTA of the receivers, 0 taken as 1
0x064   ``DOWN_TIME``        RW      0x0001_0000  [23:0] core cycles
0x070   ``NODE_COUNT``       RW      0x4040_4040  [7:0] per ring r at [8r+7:8r], nodes on the ring, 1 to 64
0x080   ``RING_STATUS[r]``   RO      0            at 0x080+4r: [1:0] delineation state, [4] down, [5] resynchronizing, [12:8] tags in use
0x100   ``FAILED[r]``        RW1C    0            at 0x100+8r low word, 0x104+8r high word: failed node bitmap
0x120   ``RESERVED[r]``      RO      0            at 0x120+8r, 0x124+8r: reserved node bitmap
0x180   ``BCAST_MAP[r]``     RO      0            at 0x180+8r, 0x184+8r: acknowledgements of the last broadcast
0x200   ``COUNT[r][k]``      RO      0            at 0x200+0x20r+4k: [15:0] saturating counter k of ring r, cleared on read
0x300   ``IRQ_STATUS``       RW1C    0            [3:0] ring down, [7:4] node failed on ring r, [8] fault record, [9] fault overflow, [10] sequencer done
0x304   ``IRQ_MASK``         RW      0            same bits, 1 enables
0x308   ``FAULT_HEAD``       RO      0            [31] valid, [25:24] ring, [21:16] node, [11:8] tag, [3:0] cause, read pops
0x30C   ``FAULT_OVERFLOW``   RO      0            [15:0] records lost, cleared on read
======  ===================  ======  ===========  =======================================================================================================

An offset inside the CSR range that holds no register reads zero and
ignores writes, and a write to a read-only register is ignored, both without
an error. A configuration field that is out of range is used as the nearest
value in range (``NODE_COUNT`` 0 as 1 and above 64 as 64), and reads back as
written. An interrupt cause is set on the rising edge of a ring going down
and on every new failed-node bit, and ``irq_o`` follows the status and mask
one cycle later. A counter read in the same cycle as an event restarts the
counter at 1. ``BUILD`` reports a unit present when its parameter is set.

The ring counters ``COUNT[r][k]`` are, by index k: 0 bad HEC in SYNC, 1 bad
CRC-16, 2 stale response, 3 duplicate response, 4 unserved request, 5
retransmission, 6 phase timeout, 7 loss of SYNC.

The fault log keeps 32 fault records in a FIFO read through
``FAULT_HEAD``, whose read pops the record it returns. Each ring has a
staging queue of eight records in front of the FIFO. Records of one ring
that arise in one cycle, up to one of each source (deadline scan, answer,
failed mark, ring down, loss of SYNC), enter its staging queue together in
the order of their cause numbers. Every cycle the oldest record of each
staging queue moves to the FIFO, the rings in order 0 to 3, and its place
in the staging queue is free for records of the same cycle. A record is lost
and counted in ``FAULT_OVERFLOW`` only when its staging queue has no room
for it or when it finds the FIFO full as it moves. A lost record shows in
``FAULT_OVERFLOW`` from the second cycle after the one it is lost in, so a
read returns the records lost up to two cycles before it and the count
restarts with those lost in the cycle before the read. ``IRQ_STATUS[8]`` is
set when a record is written to the FIFO and ``IRQ_STATUS[9]`` when one is
lost. The record causes are listed below.

=====  ====================  =======================================  =============
Cause  Name                  Event                                    Node and tag
=====  ====================  =======================================  =============
1      ``TIMEOUT``           a unicast phase ended ``TIMEOUT``         both
2      ``NOT_SENT``          a phase ended ``NOT_SENT``                both
3      ``NODE_FAILED``       a node was marked failed                 node, tag zero
4      ``RING_DOWN``         the ring was reported down               zero
5      ``SYNC_LOST``         the receiver left SYNC                   zero
6      ``NO_RECORD``         a node answered ``NO_RECORD``             both
7      ``PARTIAL``           a broadcast ended ``PARTIAL``             group, tag
8      ``BRIDGE``            a node answered ``BRIDGE_TIMEOUT`` or
                             ``INST_RESET``                           both
=====  ====================  =======================================  =============

A read of ``FAULT_HEAD`` in the cycle records move makes no room for them.
A broadcast acknowledgement with a code other than ``OK`` gives the
``PARTIAL`` record of its broadcast only.

Reading ``CPL_HEAD`` when the head entry has no data pops it. When data
follows, the entry stays until ``CPL_DATA`` is read, which pops it. Reading
``CPL_HEAD`` with the FIFO empty returns zero. The completion FIFO holds 128
entries, and a request is accepted only when an entry can be reserved for
its completion. The size lets four rings at 20 M writes/s each, about 60
requests in flight, keep their queues and held completions without a
refusal.

Test Access Port
================

The TAP follows IEEE 1149.1 with a 4-bit instruction register whose capture
value is 0001. Instruction 0001 selects ``IDCODE`` (0x1D50_0001), 1000 selects
``PACKET`` and every other value selects ``BYPASS``. Test-Logic-Reset selects
``IDCODE``. TDI enters at the most significant bit of a data register and
bit 0 leaves first on ``tdo_o``.

The ``PACKET`` data register is 144 bits long. On Update-DR with bit 143
set, the fields below are handed to the core as a request of host 1. Bits
142 to 138 are ignored.

=======  =============  ==================================
Bits     Field          Meaning
=======  =============  ==================================
137:135  op             operation, as ``host_op_e``
134:133  ring           ring
132:127  node           node or group
126:111  addr           register address
110:79   data           data or poll expected value
78:47    mask           rmw or poll mask
46:31    poll_interval  ticks
30:15    poll_timeout   ticks
14:8     ack_expected   broadcast acknowledgements
7:0      ticket         ignored, the TAP assigns its own
=======  =============  ==================================

Capture-DR loads the fields below and pops the oldest completion it shows.

======  ==========  ======================================================================
Bits    Field       Meaning
======  ==========  ======================================================================
143     valid       a completion is shown in bits 48 to 0
142     core_reset  the core is in reset as seen from TCK
141     refused     the request of the last Update-DR with bit 143 set was refused
140     crossing    the last request is still crossing, scan again
139:49  zero
48:47   host        1, the TAP
46:45   ring        ring of the completion
44:37   ticket      TAP ticket
36:33   code        completion code
32      has_data    data follows
31:0    data        data of the completion
======  ==========  ======================================================================

Bits 48 to 0 hold ``host_cpl_t`` of the oldest completion, and read zero while
bit 143 is clear. An Update-DR with bit 143 clear leaves bit 141 unchanged.

A request is refused, and has no effect, when the TAP's eight completion
entries (held or reserved) are all in use, when the core is in reset, when
the previous request is still crossing, when the ring's host 1 queue is not
ready, while requests of an earlier TAP session still run after a TAP
reset, or when the next TAP ticket is still outstanding. TAP tickets count
per accepted request and restart at 0 on ``trst_ni``. A TAP ticket is
outstanding from the acceptance of its request until the Capture-DR that
pops its completion, so a completion left unread for 256 TAP requests holds
back further requests, each refused, until it is read. Completions are returned in the order they reach the TAP, and
the order among completions ended together by a core reset is free. A
completion ended by a core reset carries ``CORE_RESET``, ``has_data`` by op
and zero data. The oldest completion waiting in the core passes to the TCK
side as soon as it arrives, whether TCK runs or not, so a later core reset
leaves it with its own code. Further completions that arrive while TCK is
stopped wait in the core and end ``CORE_RESET`` if the core is reset first.

After a TAP reset the TAP's reservations are released, and the release is
held until every request of the earlier session has completed, so an old
reserve can never be granted. The held release acts on the TAP's own
reservations alone. Requests of the other hosts are admitted meanwhile as
they would be without the reset, a reserve of a node the TAP held included.
The TAP state machine takes ``trst_ni``
directly, as the standard asks, and the completion entries leave reset with
a synchronized release, so ``core_reset`` can read 1 for about four TCK
cycles after ``trst_ni`` rises.

Command-List Sequencer
======================

The sequencer issues a list of up to 512 requests as host 2 and writes each
completion, with its list index, to a 512-entry completion queue. An entry
is written through five staging registers and stored by a write to
``SEQ_LIST_WRITE``. Its layout is given below.

====  =========================================================================================
Word  Fields
====  =========================================================================================
0     [2:0] op, [5:4] ring, [13:8] node or group, [22:16] acknowledgements expected,
      [24] fence, [25] skip condition (0 on match, 1 on timeout)
1     [15:0] register, [24:16] skip count k
2     data, or expected value of a poll
3     mask
4     [15:0] poll interval, [31:16] poll timeout, in ticks
====  =========================================================================================

Entries from ``SEQ_RANGE`` first to last are issued back to back while
completion entries are free, one per cycle at most. An entry with its fence
bit set is issued only after the completion of every earlier entry has been
written to the queue. A poll with a skip count k above 0 is always fenced,
and nothing after it is issued until its completion is written. It then
skips the next k entries when its code is ``OK`` and the condition is on
match, or when its code is ``POLL_TIMEOUT`` and the condition is on timeout.
Any other code never skips.

Stop pauses the list and start resumes it at the next index. Abort ends the
list, and entries in flight complete normally. Both act in the cycle their
write completes, and where one write sets several bits abort wins over stop
and stop over start. A request already offered to its ring queue when
stop or abort acts is still issued and counts as in flight. The list ends once nothing is in flight after its last
entry or an abort, which sets done and the interrupt cause
``IRQ_STATUS[10]``. Start clears done and aborted. The list RAM is not
cleared by a core reset and cannot be read back. The sequencer's registers
are listed below.

======  ==================  ======  ===========  =========================================================================================================
Offset  Name                Access  Reset        Fields
======  ==================  ======  ===========  =========================================================================================================
0x400   ``SEQ_CTRL``        RW1S    0            [0] start, [1] stop, [2] abort
0x404   ``SEQ_STATUS``      RO      0            [0] running, [1] stopped, [2] ending, [3] done, [4] aborted, [17:8] next index, [28:20] entries in flight
0x408   ``SEQ_RANGE``       RW      0x01FF_0000  [8:0] first, [24:16] last, ignored while running
0x40C   ``SEQ_LIST_ADDR``   RW      0            [8:0] index of the next list write, incremented by each write
0x410   ``SEQ_LIST_WORD``   RW      0            at 0x410+4w: staged entry word w, w = 0 to 4
0x424   ``SEQ_LIST_WRITE``  WO      --           stores the staged words at ``SEQ_LIST_ADDR``, ignored while running
0x430   ``SEQ_CQ_HEAD``     RO      0            [31] valid, [30] data follows, [27:24] code, [21:20] ring, [8:0] list index
0x434   ``SEQ_CQ_DATA``     RO      0            data of the head entry
0x438   ``SEQ_CQ_LEVEL``    RO      0            [9:0] entries held, [24:16] entries reserved
======  ==================  ======  ===========  =========================================================================================================

The fields of ``SEQ_STATUS`` are listed below.

=====  =========  ==========================================================================
Bits   Field      Meaning
=====  =========  ==========================================================================
0      running    set from a start until the list ends, also while stopped or ending
1      stopped    the list is paused by stop
2      ending     the list has passed its last entry or an abort has acted, and it waits
                  for the requests in flight
3      done       the list has ended
4      aborted    an abort has acted, which it does only while the list is running and not
                  ending
17:8   next       index of the next entry to issue, above last once the list has passed it
28:20  in flight  requests taken by their ring queue whose completion is not yet written
=====  =========  ==========================================================================

``SEQ_CQ_HEAD`` and ``SEQ_CQ_DATA`` pop like ``CPL_HEAD`` and ``CPL_DATA``.
Host 2 uses 8-bit tickets and never reuses one in flight. With
``SeqEnable`` 0 the registers from 0x400 read zero.
