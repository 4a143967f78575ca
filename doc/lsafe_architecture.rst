==========================================================
Marengo-PSN Laser-Array Safety Monitor Architecture
==========================================================

.. sectnum::

Design
======

``mpsn_lsafe`` is built from six units and two common wrappers. Samples pass
through the checker into the laser control, which owns every laser's state,
causes and enable register. The register block faces the APB port, and the
limit store keeps the limits with their parity. The trip inputs and the
clock monitor hold the asynchronous parts of the block. Types, register
offsets and reset values are defined in ``mpsn_lsafe_pkg``. The behaviour at
the ports is specified in the Marengo-PSN Laser-Array Safety Monitor
Specification.

The units and their files are listed below.

=================  ==========================  =============================================================
Unit               File                        Function
=================  ==========================  =============================================================
Top                ``mpsn_lsafe.sv``           reset synchronizers, output gates, wiring
Register block     ``mpsn_lsafe_regs.sv``      APB4 slave, key lock, global registers, laser windows,
                                               command acceptance
Events             ``mpsn_lsafe_events.sv``    events, interrupt, counters and first-fault record, inside
                                               the register block
Limit store        ``mpsn_lsafe_limits.sv``    four limits a laser with parity, checker and host read
                                               ports, parity scan
Checker            ``mpsn_lsafe_check.sv``     sample pipeline, compares and consecutive runs
Laser control      ``mpsn_lsafe_ctrl.sv``      states, causes, spread by scope, timers, global faults,
                                               catcher clears
Trip inputs        ``mpsn_lsafe_trip.sv``      one pulse catcher per trip line and one for the interlock
Clock monitor      ``mpsn_lsafe_clkmon.sv``    watches of both clocks, CLOCK latch, ``CLK_LIMIT`` crossing
=================  ==========================  =============================================================

The two wrappers below were added to the common set for this block. They
hold the only cells that an asynchronous input passes on its way to a pin.

====================  =======================================================================
Wrapper               Function
====================  =======================================================================
``mpsn_cdc_catch``    flop set asynchronously while ``set_ni`` is low, cleared at clock edges
                      by ``clear_i`` or while ``rst_ni`` is low, followed by a synchronizer of
                      ``Stages`` flops that reset to 0
``mpsn_safe_gate``    AND of ``Inputs`` (2 to 4) signals. The ASAP7 build
                      (``MPSN_ASAP7_MACROS``) instantiates one AND cell, so that the layout
                      can keep it and the constraints can name it
====================  =======================================================================

The catcher's flop has no asynchronous reset. A set wins over a clear at the
same edge, and a catcher whose input is low when the core reset ends stays
set, so the cause is latched after reset.

Unit Interfaces
===============

Every unit port is listed below, with its timing. "Registered" means driven
directly by a flop of the unit. A sample valid on the port in cycle t is
captured at edge 1, its limits are registered at edge 2, its runs and result
flags at edge 3, and the control unit latches its cause at edge 4. Each unit
takes ``clk_i`` and the reset of its own domain (``rst_ni``), which are not
repeated in the tables. N stands for ``NumLasers``, and ``x N`` marks an
unpacked array of one entry a laser.

Register Block
--------------

The register block's ports are listed below. The APB ports are the
top-level ports, passed through.

=========================  ===  ==================  =========================================================
Port                       Dir  Type                Timing and meaning
=========================  ===  ==================  =========================================================
``paddr_i``                in   ``[ApbAddrW-1:0]``  APB4 address
``psel_i``                 in   1                   APB4 select
``penable_i``              in   1                   APB4 enable
``pwrite_i``               in   1                   APB4 write
``pwdata_i``               in   ``word_t``          APB4 write data
``pstrb_i``                in   4                   APB4 write strobes
``prdata_o``               out  ``word_t``          read data, from registers
``pready_o``               out  1                   ready
``pslverr_o``              out  1                   slave error
``trip_count_o``           out  ``run_t``           ``TRIP_COUNT`` as written, registered
``low_count_o``            out  ``run_t``           ``LOW_COUNT`` as written, registered
``sample_timeout_o``       out  ``timeout_t``       ``SAMPLE_TIMEOUT``, registered
``settle_o``               out  ``settle_t``        ``SETTLE``, registered
``ref_limit_o``            out  ``limit_cnt_t``     ``REF_LIMIT``, registered
``clk_limit_o``            out  ``limit_cnt_t``     core copy of ``CLK_LIMIT``, registered
``clk_limit_write_o``      out  1                   pulse at the edge that writes ``CLK_LIMIT``, new value on
                                                    ``clk_limit_o`` from the next cycle
``lim_write_o``            out  1                   limit write, pulse in the access cycle
``lim_laser_o``            out  ``laser_t``         laser of the limit write
``lim_sel_o``              out  ``limit_e``         limit of the write
``lim_value_o``            out  ``[AdcW-1:0]``      value of the write
``inject_o``               out  1                   accepted INJECT, pulse in the access cycle
``inject_laser_o``         out  ``laser_t``         laser of the INJECT
``inject_sel_o``           out  ``limit_e``         limit whose parity bit is flipped
``host_laser_o``           out  ``laser_t``         laser whose limits are read for ``prdata_o``
``host_limits_i``          in   ``[AdcW-1:0] x 4``  limits of ``host_laser_o``, combinational
``limits_ok_i``            in   ``[N-1:0]``         consistent limits, registered
``parity_bad_i``           in   ``[N-1:0]``         parity failing, registered
``cmd_valid_o``            out  1                   accepted command, pulse in the access cycle
``cmd_laser_o``            out  ``laser_t``         laser of the command
``cmd_code_o``             out  ``cmd_e``           ENABLE, DISABLE, CLEAR or TEST
``scope_write_o``          out  1                   ``CONFIG`` write, pulse in the access cycle
``scope_laser_o``          out  ``laser_t``         laser of the ``CONFIG`` write
``scope_o``                out  ``scope_e``         written ``SCOPE``
``group_o``                out  ``group_t``         written group number
``clear_global_o``         out  1                   accepted CLEAR_GLOBAL, pulse in the access cycle
``state_i``                in   ``state_e x N``     laser states, registered
``causes_i``               in   ``causes_t x N``    latched causes, registered
``scope_i``                in   ``scope_e x N``     scopes, registered
``group_i``                in   ``group_t x N``     group numbers, registered
``held_i``                 in   ``[N-1:0]``         held lasers, combinational from registered state
``trip_live_i``            in   ``[N-1:0]``         synchronized trip catchers
``global_i``               in   ``globals_t``       latched global faults
``global_live_i``          in   ``globals_t``       live global causes
``fault_enter_i``          in   ``[N-1:0]``         lasers that entered FAULT at the previous edge
``global_rise_i``          in   ``globals_t``       global bits that rose at the previous edge
``warn_valid_i``           in   1                   a warning latched at the previous edge
``warn_laser_i``           in   ``laser_t``         laser of the warning
``first_valid_i``          in   1                   first-fault candidate, one cycle after the latching edge
``first_global_i``         in   1                   candidate is a global fault
``first_laser_i``          in   ``laser_t``         laser of the candidate
``first_cause_i``          in   ``cause_e``         cause code of the candidate
``first_sample_valid_i``   in   1                   candidate carries a sample
``first_sample_i``         in   ``[AdcW-1:0]``      sample of the candidate
``last_power_i``           in   ``[AdcW-1:0] x N``  last POWER samples, registered
``last_current_i``         in   ``[AdcW-1:0] x N``  last CURRENT samples, registered
``error_sample_i``         in   1                   sample with the error flag, pulse at edge 1
``drop_sample_i``          in   1                   sample of a laser at or above ``NumLasers``, pulse at edge 1
``irq_o``                  out  1                   interrupt, registered
=========================  ===  ==================  =========================================================

A read is split across the edge that ends the setup phase. In the setup
cycle the address selects two words side by side, and both are captured at
that edge with the window register number and a window flag. The global word
is decoded from the word address alone. The laser row is picked by an AND-OR
over the decoded laser bits of ``paddr_i``, and its limit is taken from
``host_limits_i`` by ``paddr_i[3:2]``. In the access phase ``prdata_o`` is the
field of the captured row that the captured register number selects while
the window flag is set, and the captured global word otherwise. No path from
``paddr_i`` runs on to ``prdata_o``, and every select of the output mux is a
register. The capture registers are listed below.

=============  ==========================================================================
Register       Content
=============  ==========================================================================
``global_q``   global register word, zero for a write, a misaligned or unmapped address
               and every laser window
``row_q``      state, causes, scope, group, flags and last samples of the addressed
               laser, and the limit that ``paddr_i[3:2]`` picks
``win_reg_q``  window register number (``paddr_i[4:2]``)
``window_q``   aligned read of a window of a laser below ``NumLasers``
=============  ==========================================================================

An error read therefore returns zero from ``global_q``, and a read of
``COMMAND`` returns zero from the output mux.

Limit Store
-----------

The limit store's ports are listed below.

=====================  ===  ==================  ===================================================
Port                   Dir  Type                Timing and meaning
=====================  ===  ==================  ===================================================
``write_i``            in   1                   limit write, takes effect at the ending edge
``write_laser_i``      in   ``laser_t``         laser of the write
``write_sel_i``        in   ``limit_e``         limit of the write
``write_value_i``      in   ``[AdcW-1:0]``      value of the write
``inject_i``           in   1                   flip a stored parity bit
``inject_laser_i``     in   ``laser_t``         laser of the flip
``inject_sel_i``       in   ``limit_e``         limit of the flip
``check_laser_i``      in   ``laser_t``         laser read for the checker
``check_limits_o``     out  ``[AdcW-1:0] x 4``  its limits, combinational
``host_laser_i``       in   ``laser_t``         laser read for the register block
``host_limits_o``      out  ``[AdcW-1:0] x 4``  its limits, combinational
``limits_ok_o``        out  ``[N-1:0]``         ``POWER_LOW`` < ``POWER_WARN`` <= ``POWER_TRIP``, registered
``parity_bad_o``       out  ``[N-1:0]``         parity failing, registered
=====================  ===  ==================  ===================================================

Checker
-------

The checker's ports are listed below.

==========================  ===  ==================  ===========================================================
Port                        Dir  Type                Timing and meaning
==========================  ===  ==================  ===========================================================
``sample_valid_i``          in   1                   top-level sample port
``sample_laser_i``          in   ``laser_t``         laser of the sample
``sample_kind_i``           in   ``kind_e``          POWER or CURRENT
``sample_data_i``           in   ``[AdcW-1:0]``      sample
``sample_error_i``          in   1                   conversion failed
``check_laser_o``           out  ``laser_t``         stage 1 laser to the limit store, registered
``check_limits_i``          in   ``[AdcW-1:0] x 4``  limits of ``check_laser_o``
``trip_count_i``            in   ``run_t``           ``TRIP_COUNT``
``low_count_i``             in   ``run_t``           ``LOW_COUNT``
``on_i``                    in   ``[N-1:0]``         lasers in ON, registered in the control unit
``result_valid_o``          out  1                   good in-range sample, registered at edge 3
``result_laser_o``          out  ``laser_t``         laser of the result
``result_kind_o``           out  ``kind_e``          kind of the result
``result_sample_o``         out  ``[AdcW-1:0]``      sample of the result
``result_over_power_o``     out  1                   POWER run above ``POWER_TRIP`` reached ``TRIP_COUNT``
``result_over_current_o``   out  1                   CURRENT run above ``CURRENT_MAX`` reached ``TRIP_COUNT``
``result_under_power_o``    out  1                   POWER run below ``POWER_LOW`` while ON reached ``LOW_COUNT``
``result_warn_o``           out  1                   POWER sample above ``POWER_WARN``
``last_power_o``            out  ``[AdcW-1:0] x N``  last POWER samples, registered at edge 3
``last_current_o``          out  ``[AdcW-1:0] x N``  last CURRENT samples, registered at edge 3
``error_sample_o``          out  1                   in-range sample with the error flag, pulse at edge 1
``drop_sample_o``           out  1                   laser at or above ``NumLasers``, pulse at edge 1
==========================  ===  ==================  ===========================================================

Laser Control
-------------

The laser control's ports are listed below. The checker results and the
register block's commands arrive as described in the tables above.

==========================  ===  ==================  ============================================================
Port                        Dir  Type                Timing and meaning
==========================  ===  ==================  ============================================================
``result_*_i``              in   as the checker      checker results, edge 3
``on_o``                    out  ``[N-1:0]``         lasers in ON, registered
``cmd_valid_i``             in   1                   accepted command
``cmd_laser_i``             in   ``laser_t``         laser of the command
``cmd_code_i``              in   ``cmd_e``           code of the command
``scope_write_i``           in   1                   ``CONFIG`` write
``scope_laser_i``           in   ``laser_t``         laser of the ``CONFIG`` write
``scope_i``                 in   ``scope_e``         written ``SCOPE``
``group_i``                 in   ``group_t``         written group number
``clear_global_i``          in   1                   accepted CLEAR_GLOBAL
``sample_timeout_i``        in   ``timeout_t``       ``SAMPLE_TIMEOUT``
``settle_i``                in   ``settle_t``        ``SETTLE``
``state_o``                 out  ``state_e x N``     laser states, registered
``causes_o``                out  ``causes_t x N``    latched causes, registered
``scope_o``                 out  ``scope_e x N``     scopes, registered
``group_o``                 out  ``group_t x N``     group numbers, registered
``held_o``                  out  ``[N-1:0]``         held lasers, from registered state
``global_o``                out  ``globals_t``       latched global faults
``global_live_o``           out  ``globals_t``       live global causes
``fault_enter_o``           out  ``[N-1:0]``         entries into FAULT, one cycle after the edge
``global_rise_o``           out  ``globals_t``       rising global bits, one cycle after the edge
``warn_valid_o``            out  1                   warning, one cycle after the edge
``warn_laser_o``            out  ``laser_t``         laser of the warning
``first_*_o``               out  as the registers    first-fault candidate, one cycle after the latching edge
``parity_bad_i``            in   ``[N-1:0]``         parity failing
``trip_seen_i``             in   ``[N-1:0]``         synchronized trip catchers
``trip_clear_o``            out  ``[N-1:0]``         catcher clears, from registered state
``interlock_seen_i``        in   1                   synchronized interlock catcher
``interlock_clear_o``       out  1                   interlock catcher clear, from registered state
``clock_fault_i``           in   1                   synchronized CLOCK latch
``clock_live_i``            in   1                   synchronized reference watch expired
``ref_stale_i``             in   1                   core watch of ``ref_clk_i`` expired
``enable_o``                out  ``[N-1:0]``         enable registers, to the output gates
``fault_o``                 out  1                   a laser in FAULT or a global fault latched, registered
==========================  ===  ==================  ============================================================

Trip Inputs
-----------

The trip inputs' ports are listed below.

======================  ===  ==================  ======================================================
Port                    Dir  Type                Timing and meaning
======================  ===  ==================  ======================================================
``trip_ni``             in   ``[N-1:0]``         top-level trip lines, asynchronous
``interlock_ok_i``      in   1                   top-level interlock, asynchronous, used as the set
``trip_clear_i``        in   ``[N-1:0]``         clears at the next edge, lose to a low input
``interlock_clear_i``   in   1                   clear of the interlock catcher
``trip_caught_o``       out  ``[N-1:0]``         raw catchers, to the output gates
``interlock_caught_o``  out  1                   raw interlock catcher, to the output gates
``trip_seen_o``         out  ``[N-1:0]``         catchers through two flops of ``clk_i``
``interlock_seen_o``    out  1                   interlock catcher through two flops of ``clk_i``
======================  ===  ==================  ======================================================

Clock Monitor
-------------

The clock monitor's ports are listed below. It takes both clocks and both
domain resets (``rst_ni`` and ``ref_rst_ni``).

======================  ===  ===============  ===========================================================
Port                    Dir  Type             Timing and meaning
======================  ===  ===============  ===========================================================
``ref_limit_i``         in   ``limit_cnt_t``  ``REF_LIMIT``
``clk_limit_i``         in   ``limit_cnt_t``  core copy of ``CLK_LIMIT``
``clk_limit_write_i``   in   1                ``CLK_LIMIT`` written
``clear_clock_i``       in   1                accepted CLEAR_GLOBAL
``ref_stale_o``         out  1                core watch of ``ref_clk_i`` expired, registered in ``clk_i``
``clock_fault_o``       out  1                CLOCK latch through two flops of ``clk_i``
``clock_live_o``        out  1                reference watch expired, through two flops of ``clk_i``
``clock_ok_o``          out  1                inverse of the CLOCK latch, a ``ref_clk_i`` flop
======================  ===  ===============  ===========================================================

Clock Domains and Crossings
===========================

The core domain holds every unit but the reference half of the clock
monitor. The reference domain holds the watch of ``clk_i``, the CLOCK latch,
the reference copy of ``CLK_LIMIT`` and the reference toggle.

The core toggle changes every 64 ``clk_i`` cycles. In the reference domain
it is synchronized, and a counter of ``ref_clk_i`` cycles restarts at zero at
the edge after its synchronized value changes. The watch has expired while
the counter has reached the reference copy of ``CLK_LIMIT``, a limit of zero
acting as one, and the CLOCK latch is set at the edge at which the watch
expires. The core watch of the reference toggle, which changes every
``ref_clk_i`` cycle, counts ``clk_i`` cycles against ``REF_LIMIT`` in the
same way and drives ``ref_stale_o``. Each counter compares its value before
the increment with a registered limit less one, so the compare runs beside
the adder. The counters hold at their largest value.

A ``CLK_LIMIT`` write and a CLEAR_GLOBAL each set a pending flag in the core
domain. A transfer carries either the value, read from the core copy as it
starts, or the clear. When both are pending the older goes first, and a
pending value or clear waits while a transfer is in flight. A clear that
arrives while the watch has expired leaves the latch set.

The crossings are listed below.

================================  =================  ========================  ===========================================
Signal                            Direction          Wrapper                   Why it is safe
================================  =================  ========================  ===========================================
``trip_ni``, ``interlock_ok_i``   port to core       ``mpsn_cdc_catch``        the catcher holds the event until the core
                                                                               has latched its cause and the input is
                                                                               high again, and only the catcher is read
                                                                               by the synchronizer
core toggle                       core to reference  ``mpsn_cdc_sync``         one bit from a flop, each level held for
                                                                               64 ``clk_i`` cycles, more than two
                                                                               ``ref_clk_i`` cycles at every ratio
reference toggle                  reference to core  ``mpsn_cdc_sync``         one bit from a flop, each level held for a
                                                                               ``ref_clk_i`` cycle, at least four
                                                                               ``clk_i`` cycles
CLOCK latch, watch expired        reference to core  ``mpsn_cdc_sync``         two independent levels, each from a flop
``CLK_LIMIT`` value, clear        core to reference  ``mpsn_cdc_handshake``    the word is held in the source register
                                                                               until its toggle has crossed and been
                                                                               acknowledged
CLOCK latch to the pins           reference to pin   ``mpsn_safe_gate``        reaches ``laser_en_o`` and ``fault_o``
                                                                               through the gate cell alone, and no flop
                                                                               of ``clk_i`` samples it there
``rst_ni``                        port to each       ``mpsn_rst_sync``         asserted asynchronously, released by the
                                  domain                                       last of three flops of each clock
================================  =================  ========================  ===========================================

The handshake's response is not used. A transfer that a reset aborts needs
no retry, because both domains share ``rst_ni`` and a reference reset returns
the reference copy to 64.

Shutdown Paths and Constraints
==============================

Four paths turn a laser off, listed below with the constraint on each in
``mpsn_lsafe.sdc``. The enable register, the trip catcher, the interlock
catcher and the inverse of the CLOCK latch are the four inputs of each
laser's output gate, the catchers inverted. ``fault_o`` is the inverse of a
two-input gate whose inputs are the inverted fault register of the control
unit and the inverse of the CLOCK latch.

============================  ===================================================  =============================================
Path                          Route                                                Constraint
============================  ===================================================  =============================================
trip line                     ``trip_ni`` [n], catcher set pin, gate n,            ``set_max_delay`` 1000 ps port to port, no
                              ``laser_en_o`` [n]                                   external delay on either port
interlock                     ``interlock_ok_i``, catcher set pin, every gate,     as the trip line
                              ``laser_en_o``
stopped ``clk_i``             CLOCK latch, every gate and the fault gate,          output delay zero against ``ref_clk_i``, so
                              ``laser_en_o`` and ``fault_o``                       one reference period
sample, command, global       enable register, gate, ``laser_en_o``                output delay zero against ``clk_i``
fault
============================  ===================================================  =============================================

The trip and interlock limit is timed through the catcher's set pin, which
needs the timing arcs through set and reset pins (``sta_preset_clear_arcs_enabled``);
without them the limit finds no path. With those arcs on, each domain's
reset also reaches data pins and outputs through the flops that it clears.
Those paths occur only as the reset is asserted, while every flop behind
them is held too, and are not timed. The release is still timed at the
reset pins.

The other exceptions are listed below.

==================================================  =============================================================
Exception                                           Reason
==================================================  =============================================================
``set_max_delay`` 2222 ps from ``clk`` to           the domains meet only in the crossings of section 3, where
``ref_clk`` and back, without clock latency         each word, flag and toggle must settle within one core cycle,
                                                    before the second synchronizer stage samples it. Clock
                                                    groups would cut these limits and are not used
no hold check from ``clk`` to ``ref_clk`` and       each word is held until its toggle has been acknowledged
back
false path from ``trip_ni`` and ``interlock_ok_i``  the synchronizer is the first clocked receiver behind the
to the catchers' first synchronizer stage           set pin
no hold or removal check from ``trip_ni`` and       the release of a set races ``clk_i``, and a late resolution
``interlock_ok_i``                                  is seen only by the synchronizer and by a gate whose enable
                                                    register is already low
false path from ``rst_ni``                          it reaches flops only through the reset synchronizers
==================================================  =============================================================

The APB and sample ports get 889 ps of external delay at most and 50 ps at
least, as the other blocks' flop-to-flop ports do.

Resets
======

``rst_ni`` feeds one ``mpsn_rst_sync`` of three stages per domain. The
resets of the domains are listed below.

==========  ======================  ================================================================
Domain      Released                Held in reset
==========  ======================  ================================================================
core        third ``clk_i`` edge    every core register, the synchronizers of the catchers; each
            after ``rst_ni`` rises  catcher is cleared at every edge while its input is high
reference   third ``ref_clk_i``     CLOCK latch (clear), reference copy of ``CLK_LIMIT`` (64), watch
            edge                    count (zero), reference toggle
==========  ======================  ================================================================

The catchers have no asynchronous reset, so a trip line or interlock that is
low at the end of reset keeps its catcher set and latches its cause. The
handshake wrapper resets each half by its own domain's reset and its toggles
only while both are in reset.

Implementation
==============

The block is synthesized at the ASAP7 slow corner with ``make
synth-mpsn_lsafe``, at the default parameters. Three runs of that target on
the same RTL gave identical reports, whose figures are listed below.

=====================================  ===================================================
Item                                   Result
=====================================  ===================================================
cell area                              2,379 µm², 14,920 cells, 3,246 flops
worst setup slack at 2222 ps           174 ps, ``pwdata_i`` to the laser control's
                                       ``armed_q``
read path, ``paddr_i`` to ``row_q``    186 ps
trip line and interlock to pins        within the 1000 ps limit, which is part of the
                                       worst slack above
=====================================  ===================================================

The layout is built and signed off at both ASAP7 corners (WC and BC) with
``make pnr-unit-mpsn_lsafe``, which also proves the routed netlist equal to
the RTL. Its figures are listed below.

=====================================  ===================================================
Item                                   Result
=====================================  ===================================================
cells, area                            16,491 cells, 2,513 µm²
setup slack, WC and BC                 157 ps and 311 ps, the WC path from the laser
                                       control's ``scope_q`` to ``pslverr_o``
hold slack, WC and BC                  57 ps and 26 ps
read path, ``paddr_i`` to ``row_q``    472 ps of setup slack at WC
crossing slack, WC and BC              725 ps and 864 ps, 74 ends under the limit
trip line to pin, WC                   212 ps at most, 16 of 16 paths
interlock to pins, WC                  275 ps at most, 16 of 16 paths
unrouted nets, DRC violations          0 and 0
equivalence, routed netlist to RTL     equivalent
=====================================  ===================================================

The synthesized netlist passes the directed netlist test of ``make
gl-lsafe``, with the control outputs checked on 972 cycles after reset.

Every output gate is one AND cell (``AND4x2`` for a laser, ``AND2x2`` for
``fault_o``), and every catcher is a flop with asynchronous set and reset
whose reset pin is tied off.
