// =============================================================================
// waivers.vlt : Verilator lint waivers of the host side testbench
// =============================================================================

`verilator_config

// The reference model and the stand-ins update their own state in place at
// the clock edge, as a program does, and drive the devices only by <=.
lint_off -rule BLKSEQ -file "*dv/unit/apb/mpsn_apb_tb.sv"

// Tasks take ring, node and register numbers as int so that loops can pass
// their indices, and use only the low bits.
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/apb/mpsn_apb_tb.sv" -match "*Bits of function variable are not used*"

// A unit build uses only part of the register map constants.
lint_off -rule UNUSEDPARAM -file "*rtl/ctrl/mpsn_host_pkg.sv"
