// =============================================================================
// mpsn_lsafe_tb_sizes.sv : Testbench tops at other build sizes
// =============================================================================

module mpsn_lsafe_tb_single;
  mpsn_lsafe_tb #(
    .NumLasers (1),
    .AdcW      (10),
    .TickCycles(16)
  ) u_tb ();
endmodule

module mpsn_lsafe_tb_wide;
  mpsn_lsafe_tb #(
    .NumLasers (64),
    .AdcW      (16),
    .TickCycles(16)
  ) u_tb ();
endmodule

module mpsn_lsafe_tb_settle;
  mpsn_lsafe_tb #(
    .NumLasers (16),
    .AdcW      (12),
    .TickCycles(450)
  ) u_tb ();
endmodule
