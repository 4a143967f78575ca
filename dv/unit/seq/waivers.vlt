// =============================================================================
// waivers.vlt : Verilator lint waivers of the sequencer testbench
// =============================================================================

`verilator_config

// The reference model and the ring stand-ins update their own state in place
// at the clock edge, as a program does, and drive the devices only by <=.
lint_off -rule BLKSEQ -file "*dv/unit/seq/mpsn_seq_tb.sv"

// The stand-ins are cleared by the core reset, which the tasks also read.
lint_off -rule SYNCASYNCNET -file "*dv/unit/seq/mpsn_seq_tb.sv"

// The register block drives ring outputs that have no stand-in here, and the
// model compares only the fields that the specification gives a rule for.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/seq/mpsn_seq_tb.sv"

// A unit build uses only part of the shared constants.
lint_off -rule UNUSEDPARAM -file "*rtl/mpsn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/mpsn_host_pkg.sv"
