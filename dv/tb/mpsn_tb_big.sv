// =============================================================================
// mpsn_tb_big.sv : testbench with four rings of 64 nodes
// =============================================================================

module mpsn_tb_big;

  mpsn_tb_top #(
    .Nodes0(64),
    .Nodes1(64),
    .Nodes2(64),
    .Nodes3(64)
  ) u_tb ();

endmodule
