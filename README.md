# Marengo-PSN

Marengo-PSN is a packetized instrument-access network for the electronic die
of a silicon-photonics engine. The controller `mpsn_ctrl` takes read, write,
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

The packet format, ports, register map and ordering rules are specified in
`doc/interface.rst`; `doc/architecture.rst` describes the design as built,
`doc/design_review.rst` the review findings and what covers each, and
`doc/verification.rst` the testbenches, targets and known issues. The C
register header is `sw/mpsn_regs.h`.

## Release

This is release 1.0. The `ID` register reads 0x4D50_0100, block 0x4D50 with
major release 1 and minor release 0, and `tb_release_id` checks it.

## Building and testing

The test command, run by `.ci/run`, is:

```
make -j2 --output-sync=target coverage lint test elab mutants formal
```

The command runs line and branch coverage with the test plan's cover points
beside lint on every build, the unit and top-level tests, the elaboration
check, the mutants and the formal proofs, two targets at a time. It took 27
minutes on 8 cores and needs about 16 GB of memory. Other targets: `make model`
(protocol models), `make test-long` (long tests, throughput), `make synth`
(full-size synthesis), `make gl-ctrl` (top-level test on the synthesized
controller) and `make pnr` (layout, equivalence and gate-level tests of the
units). The tools that run each step, their versions and their
options are listed in `tools/README.rst`, and the layout flow in
`syn/README.rst`.

## Measured results

The figures below were measured on the RTL of this revision, each by the
make target named beside it. Targets are those of the requirements.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acknowledged 32-bit writes per ring, four 64-node rings loaded through APB | 20 M/s per ring | 21.1 to 21.5 M/s per ring, 85.0 M/s together | `make test-long TESTS=tb_throughput` |
| Transactions at one corrupted byte in 10,000 on every ring | each ends once, within its budget plus two round trips | passed on three seeds, every APB completion checked, worst 4,241 cycles | `make test TESTS="tb_errors tb_errors_2 tb_errors_3"` |
| The same with cancelling byte-error pairs around random targets | each ends once, within its budget plus two round trips | passed on three seeds, 252 to 302 pairs a run | `make test TESTS="tb_paired_errors_1 tb_paired_errors_2 tb_paired_errors_3"` |
| Back in SYNC after a garbage burst or byte slip | DELTA+1 packet times (112 bytes) | controller 89 to 95 bytes, nodes 96 bytes | `make test TESTS="tb_delin node_delin"` |
| Poll timeout | no earlier than programmed, at most one interval late | 0.27 to 0.97 ticks late | `make test TESTS=tb_poll_timeout` |
| Unit and top-level tests | all pass | 143 passed, 0 failed | `make test` |
| Line and branch coverage of the RTL | 90 % | 98.6 % of lines, 97.2 % of branches, every exclusion with a reason | `make coverage` |
| Cover points of the test plan | every point hit or waived with a reason | 84 of 86 hit, 2 waived | `make coverage` |
| Formal proofs | all proved | 6 unbounded proofs and 6 cover tasks pass, the node's exactly-once rule among them | `make formal` |
| Mutants | all killed, at most two waived | 29 of 30 killed, 1 waived | `make mutants` |
| Protocol models | no error | 5 checks pass, 8 findings reproduced with their fix off | `make model` |
| Full-size synthesis of `mpsn_ctrl`, slow corner | 2222 ps | +179.9 ps worst setup slack over four runs | `make synth` |
| Synthesized controller from unknown state, directed test | control outputs known from reset, test passes | passed, 32,119 cycles checked | `make gl-ctrl` |

Layout, equivalence and gate-level results of the node and of the
controller's units are in `syn/README.rst` (`make pnr`). Every unit routes
with no DRC violation and no negative slack at either corner, and every
routed netlist is proved equal to its RTL. The controller is laid out unit
by unit, not whole.

## Known issues

Failing tests, missed targets and features not built are listed in
`doc/verification.rst`, section Known Issues.
