// =============================================================================
// waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

`verilator_config

// The disable iff term of every multi-cycle assertion counts as a synchronous
// use of the reset. Only reset nets are waived, so any other signal used both
// as an asynchronous control and as data is still reported.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*rst_n*'"

// The output flop of the reset synchronizer drives asynchronous resets and
// the disable iff term of every assertion downstream, which the linter also
// counts as a synchronous use. Only that flop is waived.
lint_off -rule SYNCASYNCNET -file "*/mpsn_rst_sync.sv" -match "*flopped as both synchronous and async: '*.out_q'"

// The package holds constants for the controller and the node, and every
// build uses only part of them.
lint_off -rule UNUSEDPARAM -file "*/mpsn_pkg.sv"

// The wavelength-lock package holds the register map, and each unit uses
// only its own part of it.
lint_off -rule UNUSEDPARAM -file "*/mpsn_wlock_pkg.sv"

// The converter sequencer package holds the register map and the sizes of
// every unit, and each unit uses only its own part of them.
lint_off -rule UNUSEDPARAM -file "*/mpsn_adcseq_pkg.sv"

// A catcher's set input is an asynchronous set alone in the design. Only the
// assertion that the set holds the catcher samples it at clock edges, which
// the linter counts as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*set_ni'"
lint_off -rule SYNCASYNCNET -file "*/mpsn_lsafe.sv" -match "*flopped as both synchronous and async: 'trip_ni'"
lint_off -rule SYNCASYNCNET -file "*/mpsn_lsafe.sv" -match "*flopped as both synchronous and async: 'interlock_ok_i'"
