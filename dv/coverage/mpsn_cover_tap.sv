// =============================================================================
// mpsn_cover_tap.sv : Test-plan cover points of the TAP completion store
// =============================================================================

module mpsn_cover_tap
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [TapSlots-1:0] newly_done,
    input cpl_code_e [TapSlots-1:0] code
);

  logic core_reset_end;

  always_comb begin
    core_reset_end = 1'b0;
    for (int k = 0; k < TapSlots; k++) begin
      if (newly_done[k] && (code[k] == CplCoreReset)) begin
        core_reset_end = 1'b1;
      end
    end
  end

  // Also the case of DR-08: a handed-over TAP request ended by a core reset
  c_cpl_core_reset: cover property (@(posedge clk_i) disable iff (!rst_ni) core_reset_end);

endmodule

bind mpsn_tap_store mpsn_cover_tap u_cover_tap (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .newly_done(newly_done),
    .code      (code_d)
);
