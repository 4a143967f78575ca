# Marengo-PSN

Marengo-PSN is a packetized instrument-access network for the electronic die
of a silicon-photonics engine, with a companion block that locks microring
resonances to their laser lines. The controller `mpsn_ctrl` takes read, write,
read-modify-write, poll and broadcast requests from an APB4 slave, an IEEE
1149.1 TAP and a command-list sequencer, and drives four byte-wide rings of
up to 64 ring nodes `mpsn_node` each. Every node reaches heater DACs, bias
DACs, monitor ADCs and status registers through an asynchronous bridge to its
own instrument clock.

```
              +---------------------------- mpsn_ctrl ----------------------------+
 APB4 ------->| APB slave, 128 completions --+                                      |
 JTAG ------->| TAP, PACKET register --------+--> host router --> ring controller 0 +--> ring 0 --> node 0 --> ... --> node 63 --+
              | sequencer, 512-entry list ---+        ^           engine, tx, rx,    |                                         |
              |                                      |           recovery           |                                         |
              |                                      |          ring controllers 1-3+--> rings 1 to 3                         |
              | CSR block, counters, fault log, irq <-- completions <---------------+<-----------------------------------------+
              +---------------------------------------------------------------------+

 mpsn_node:  ring in --> 2-stage forwarding, delineator, in-place conversion, insertion buffer --> ring out
                                         |  per-host records and queue entries
                                         v
                            instrument bridge (toggle crossing, bridge timeout, abort) --> instrument register port
```

The wavelength-lock controller `mpsn_wlock` is a block of its own. It keeps
each microring of up to 64 channels on its laser line by dithering the
heater code, demodulating the monitor photodiode samples and moving the
heater bias through a fixed-point proportional-integral servo. It has an
APB4 slave for the management core, a request and response port toward a
shared monitor ADC and a write port toward the heater DACs.

```
            +---------------------------------- mpsn_wlock ----------------------------------+
 APB4 ----->| registers, 4 servo profiles, counters ---- window operations ---+              |
            |                                                                |              |
 ADC req <--| scheduler: slot frame, tags, timeouts, ---- events, ticks ---> engine          |
 ADC rsp -->|            sweep token, event FIFO           (one a cycle)    S0 RAM read      |
            |                                                                S2 demodulator  |
 hold_i --->| synchronizer ----------------------------------------------->  S3-S6 servo    |
            |                                                                S7 mode stage   |
 DAC <------| code table: latest code a channel, round-robin <--- codes ---- S8 write-back   |
            |                                                                |   context RAM |
 locked_o <-| status: sticky events, pending vector, irq <------ events -----+              |
 irq_o <----|                                                                               |
            +-------------------------------------------------------------------------------+
```

## Features

- 16-byte packets with no frame strobe, delineated at every node and at the
  controller from a CRC-8 header check over all 16 byte phases (HUNT,
  PRESYNC, SYNC, with ALPHA 7 and DELTA 6 by default).
- A CRC-16 over header, kind bits included, and payload, and payload
  scrambling seeded from the header, so repeated register data cannot form
  false headers. A node that converts a request it could not verify marks
  its check bytes with a value that no single further byte error cancels.
- 16 tags per ring, attempt deadlines fixed at tag allocation, retransmission
  with a retry flag, tag quarantine, per-node fail-fast and ring
  resynchronization by idle flush without disturbing the other rings.
- A per-host record in every node, so a retried write or compare-and-write is
  answered from the cache and never applied twice, with sync ops after every
  reset of either side.
- Read-modify-write by compare-and-write that never overwrites another host's
  update, polls with their own timeout timer, broadcast writes with an
  acknowledgement bitmap, and node reservation.
- An asynchronous instrument bridge whose timeout code always means "not
  applied".
- A fault log of 32 records behind a staging queue per ring, so records that
  meet in one cycle are all kept, and hosts that never reuse an outstanding
  ticket.
- Build parameters that leave out the TAP, the sequencer or broadcast.

The wavelength-lock controller has these features:

- A fixed time-division frame of one slot a channel, 16 to 65,535 cycles
  long, with tagged ADC requests, response matching, a timeout that ends
  every request exactly once, and skips counted by reason.
- Square dither with blanked and kept samples, missing samples that lengthen
  their phase so both halves of an update always hold K·N samples, and a
  Q18.16 integrator with window clamp, Kp and Ki in pipeline stages of their
  own, slew limit and separate move rate.
- Channel modes OFF, QUEUED, MOVE, SWEEP, LOCKING, LOCKED, HOLD, MANUAL and
  FAULT, one sweeping channel at a time, re-acquisition on loss of power or
  at the rail, and `hold_i` that freezes every channel within one frame.
- A code table that never overflows, so a stalled DAC only pauses the loops.
- One engine operation a cycle over a context RAM on register-file macros,
  window accesses within 24 cycles and global registers without wait
  states, sticky events with a masked level interrupt, and 1 to 64 channels.

The packet format, ports, register map and ordering rules are specified in
`doc/interface.rst`; `doc/architecture.rst` describes the design as built,
`doc/design_review.rst` the review findings of both blocks and what covers
each, and `doc/verification.rst` the testbenches, targets and known issues.
The C register header is `sw/mpsn_regs.h`. The wavelength-lock controller
has its own specification (`doc/wlock_interface.rst`), architecture note
(`doc/wlock_architecture.rst`), verification document
(`doc/wlock_verification.rst`) and register header (`sw/mpsn_wlock_regs.h`).

## Release

This is release 1.1, the instrument network with the wavelength-lock
controller beside it. The network's `ID` register reads 0x4D50_0101, block
0x4D50 with major release 1 and minor release 1, and `tb_release_id` checks
it. The wavelength-lock controller's `ID` register reads 0x574C_0101, block
0x574C, release 1.1, checked by `wlock_regs`. Its layout sign-off is listed
in `syn/README.rst` and its open items in `doc/wlock_verification.rst`.

## Building and testing

The test command, run by `.ci/run`, is:

```
make -j2 --output-sync=target coverage lint test elab mutants formal
```

The command runs line and branch coverage with the test plan's cover points
beside lint on every build, the unit and top-level tests, the elaboration
check, the mutants and the formal proofs of both blocks, two targets at a
time. It took 23 minutes on 8 cores and needs about 16 GB of memory. Other
targets: `make model` (protocol models), `make test-long` (long tests,
throughput), `make synth` (full-size synthesis), `make gl-ctrl` and
`make gl-wlock` (top-level tests on the synthesized controller and
wavelength-lock controller) and `make pnr` (layout, equivalence and
gate-level tests of the units). The tools that run each step, their
versions and their options are listed in `tools/README.rst`, and the layout
flow in `syn/README.rst`.

## Measured results

The figures below were measured by the make target named beside each.
Targets are those of the requirements. Every figure was measured on the RTL
of this release, except the throughput and the protocol models, which were
measured on that of release 1.0, whose only change in 1.1 is the `ID`
value.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acknowledged 32-bit writes per ring, four 64-node rings loaded through APB | 20 M/s per ring | 21.1 to 21.5 M/s per ring, 85.0 M/s together | `make test-long TESTS=tb_throughput` |
| Transactions at one corrupted byte in 10,000 on every ring | each ends once, within its budget plus two round trips | passed on three seeds, every completion checked, worst 4,364 cycles | `make test TESTS="tb_errors tb_errors_2 tb_errors_3"` |
| The same with cancelling byte-error pairs around random targets | each ends once, within its budget plus two round trips | passed on three seeds, 279 to 300 pairs a run, worst 8,683 cycles | `make test TESTS="tb_paired_errors_1 tb_paired_errors_2 tb_paired_errors_3"` |
| Back in SYNC after a garbage burst or byte slip | DELTA+1 packet times (112 bytes) | controller 89 to 95 bytes, nodes 96 bytes | `make test TESTS="tb_delin node_delin"` |
| Poll timeout | no earlier than programmed, at most one interval late | 0.27 to 0.97 ticks late | `make test TESTS=tb_poll_timeout` |
| Unit and top-level tests of both blocks | all pass | 203 passed, 0 failed | `make test` |
| Line and branch coverage of the RTL | 90 % | 98.5 % of lines, 97.4 % of branches of both blocks, every exclusion with a reason | `make coverage` |
| Cover points of the test plan | every point hit or waived with a reason | all 86 hit | `make coverage` |
| Formal proofs | all proved | 5 unbounded proofs in 7 tasks (the FIFO's at three depths) and 5 cover tasks pass, the node's exactly-once rule among them | `make formal` |
| Mutants | all killed, at most two waived | 29 of 30 killed, 1 waived | `make mutants` |
| Protocol models | no error | 5 checks pass, 8 findings reproduced with their fix off | `make model` |
| Full-size synthesis of `mpsn_ctrl`, slow corner | 2222 ps | +149.6 ps worst setup slack, three equal runs on the 1.1 RTL | `make synth-mpsn_ctrl` |
| Synthesized controller from unknown state, directed test | control outputs known from reset, test passes | passed on the 1.1 RTL, 32,119 cycles checked | `make gl-ctrl` |

The wavelength-lock controller's figures were measured on the RTL of this
release, each by the make target named beside it. Targets are those of its
specification, and the closed-loop figures are taken on the testbench's ring
model with the reset profile.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acquisition, 32 channels | each LOCKED within 32 updates of the end of its own sweep | worst 4.5 updates (sweeps of 256 codes), 8.0 (sweeps of 2,048 codes) | `make test TESTS=wlock_acquire`, `make test-long TESTS=wlock_acquire_long` |
| Accuracy while LOCKED | mean within FWHM/32 (16 codes), every update within FWHM/8 (64) | mean 0.61 codes, worst 4.2 | `make test TESTS=wlock_accuracy` |
| Tracking, drift of FWHM/64 per update | no unlock | no unlock, worst 12.1 codes | `make test TESTS=wlock_tracking` |
| Step of FWHM/4 | within FWHM/32 in 40 updates, neighbours LOCKED | 3.6 updates, neighbours LOCKED | `make test TESTS=wlock_step` |
| Hold | no bias change, relock without a sweep | no change, relocked in 5.0 updates | `make test TESTS=wlock_hold_target` |
| Range, 128 codes from each end and at 32,768 | lock and accuracy target | worst 1.6 codes | `make test TESTS=wlock_wl01_range` |
| Neighbours through a disable and re-sweep | both LOCKED | both LOCKED, worst 21.5 codes | `make test TESTS=wlock_wl05_neighbours` |
| Engine throughput, `SLOT_CYCLES` 16, 32 channels | every slot served | 1,280 of 1,280 | `make test TESTS=wlock_throughput` |
| APB wait states | 0 for globals, window within 24 cycles | 0, window worst 19 | `make test TESTS=wlock_apb_waits` |
| Line and branch coverage | 90 % | 98.5 % of lines, 97.5 % of branches | `make coverage` |
| Cover points | every point hit or waived with a reason | 129 of 130 hit, 1 waived with its reason | `make coverage` |
| Formal proofs | all proved | 4 unbounded proofs (6 tasks) and 4 cover tasks pass | `make formal` |
| Mutants | all killed, at most two waived | 15 of 15 killed (M39 to M53) | `make mutants` |
| Full-size synthesis, slow corner | 2222 ps | +1.0 ps worst setup slack, three equal runs | `make synth-mpsn_wlock` |
| Layout of the whole block, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +171.3/+319.2 ps, hold +61.1/+12.3 ps, routed netlist proved equal | `make pnr-unit-mpsn_wlock` |
| Synthesized block from unknown state, `enable_lock` | control outputs known from reset, test passes | passed, 233,715 cycles checked, none unknown | `make gl-wlock` |

The acquisition over the reset sweep range, which is the whole code range,
misses its target as stated (`wlock_acquire_reset_small`, a known issue).

Layout, equivalence and gate-level results of the node and of the
controller's units are in `syn/README.rst` (`make pnr`). Every unit routes
with no DRC violation and no negative slack at either corner, and every
routed netlist is proved equal to its RTL. The controller is laid out unit
by unit, not whole.

## Known issues

Every feature of both blocks is built. The known issues of the network are
listed in `doc/verification.rst` and those of the wavelength-lock controller
in `doc/wlock_verification.rst`, each in section Known Issues. The main ones
are these:

- The long test `wlock_acquire_reset_small` fails the acquisition target
  as stated: over the reset sweep range, which is the whole code range, the
  move back to the peak alone takes about 190 updates. The channel locks
  4.1 updates after it enters LOCKING.
- The wavelength-lock controller meets the clock in synthesis by +1.0 ps
  only. Its layout keeps +171.3 ps at WC.
- Its routed netlist is proved equal with the checker's check for glitches
  on clocks and resets off.
- The controller is laid out unit by unit, not whole.
- `make coverage` leaves out tests that add no point and a few long ones,
  each named with its reason in `dv/coverage/left_out.txt`. All of them run
  in `make test`.
