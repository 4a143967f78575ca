// =============================================================================
// mpsn_lsafe_check_tb_n64.sv : Checker testbench at 64 lasers of 16 bits
// =============================================================================

`timescale 1ns / 1ps

module mpsn_lsafe_check_tb_n64;

  mpsn_lsafe_check_tb #(
      .NumLasers(64),
      .AdcW     (16)
  ) u_tb ();

endmodule
