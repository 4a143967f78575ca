// =============================================================================
// mpsn_lsafe_check_tb_n1.sv : Checker testbench at one laser of 10 bits
// =============================================================================

`timescale 1ns / 1ps

module mpsn_lsafe_check_tb_n1;

  mpsn_lsafe_check_tb #(
      .NumLasers(1),
      .AdcW     (10)
  ) u_tb ();

endmodule
