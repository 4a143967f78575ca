// =============================================================================
// mpsn_tb_reduced.sv : testbenches of the reduced controller builds
// =============================================================================

module mpsn_tb_notap;
  mpsn_tb_top u_tb ();
  defparam u_tb.u_ctrl.TapEnable = 0;
endmodule

module mpsn_tb_noseq;
  mpsn_tb_top u_tb ();
  defparam u_tb.u_ctrl.SeqEnable = 0;
endmodule

module mpsn_tb_nobcast;
  mpsn_tb_top u_tb ();
  defparam u_tb.u_ctrl.BcastEnable = 0;
endmodule
