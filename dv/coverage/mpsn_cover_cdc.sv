// =============================================================================
// mpsn_cover_cdc.sv : Test-plan cover points of the handshake crossing
// =============================================================================

module mpsn_cover_cdc (
    input logic src_clk_i,
    input logic src_rst_ni,
    input logic dst_clk_i,
    input logic dst_rst_ni,
    input logic held_at_src,
    input logic far_reset_at_src,
    input logic held_at_dst,
    input logic far_reset_at_dst
);

  // DR-06: one side resets while the other holds a transfer
  c_dr06_dst_reset_held: cover property (
      @(posedge src_clk_i) disable iff (!src_rst_ni) held_at_src && far_reset_at_src);
  c_dr06_src_reset_held: cover property (
      @(posedge dst_clk_i) disable iff (!dst_rst_ni) held_at_dst && far_reset_at_dst);

endmodule

bind mpsn_cdc_handshake mpsn_cover_cdc u_cover_cdc (
    .src_clk_i       (src_clk_i),
    .src_rst_ni      (src_rst_ni),
    .dst_clk_i       (dst_clk_i),
    .dst_rst_ni      (dst_rst_ni),
    .held_at_src     (busy_q),
    .far_reset_at_src(dst_in_reset_o),
    .held_at_dst     (pending),
    .far_reset_at_dst(src_in_reset_o)
);
