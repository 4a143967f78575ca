// =============================================================================
// mpsn_ring_ctrl_nobcast_tb.sv : ring unit test of the build without broadcast
// =============================================================================

`timescale 1ns / 1ps

module mpsn_ring_ctrl_nobcast_tb;

  mpsn_ring_ctrl_tb #(.BcastEnable(1'b0)) u_tb ();

endmodule
