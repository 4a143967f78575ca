# Marengo-PSN

Marengo-PSN is a packetized instrument-access network for the electronic die
of a silicon-photonics engine, with three companion blocks: one locks
microring resonances to their laser lines, one keeps every laser of the
engine's laser array inside its safe limits, and one sequences the shared
monitor converters for both. The controller `mpsn_ctrl` takes read, write,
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
 DAC <------| output register pair <-- code table: latest code a channel <-- S8 write-back   |
            |                                                                |   context RAM |
 locked_o <-| status: sticky events, pending vector, irq <------ events -----+              |
 irq_o <----|                                                                               |
            +-------------------------------------------------------------------------------+
```

The laser-array safety monitor `mpsn_lsafe` is a block of its own as well.
It checks a stream of monitor-photodiode power and bias-current samples
against per-laser limits, watches a trip line per laser from an analog
over-power comparator and an external interlock, and drives the enable line
of each of up to 64 laser drivers. A fault turns its laser off and keeps it
off until the management core clears it. A trip line or the interlock turns
lasers off through a pulse catcher and a gate cell with no clock edge, and a
stopped core or reference clock turns every laser off.

```
              +------------------------------- mpsn_lsafe -------------------------------+
 APB4 ------->| registers: key lock, window, commands, events, record, counters ---> irq_o |
              |      | limits, commands                 ^ state, causes                   |
 samples ---->| checker: capture, limit fetch, runs ---> laser control: states, causes,  |
              |      ^ limit store, parity scan          spread, timers, global faults  |
 trip_ni ---->| catchers --+--------- synchronized ------^            | enable regs      |
 interlock -->| catcher ---+                                           v                  |
 ref_clk_i -->| clock monitor: CLOCK latch (ref domain) ----> output gates --------------+--> laser_en_o
              |                                                        +----------------+--> fault_o
              +--------------------------------------------------------------------------+
```

The monitor-converter sequencer `mpsn_adcseq` is a block of its own too. It
drives the engine's shared monitor converters and their input multiplexers,
answers the wavelength-lock controller's tagged ADC requests on a port that
connects straight to that block's ADC port, and streams a paced scan of
every laser's power and bias current to the safety monitor's sample port.
Each conversion is routed to a converter and multiplexer input, settled,
timed against a window, averaged and calibrated, and every request ends in
exactly one result, an error result where a converter stops, ends out of
turn or a table entry is corrupted.

```
              +------------------------------ mpsn_adcseq ------------------------------+
 APB4 ------->| registers, windows, events, counters ----> route table (parity)  irq_o -+--> irq_o
              |      |                                      |            |                |
 lock req --->| lock intake: checks, queue per converter, --+            |                |
              |   replacement, error queue ----------+      |            |                |
              | scan: list, classifier, pass timer, -+------+            |                |
              |   slot per converter, error queue    |                   |                |
              |            | jobs                    | error results     |                |
              |            v                         |                   |                |
 conv k <---->| controller k: choice, settle, window,|                   |                |
  sel, start, |   abort, quiet, average, FAILED ---> result register     |                |
  abort, eoc  |                                      v                   |                |
              | result pipeline: round robin, calibration table, difference, multiply,     |
              |   round and clamp --------------------------------------+-----------------+--> lock rsp
              |                                                         +-----------------+--> safety samples
              +--------------------------------------------------------------------------+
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
- A sweep that ends at its first resonance, a loss limit of half the peak,
  and UNLOCKED with a lock-loss count on every loss of lock.

The laser-array safety monitor has these features:

- Laser states OFF, STARTING, ON and FAULT, with causes OVER_POWER,
  OVER_CURRENT, UNDER_POWER, TRIP, NO_SAMPLE, CONFIG, TEST, GROUP and GLOBAL
  latched per laser, and a fault that always wins over a command decided
  for the same edge.
- One sample a cycle in any laser order, with consecutive-sample runs per
  laser and kind, so an over-limit sample turns its laser off at the fourth
  clock edge after its port cycle.
- Spread of a fault to the laser's group or to the whole array, held from
  registered state until the faulting laser is cleared.
- Pulse catchers on every trip line and on the interlock that latch pulses
  shorter than a clock period and force the enable low with no clock edge.
- Watches of the core clock from the reference clock and of the reference
  clock from the core clock, the CLOCK latch forcing every enable low and
  `fault_o` high while the core clock is stopped.
- Limits with parity and a continuous parity scan, a key lock on every
  configuration register and command that can turn a laser on, a
  first-fault record with a cycle timestamp, sticky events, saturating
  counters, and 1 to 64 lasers.

The monitor-converter sequencer has these features:

- Up to 8 converters with multiplexers of up to 64 inputs, 64 lock
  channels and 64 lasers, samples of 10 to 16 bits.
- A route per source (lock channel, laser POWER, laser CURRENT) with
  enable, converter, multiplexer input, averaging count of 1 to 8 and
  parity, and a 256-entry calibration table of offset and Q2.14 gain with
  parity on register-file macros.
- A lock queue per converter with at most one queued job a channel, where
  a new request of a queued channel takes over its place and tag and the
  replaced request ends at once with an error response.
- A scan list of 128 entries paced by `SCAN_PERIOD`, in which each
  converter takes its own entries in list order without waiting on
  another's, with OVERRUN for a late pass.
- A window per converter, abort at its end, quiet periods after every
  failure, FAILED after `FAIL_LIMIT` consecutive failures and
  CONV_RESTART, so that no end of conversion outside its window is
  delivered as a good sample.
- One result a cycle through a pipelined calibration (18-bit difference,
  18 by 16 multiply, rounding half up, clamp), sticky events with a masked
  level interrupt and saturating counters.

The packet format, ports, register map and ordering rules are specified in
`doc/interface.rst`; `doc/architecture.rst` describes the design as built,
`doc/design_review.rst` the review findings of the four blocks and what
covers each, and `doc/verification.rst` the testbenches, targets and known
issues.
The C register header is `sw/mpsn_regs.h`. The wavelength-lock controller
has its own specification (`doc/wlock_interface.rst`), architecture note
(`doc/wlock_architecture.rst`), verification document
(`doc/wlock_verification.rst`) and register header (`sw/mpsn_wlock_regs.h`),
and so have the safety monitor (`doc/lsafe_interface.rst`,
`doc/lsafe_architecture.rst`, `doc/lsafe_verification.rst`,
`sw/mpsn_lsafe_regs.h`) and the converter sequencer
(`doc/adcseq_interface.rst`, `doc/adcseq_architecture.rst`,
`doc/adcseq_verification.rst`, `sw/mpsn_adcseq_regs.h`).

## Release

This is release 1.3: the instrument network, the wavelength-lock
controller, the laser-array safety monitor and the monitor-converter
sequencer. The four `ID` registers read 0x4D50_0103 (network, checked by
`tb_release_id`), 0x574C_0103 (wavelength-lock controller, checked by
`wlock_regs`), 0x4C53_0103 (safety monitor, checked by `lsafe_regs`) and
0x4153_0103 (converter sequencer, checked by `adcseq_apb_refusals` and
`adcseq_reset_first`), each block code with major release 1 and minor
release 3. Release 1.3 adds the converter sequencer, names the network's
assertions with the prefixes of the newer blocks, and ends every test at its
first failed check. The layout sign-off of each block is listed in
`syn/README.rst`.

## Building and testing

The test command, run by `.ci/run`, is:

```
make -j2 --output-sync=target coverage lint test elab mutants formal
```

The command runs line and branch coverage with the test plan's cover points
beside lint on every build, the unit and top-level tests, the elaboration
check, the mutants and the formal proofs of the four blocks, two targets
at a time. On a clean checkout with an empty HOME it took 39 minutes
(2,364 s) on 8 cores, with a gate-level test and a throughput run beside it
for part of that time, within the CI target of 45 minutes. It needs about 16 GB of memory. Other targets: `make model` (protocol models), `make test-long`
(long tests, throughput), `make synth` (full-size synthesis), `make gl-ctrl`,
`make gl-wlock`, `make gl-lsafe` and `make gl-adcseq` (tests on the
synthesized controller, wavelength-lock controller, safety monitor and
converter sequencer) and `make pnr` (layout, equivalence and gate-level
tests of the units). The tools that run each step, their
versions and their options are listed in `tools/README.rst`, and the layout
flow in `syn/README.rst`.

## Measured results

The figures below were measured by the make target named beside each.
Targets are those of the requirements. Every figure was measured on the
final RTL of this release, apart from the layouts of the controller's
host-side units other than the fault log, whose RTL the final changes do
not reach (`syn/README.rst`).

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acknowledged 32-bit writes per ring, four 64-node rings loaded through APB | 20 M/s per ring | 20.8 to 21.2 M/s per ring, 84.0 M/s together | `make test-long TESTS=tb_throughput` |
| Transactions at one corrupted byte in 10,000 on every ring | each ends once, within its budget plus two round trips | passed on three seeds, every completion checked, worst 4,360 cycles | `make test TESTS="tb_errors tb_errors_2 tb_errors_3"` |
| The same with cancelling byte-error pairs around random targets | each ends once, within its budget plus two round trips | passed on three seeds, 267 to 299 pairs a run, worst 8,683 cycles | `make test TESTS="tb_paired_errors_1 tb_paired_errors_2 tb_paired_errors_3"` |
| Back in SYNC after a garbage burst, DELTA 2 to 15 | DELTA+1 packet times (112 bytes at DELTA 6) | met in 900 bursts at each DELTA, worst 16 x DELTA + 7 bytes; at DELTA 6 controller 93 to 95 bytes, nodes 96 bytes | `make test TESTS="delin_sweep_bursts tb_delin node_delin"` |
| Back in SYNC after a garbage burst, DELTA 1 | DELTA+1 packet times (32 bytes) | missed in 12 of 6,000 bursts, worst 41 bytes | `make test TESTS=delin_sweep_delta1` |
| Back in SYNC after a dropped or duplicated byte | none in the requirements | DELTA 3 to 15 within DELTA+1 packet times in 900 slips at each DELTA, worst 16 x DELTA + 7 bytes; past the specified bound in 19 of 900 slips at DELTA 1 (34 bytes), worst 50 bytes, and in 1 of 900 at DELTA 2, worst 50 bytes | `make test TESTS=delin_sweep_slips` |
| Poll timeout | no earlier than programmed, at most one interval late | none early; 0.27 to 0.97 ticks late at `TICK_DIV` 37 to 1,000, counted from the first read, and 12 cycles late at `TICK_DIV` 3, counted from the push | `make test TESTS=tb_poll_timeout` |
| Unit and top-level tests of the four blocks | all pass | 370 passed, 0 failed, 2 known issues (170 and the 2 known of the network, 67 of the wavelength-lock controller, 64 of the safety monitor, 69 of the converter sequencer) | `make test` |
| Line and branch coverage of the RTL | 90 % | 98.9 % of lines, 98.0 % of branches of the four blocks (network 98.6 % and 97.5 %), every exclusion with a reason | `make coverage` |
| Cover points of the test plan | every point hit or waived with a reason | all 89 hit | `make coverage` |
| Formal proofs | all proved | 5 unbounded proofs in 7 tasks (the FIFO's at three depths) and 5 cover tasks pass, the node's exactly-once rule among them | `make formal` |
| Mutants | all killed, at most two waived | 29 of 30 killed, 1 waived | `make mutants` |
| Protocol models | no error | 5 checks pass, 8 findings reproduced with their fix off | `make model` |
| Full-size synthesis of `mpsn_ctrl`, slow corner | 2222 ps | +169.6 ps worst setup slack, two equal runs | `make synth-mpsn_ctrl`, `make gl-ctrl` |
| Synthesis of `mpsn_node`, slow corner | 2222 ps | +128.1 ps worst setup slack | `make synth-mpsn_node` |
| Layout of the node, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +535.5/+972.2 ps, hold +23.5/+13.4 ps, crossings +1872.0/+2066.7 ps, routed netlist proved equal | `make pnr-unit-mpsn_node` |
| Layout of one ring controller, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +236.2/+838.5 ps, hold +55.4/+22.6 ps, routed netlist proved equal | `make pnr-unit-mpsn_ring_ctrl` |
| Synthesized and routed node from unknown state, node test | outputs known from reset, test passes | passed on both netlists | `make pnr-gl-mpsn_node`, `make pnr-gl-routed-mpsn_node` |
| Synthesized controller from unknown state, directed test | control outputs known from reset, test passes | passed, 32,135 cycles checked | `make gl-ctrl` |

The wavelength-lock controller's figures were measured on the final RTL of
this release, each by the make target named beside it, apart from coverage,
cover points, formal proofs and mutants, which were not measured on it.
Targets are those of its specification, and the closed-loop figures are
taken on the testbench's ring model with the reset profile.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Acquisition, 32 channels | each LOCKED within 32 updates of the end of its own sweep | worst 4.4 updates (sweeps of 256 codes) | `make test TESTS=wlock_acquire` |
| Acquisition over the reset sweep range, 5 channels | the same | worst 4.9 updates | `make test TESTS=wlock_acquire_reset_small` |
| Accuracy while LOCKED | mean within FWHM/32 (16 codes), every update within FWHM/8 (64) | mean 0.60 codes, worst 3.6 | `make test TESTS=wlock_accuracy` |
| Tracking, drift of FWHM/64 per update | no unlock | no unlock, worst 12.1 codes | `make test TESTS=wlock_tracking` |
| Step of FWHM/4 | within FWHM/32 in 40 updates, neighbours LOCKED | 3.6 updates, neighbours LOCKED | `make test TESTS=wlock_step` |
| Hold | no bias change, relock without a sweep | no change, relocked in 5.0 updates | `make test TESTS=wlock_hold_target` |
| Range, 128 codes from each end and at 32,768 | lock and accuracy target | worst 1.6 codes | `make test TESTS=wlock_wl01_range` |
| Neighbours through a disable and re-sweep | both LOCKED | both LOCKED, worst 21.9 codes | `make test TESTS=wlock_wl05_neighbours` |
| Resonance jump of 330, -500 and 677 codes from a LOCKED bias | leaves LOCKED with UNLOCKED, relocks | left after 4.0 updates each; -500 and 677 re-acquired and LOCKED 4.8 updates after the sweep, 330 pulled back without a sweep and LOCKED 8.0 updates later | `make test TESTS=wlock_false_lock_jump` |
| Engine throughput, `SLOT_CYCLES` 16, 32 channels | every slot served | 1,280 of 1,280 | `make test TESTS=wlock_throughput` |
| APB wait states | 0 for globals, window within 24 cycles | 0, window worst 19 | `make test TESTS=wlock_apb_waits` |
| Line and branch coverage | 90 % | 98.6 % of lines, 97.6 % of branches | `make coverage` |
| Cover points | every point hit or waived with a reason | 129 of 130 hit, 1 waived with its reason | `make coverage` |
| Formal proofs | all proved | 4 unbounded proofs (6 tasks) and 4 cover tasks pass | `make formal` |
| Mutants | all killed, at most two waived | 15 of 15 killed (M39 to M53) | `make mutants` |
| Full-size synthesis, slow corner | 2222 ps | +18.1 ps worst setup slack | `make synth-mpsn_wlock` |
| Layout of the whole block, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +127.2/+292.5 ps, hold +61.0/+16.3 ps, routed netlist proved equal | `make pnr-unit-mpsn_wlock` |
| Synthesized block from unknown state, `enable_lock` | control outputs known from reset, test passes | passed, 215,829 cycles checked, none unknown | `make gl-wlock` |

The safety monitor's figures were measured on the RTL of this release, each
by the make target named beside it. Targets are those of its
specification, and the layout figures are those of the default size of 16
lasers.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Trip line or interlock to `laser_en_o`, routed, slow corner | at most 1.0 ns, port to port | 198.5 ps (trip), 270.7 ps (interlock) | `make pnr-unit-mpsn_lsafe` |
| Sub-period trip pulse | latches its cause | a pulse of 0.02 of a period latched | `make test TESTS=lsafe_target_pulse` |
| Over-limit sample to `laser_en_o` low, counts of one | at most 4 cycles | 4 cycles at worst | `make test TESTS=lsafe_target_sample` |
| Spread by scope | one cycle after the cause latches, within 5 of a trip line falling | 1 cycle, 5 cycles from the trip, at 16 and 64 lasers | `make test TESTS="lsafe_target_spread lsafe_target_spread_wide"` |
| Sample timeout, `SAMPLE_TIMEOUT` 100 | 100 to 204 cycles after the last good sample | 109 to 193 cycles | `make test TESTS=lsafe_target_timeout` |
| Stopped `clk_i` | every laser off and `fault_o` high within `CLK_LIMIT` + 4 reference cycles | 66.0 of 68 (`CLK_LIMIT` 64), 26.0 of 28 (24) at worst | `make test TESTS=lsafe_target_clk_stop` |
| Stopped `ref_clk_i` | every laser off within `REF_LIMIT` + 8 cycles | 132 of 136 (`REF_LIMIT` 128), 44 of 48 (40) | `make test TESTS=lsafe_target_ref_stop` |
| Start-up | no global fault after reset at every clock ratio | none after 18 resets at six ratios | `make test TESTS=lsafe_target_startup` |
| Parity | a flipped limit bit faults its laser within `NumLasers` + 4 cycles | 18 of 20 (16 lasers), 62 of 68 (64 lasers) | `make test TESTS="lsafe_target_parity lsafe_target_parity_wide"` |
| Sample throughput | one sample a cycle, none lost or checked late | 20,100 samples in 20,106 cycles, all checked | `make test TESTS=lsafe_target_throughput` |
| APB | no wait states | none in 2,000 accesses | `make test TESTS=lsafe_target_apb` |
| Settle time, `SETTLE` 10 at the reset tick | 4,500 to 4,950 cycles | 4,597 to 4,811 cycles | `make test TESTS=lsafe_target_settle` |
| Line and branch coverage | 90 % | 99.8 % of lines, 99.0 % of branches | `make coverage` |
| Cover points | every point hit or waived with a reason | all 45 hit | `make coverage` |
| Formal proofs | all proved | 6 unbounded proof tasks and 3 cover tasks pass, at 2 to 4 lasers | `make formal` |
| Mutants | all killed, at most two waived | 15 of 15 killed (M54 to M68) | `make mutants` |
| Full-size synthesis, slow corner, `ref_clk_i` 112.5 MHz | 2222 ps | +102.9 ps worst setup slack, two equal runs | `make synth-mpsn_lsafe` |
| Layout of the whole block, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +133.8/+297.8 ps, hold +56.7/+25.5 ps, routed netlist proved equal | `make pnr-unit-mpsn_lsafe` |
| Synthesized block from unknown state, directed test | control outputs known and every `laser_en_o` low after reset, test passes | passed, 972 cycles checked, none unknown | `make gl-lsafe` |

The converter sequencer's figures were measured on the RTL of this release,
each by the make target named beside it. Targets are those of its
specification, at the default size unless the item names another, and the
testbench's converter models take 30 to 40 cycles a conversion unless a test
sets other times.

| Item | Target | Measured | Make target |
|---|---|---|---|
| End of conversion to client port, with calibration reads running | at most 10 cycles when no other result waits, `NumConv` + 11 always | 7 cycles alone (4,720 reads running), 8 under load (15); 7 at 8 converters with reads back to back (19); the scoreboard held 1,147 results that ended alone to 10 cycles, worst 7 | `make test TESTS="adcseq_target_pipeline adcseq_as02_cal_reads"` |
| Result pipeline rate | one result a cycle sustained | no cycle without a result while one waited, 12,000 results at 8 converters | `make test TESTS=adcseq_as02_cal_reads` |
| Converter use | next start within 3 cycles of the previous end, plus `SETTLE` on a select change | 2 cycles, `SETTLE` + 2 | `make test TESTS=adcseq_target_restart` |
| Exactly once through stops, spurious ends, parity errors, RUN changes and failures | one response a request, one sample a dispatched entry | 6,501 responses to 6,501 requests, 476 samples, nothing owed | `make test TESTS=adcseq_target_once` |
| Timeout | abort in cycle s + w_max + 1, error result within `NumConv` + 11 | 32 of 32 aborts in that cycle, every result within 9 cycles | `make test TESTS=adcseq_target_timeout` |
| Wrong samples | no end outside its window or in a quiet period delivered as good | none through 22 rounds of late ends, ignored aborts and early ends | `make test TESTS=adcseq_as04_late_ends` |
| Lock latency, `LOCK_SHARE` 1 and 3 | within (q + 2 + ⌈(q+1)/`LOCK_SHARE`⌉) J + `NumConv` + 14 | every response within, worst 0.75 and 0.72 of its bound, q up to 7 | `make test TESTS=adcseq_target_latency` |
| Scan, default size and registers, 32 channels requesting | bound (m (`LOCK_SHARE` + 1) + 1) J, no late pass | last entry 825 cycles after the pass start (986), no late pass | `make test TESTS=adcseq_target_scan` |
| Calibration, `AdcW` 16 | every sample equal to the formula | 1,725 responses and 1,473 samples equal to the model and to a second formula, 14 extremes equal, 10 of them clamped; the two formulas agree on 462,276 points, rounding steps and corners among them | `make test TESTS="adcseq_target_calibration adcseq_as05_cal_extremes adcseq_cal_formulas"` |
| APB wait states | 0 on global registers, at most `NumConv` + 2 on calibration reads | 0, 5 | `make test TESTS=adcseq_target_apb` |
| System test with the other two blocks | channels LOCKED and lasers ON, only the lasers of a stopped converter fault with NO_SAMPLE | as stated, 1,670 lock requests answered once each | `make test TESTS=adcseq_system` |
| Full-size synthesis, slow corner | 2222 ps | +26.6 ps worst setup slack, five equal runs | `make synth-mpsn_adcseq` |
| Layout of the whole block, WC and BC | every net routed, no DRC, no negative slack | 0 DRC, 0 unrouted, setup +207.5/+770.2 ps, hold +68.3/+31.8 ps, routed netlist proved equal | `make pnr-unit-mpsn_adcseq` |
| Line and branch coverage | 90 % | 100.0 % of lines, 100.0 % of branches, 11 points excluded with their reasons | `make coverage` |
| Cover points | every point hit or waived with a reason | all 82 hit | `make coverage` |
| Formal proofs | all proved | 9 unbounded proof tasks and 5 cover tasks pass: exactly once through the intake, scan and pipeline, one conversion in flight, no result overwritten, a bounded safety wait, the access rules | `make formal` |
| Mutants | all killed, at most two waived | 13 of 15 killed, M77 and M82 proved equivalent (`dv/mutants/README.rst`) | `make mutants` |
| Synthesized block from unknown state, directed test | control outputs known from reset, test passes | passed, 11,404 cycles checked, none unknown | `make gl-adcseq` |

Layout, equivalence and gate-level results of the node and of the
controller's units are in `syn/README.rst` (`make pnr`). Every unit routes
with no DRC violation and no negative slack at either corner, and every
routed netlist is proved equal to its RTL. The controller is laid out unit
by unit, not whole.

## Known issues

Every feature of the four blocks is built. The known issues of the network
are listed in `doc/verification.rst`, those of the wavelength-lock
controller in `doc/wlock_verification.rst`, those of the safety monitor in
`doc/lsafe_verification.rst` and those of the converter sequencer in
`doc/adcseq_verification.rst`, each in section Known Issues. The main ones
are these:

- At DELTA 1 the requirement to be back in SYNC within DELTA+1 packet
  times after a garbage burst is missed in about two bursts in a thousand
  (12 of 6,000, worst 41 bytes against 32), because one good header that the
  data forms at a false phase is enough to take or hold the lock. After a
  dropped or duplicated byte, 19 of 900 slips at DELTA 1 and 1 of 900 at
  DELTA 2 take longer than the specified bound, worst 50 bytes.
- A packet that a core reset cuts after one of bytes 2 to 12 can still
  check good at a node with the zero tail as its payload, at the rate at
  which any corrupted packet passes the HEC and the CRC-16 (one CRC-16
  seed in 65,536 for the cuts after bytes 5 to 12). No class of packets
  does so as a whole, and cuts after bytes 0, 1, 13 and 14 never check
  good (`doc/interface.rst`, Cut Packets).
- A wavelength-lock resonance jump between FWHM/2 and 7/8 FWHM leaves
  LOCKED by the unlock rule and is pulled back by the servo without a new
  sweep, so it is not re-acquired. The specification's Jump target states
  this, and larger jumps re-acquire within `LOSS_COUNT` + 1 updates.
- The wavelength-lock controller meets the clock in synthesis by +18.1 ps.
  Its layout keeps +127.2 ps at WC, on a path straight through the block
  from `dac_ready_i` to `prdata_o`.
- The routed netlists of the wavelength-lock controller, the safety
  monitor and the converter sequencer are proved equal with the checker's
  check for glitches on clocks and resets off, and the safety monitor's
  crossings between its two clocks are not checked by the proof.
- The converter sequencer takes an end of conversion that falls inside a
  window without belonging to that conversion as its result, as its
  specification states (section Quiet Periods).
- The converter sequencer meets the clock in synthesis by +26.6 ps, on the
  path to `lock_req_ready_o`, its one output not driven by a flop. Its
  layout keeps +207.5 ps at WC.
- The safety monitor's model predicts no cycle for the CLOCK and REF_CLOCK
  watches. Its clock tests check the specification's bounds instead, and
  asynchronous edges closer than 15 % of a period to a clock edge are not
  run.
- The controller is laid out unit by unit, not whole, with one ring
  controller standing for the four.
- `make coverage` leaves out tests that add no point and a few long ones,
  each named with its reason in `dv/coverage/left_out.txt`. All of them run
  in `make test`.
- The mutant draw and coverage scripts are still 388 and 462 lines long.
