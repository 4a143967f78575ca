=====================================================
Marengo-PSN Wavelength-Lock Controller Architecture
=====================================================

.. sectnum::

Design
======

``mpsn_wlock`` is built from the nine units below around one pipeline, the
engine, which owns the channel context RAM. Types, the register map and the
context layout are defined in ``mpsn_wlock_pkg``. The block takes the
project's common wrappers: ``mpsn_rst_sync`` for its reset, ``mpsn_cdc_sync``
for ``hold_i``, ``mpsn_ram_1r1w`` for the context RAM and ``mpsn_fifo`` where
a FIFO is needed. The behaviour at the ports is specified in the
Marengo-PSN Wavelength-Lock Controller Specification.

The units and their files are listed below.

=======================  =============================  =======================================================
Unit                     File                           Function
=======================  =============================  =======================================================
Top                      ``mpsn_wlock.sv``              reset synchronizer, ``hold_i`` synchronizer, wiring
Register block           ``mpsn_wlock_regs.sv``         APB4 slave, global registers, profiles, counters,
                                                        window operations toward the engine
Status                   ``mpsn_wlock_status.sv``       sticky events, pending vector, ``locked_o``, ``irq_o``
Scheduler                ``mpsn_wlock_sched.sv``        slot timer, ADC requests and responses, timeouts,
                                                        event FIFO, ticks, sweep token, skip counts
Code table               ``mpsn_wlock_dac.sv``          latest code and pending bit per channel, round-robin
                                                        drain to the DAC port
Engine                   ``mpsn_wlock_engine.sv``       admission, context RAM, pipeline registers, window
                                                        reads and configuration writes, write-back
Demodulator              ``mpsn_wlock_demod.sv``        sample accumulation and phase counting (stage 2)
Servo                    ``mpsn_wlock_servo.sv``        error, products, integrator, target, slew (stages 3-6)
Mode control             ``mpsn_wlock_mode.sv``         transitions, commands, hold, codes, events (stage 7)
=======================  =============================  =======================================================

Engine Pipeline
===============

The engine admits one operation a cycle and writes its context back eight
stages later. The stages are given below.

=====  =================================================================
Stage  Work
=====  =================================================================
S0     admission, event before window operation, context RAM read
S1     context word, profile of the channel, window read data and
       configuration write
S2     demodulator, registered
S3-S6  servo, four stages, used at an update end, and at S3 the
       power comparisons of the mode stage
S7     mode control, registered
S8     write-back: context RAM, code table, status, class, token,
       window answer
=====  =================================================================

A channel is in flight from its admission cycle through its write-back
cycle. The in-flight vector that the scheduler reads includes a window
operation admitted in the current cycle, so a slot decision and a window
admission of the same channel never meet. An event admitted in the current
cycle is left out, because the scheduler still holds it as queued in that
cycle, and this keeps the event FIFO head off the slot decision path.
Because the next operation of a channel enters at the earliest in the cycle after the write-back, its RAM read sees the
written word and no bypass is needed.

The servo's clamps compare each shifted term with bounds less the other
addend, registered a stage before, so a compare runs beside its add rather
than after it. The scheduler registers the channels of a response and of a
transfer decoded, matches a response per channel, keeps a flag for each
timer at zero, and keeps the event FIFO's level one-hot, so that the late
push decisions only select among values computed ahead.

The power comparisons of the mode stage are formed at S3 from the
demodulator's registered context and carried beside the servo as flags
(``power_flags_t``): a sweep step's power above the held peak, below half of
it with the peak at ``MIN_PEAK``, the peak found, and an update's mean power
below the loss limit. The mode stage then only selects on registered bits,
to end a sweep at its first resonance and to count a loss run. It also
stores an output code that has not changed, so that the compare with the
last code written only decides the code table write.

Each gain of the servo is moved up by 31 less its shift in the error stage,
so that bits 62 to 31 of the 63-bit product are the shifted term and no
shifter follows the multiplier. The radix-4 digits of the error are chosen
beside its saturation and registered, and each product has its own copy of
them for every 16 columns, so the product stage starts from registered row
selects of limited fan-out.

The code table drains into a pair of output registers, the DAC port
register and a skid register behind it. The table gives up its round-robin
pick whenever the skid register is empty, so the pick, the pending clears
and the pointer after the last channel taken depend on registers only.
``dac_ready_i`` enables the port register and decides whether the code
taken goes to the port or to the skid register, and whether the skid
register empties into the port. The port transfers back to back, and an
idle port offers a new code in the second cycle after its write-back.

The profile of a channel is read at S1 from the live profile registers and
carried with the operation. A window read returns the context word at S1.
A configuration write replaces its field at S1. A command is decided in the
mode stage.

Unit Interfaces
===============

The signals between units are listed below. Every one is driven from a
register unless noted.

=============================  ==========  ================  ===========================================================
Signal                         From        To                Meaning
=============================  ==========  ================  ===========================================================
``ev_valid``, ``ev``           scheduler   engine            head of the event FIFO (``event_t``)
``ev_ready``                   engine      scheduler         head taken, combinational from ``ev.chan``
``host_valid``, ``host_op``    registers   engine            window operation (``host_op_t``), held until taken
``host_ready``                 engine      registers         window operation taken
``host_done``, ``host_rdata``  engine      registers         write-back of the window operation, with read data
``init_done``                  engine      registers         contexts written after reset
``inflight``                   engine      scheduler         per channel, combinational with a window admission
``cmd_admit``, ``cmd_chan``    engine      scheduler         a command entered the engine, combinational
``class_we``, ``class``        engine      scheduler         class of the channel after write-back (``class_e``)
``token_release``              engine      scheduler         the written-back channel releases the sweep token
``code_valid``, ``code``       engine      code table        new output code at write-back
``dac_busy``                   code table  scheduler         per channel, a code pending, held or offered
``wb_valid``, ``wb_events``    engine      status            events set and ``locked`` value at write-back
``ev_clear``                   registers   status            write-one-to-clear of one channel's events
``events``, ``pending``        status      registers         sticky bits and pending vector
``profiles``                   registers   engine            the four profiles (``profile_t``)
``run``, ``slot_cycles``,      registers   scheduler         frame settings, timeout in use
``adc_timeout``
``counts``                     scheduler   registers         one-cycle count pulses (``sched_count_t``)
=============================  ==========  ================  ===========================================================

The servo is a fixed-latency pipeline of ``ServoStages`` cycles from
``servo_in_t`` to ``servo_out_t``. The mode stage takes the operation, the
context after the demodulator, the demodulator flags (``demod_flags_t``),
the servo results and the channel profile, and registers the new context,
the code write, the events, the class and the token release.

Context RAM
===========

The context word (``chan_ctx_t``) is 491 bits. Above 4,096 bits the RAM
wrapper maps it to register-file macros, eight 64-bit columns deep enough
for ``NumChannels``. After reset the engine writes ``CtxDefault`` to every
channel before it takes any operation.
