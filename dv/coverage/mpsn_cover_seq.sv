// =============================================================================
// mpsn_cover_seq.sv : Test-plan cover points of the command-list sequencer
// =============================================================================

module mpsn_cover_seq (
    input logic clk_i,
    input logic rst_ni,
    input logic fence_wait
);

  // DR-05: a fenced entry waits for the earlier entries to complete
  c_dr05_fence_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) fence_wait);

endmodule

bind mpsn_seq_issue mpsn_cover_seq u_cover_seq (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fence_wait(enable_i && head_valid && needs_fence && (in_flight_i != '0))
);
