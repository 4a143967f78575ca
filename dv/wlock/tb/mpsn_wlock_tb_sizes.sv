// =============================================================================
// mpsn_wlock_tb_sizes.sv : Testbench tops at other build sizes
// =============================================================================

module mpsn_wlock_tb_small;
  mpsn_wlock_tb #(
    .NumChannels(5),
    .AdcW       (12)
  ) u_tb ();
endmodule

module mpsn_wlock_tb_wide;
  mpsn_wlock_tb #(
    .NumChannels(64),
    .AdcW       (16)
  ) u_tb ();
endmodule

module mpsn_wlock_tb_single;
  mpsn_wlock_tb #(
    .NumChannels(1),
    .AdcW       (10)
  ) u_tb ();
endmodule
