// =============================================================================
// mpsn_adcseq_tb_sizes.sv : Testbench tops at other build sizes
// =============================================================================

module mpsn_adcseq_tb_small;
  mpsn_adcseq_tb #(
    .NumConv    (1),
    .MuxW       (5),
    .NumChannels(1),
    .NumLasers  (1),
    .AdcW       (12),
    .LockDepth  (2)
  ) u_tb ();
endmodule

module mpsn_adcseq_tb_large;
  mpsn_adcseq_tb #(
    .NumConv    (8),
    .MuxW       (6),
    .NumChannels(64),
    .NumLasers  (64),
    .AdcW       (16),
    .LockDepth  (16)
  ) u_tb ();
endmodule
