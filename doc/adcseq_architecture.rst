===========================================================
Marengo-PSN Monitor-Converter Sequencer Architecture
===========================================================

.. sectnum::

Design
======

``mpsn_adcseq`` is built from six units and the common FIFO, RAM and reset
synchronizer wrappers. Jobs enter through the lock intake or the scan, wait
in a lock queue or a safety slot of their converter, are converted and
averaged by the converter's controller, and leave through the result
pipeline, which calibrates them and drives both client ports. Refused
requests and unroutable scan entries skip the converters and enter the
pipeline from the error queues of the intake and the scan. Types, register
offsets and reset values are defined in ``mpsn_adcseq_pkg``. The behaviour
at the ports is specified in the Marengo-PSN Monitor-Converter Sequencer
Specification.

The units and their files are listed below.

====================  ============================  ==========================================================
Unit                  File                          Function
====================  ============================  ==========================================================
Top                   ``mpsn_adcseq.sv``            reset synchronizer, ``STATUS.IDLE``, wiring
Register block        ``mpsn_adcseq_regs.sv``       APB4 slave, global registers, windows, events, counters,
                                                    interrupt
Route table           ``mpsn_adcseq_route.sv``      route entries with parity in flops, three read ports
Lock intake           ``mpsn_adcseq_lock.sv``       request register, checks, lock queues, replacement,
                                                    intake error queue
Scan                  ``mpsn_adcseq_scan.sv``       scan list, classifier, pass timer, dispatch by converter,
                                                    scan error queue
Converter controller  ``mpsn_adcseq_conv.sv``       job choice, select, settling, window, abort, quiet period,
                                                    averaging, failures, result register (one per converter)
Result pipeline       ``mpsn_adcseq_cal.sv``        round-robin pick, calibration table, arithmetic, output
                                                    registers
====================  ============================  ==========================================================

Job Flow
========

A job is carried between units as a ``job_t`` (client identity, source
index, multiplexer input and averaging count) and ends as a ``result_t``
(client identity, source index, error flag and mean). The client identity
is the tag of a lock job, or ``{0, kind, laser}`` of a safety job, so the
pipeline can send every result to its port without a lookup. A unit offers
a job or result with a valid flag, and the taker empties it at the edge of a
cycle in which its pop or take is high.

Lock Intake
-----------

A transferred request is held in the request register and decided in the
next cycle from a combinational read of the route table. The decision is
redone in every cycle that the request waits, so a request waiting for a
full queue sees a later clear of ``CTRL.RUN``. Each converter has a FIFO of
channel numbers, ``LockDepth`` deep, and each channel has registers for its
tag, input and averaging count and a queued flag. The head job of each
queue is built from the head channel's registers.

A request for a channel whose flag is set writes the new tag in place and
sends the old tag to the error queue. The converter's take of that
channel's job in the same cycle turns the decision into an append, and the
old tag leaves with the taken job because the tag register is written at
the edge. The take only selects between two outcomes that are worked out
without it, which keeps the path from the converter's pick short.

Scan
----

The list sits in flops. A walker reads one entry a cycle and, in the next
cycle, its route, and stores the entry's class: a job of converter k with
its input and averaging count, or one of four errors (laser out of range,
bad parity, disabled, converter absent). The classes are current once 128
classifications have been made after the last write of the list or the
route table, and the walker then stops. Because the block refuses these
writes while it runs, a current class never changes under a pass.

A pass loads a vector of entries not yet dispatched, one bit per entry below
the length. Each converter takes the lowest entry of its own class from
the vector by a find-first-set and loads it into its slot, in the cycle the
slot empties, so no converter waits on another converter's slot or on a run
of other entries. Error entries go the same way into the scan error queue.
A down-counter of ``SCAN_PERIOD`` cycles paces the pass starts and marks a
late pass.

Converter Controller
--------------------

The controller has four job states: idle, settling, converting, and done
with its result waiting for the result register. The choice between the
safety slot and the lock queue depends only on registered state and the
offered valid flags, so the take is known early in the cycle. A timer
counts the cycles of settling and the d of the conversion in progress, and
the window compares use the effective ``CONV_MIN`` and ``CONV_MAX`` that the
register block keeps in flops. The sum of an averaging job starts at half
the count, so the mean is the shifted sum.

The quiet period has its own counter and flag, set by reset, an abort, an
early end, an end during the quiet period and CONV_RESTART. A separate
count of consecutive failures sets the FAILED flag, and a FAILED controller
moves jobs straight into its result register with the error flag set. The
result register is written only when it is empty, so a job that ends while
the pipeline has not yet taken the previous result waits in the done state.

Result Pipeline
---------------

The stages are listed below with the registers that each one loads. The
RTL's section headings are named after those registers. A result picked in
cycle t leaves its port in cycle t + 6, and a result register is written one
cycle after the end of conversion, so an end of conversion reaches its port
in 7 cycles when no other result waits.

=====  ===================================================================  ================
Stage  Action                                                               Registers loaded
=====  ===================================================================  ================
0      round-robin pick and calibration read address (conversion results    ``s1_*``
       only)
1      table read                                                           ``s2_*``
2      parity check, 18-bit signed difference                               ``s3_*``
3      two 18 by 8 partial products                                         ``s4_*``
4      sum of the partial products                                          ``s5_*``
5      rounding, shift and clamp                                            output registers
6      output register of the lock port or the safety stream                -
=====  ===================================================================  ================

The pick starts after the last input picked, so a waiting result is picked
within ``NumConv`` + 1 cycles. The table is written by the init sweep after
reset and by host writes, and read by the pipeline first and by a host read
in a cycle with no conversion result picked. Error results carry a flag
through the arithmetic stages and leave with data zero.

Register Block
==============

Each APB access is decoded and decided in its setup cycle, and the edge
that ends it loads ``pready_o``, ``pslverr_o``, ``prdata_o`` and the write
requests, so the slave answers without wait states from flops. The route
and scan list windows are read through combinational ports addressed from
``paddr_i``. A calibration read raises a request to the pipeline and
answers in the cycle after the table data returns. The register block
keeps the effective window, fail limit and period values in flops, so
that the comparisons in the units start from a flop.

Timing
======

The block meets the 2,222 ps clock at the ASAP7 slow corner in synthesis
and layout; the figures and the make targets that measured them are in the
README. The latest paths are the route read of the intake's request
register to ``lock_req_ready_o``, the 18 by 8 partial products, and the
scan's class vector through its find-first-set to the slot registers.
