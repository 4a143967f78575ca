// =============================================================================
// waivers.vlt : Verilator lint waivers of the TAP testbench
// =============================================================================

`verilator_config

// The stand-in and the scoreboard update their own state in place at the
// clock edge, as a program does, and drive the port only by <=.
lint_off -rule BLKSEQ -file "*dv/unit/tap/mpsn_tap_tb.sv"
