// =============================================================================
// mpsn_cdc_catch.sv : Asynchronous pulse catcher with synchronized view
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_cdc_catch #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic set_ni,
    input  logic clear_i,
    output logic caught_o,
    output logic seen_o
);

  // ===========================================================================
  // Catcher
  // ===========================================================================

  // The set pin is the only asynchronous control of this flop. Reset clears
  // it at clock edges like any other clear, so a low input at the end of
  // reset keeps it set and the cause is not lost.
  logic caught_q;

  always_ff @(posedge clk_i or negedge set_ni) begin
    if (!set_ni) begin
      caught_q <= 1'b1;
    end else if (clear_i || !rst_ni) begin
      caught_q <= 1'b0;
    end
  end

  assign caught_o = caught_q;

  // ===========================================================================
  // Synchronizer
  // ===========================================================================

  logic              meta_q;
  logic [Stages-2:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= '0;
    end else begin
      meta_q <= caught_q;
      sync_q <= (Stages - 1)'({sync_q, meta_q});
    end
  end

  assign seen_o = sync_q[Stages-2];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_stages, Stages >= 2)

  `MPSN_ASSERT_KNOWN(a_caught_known, caught_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_seen_after_caught, $rose(seen_o) |-> $past(caught_o, Stages), clk_i, rst_ni)

  // A low input holds the catcher set whatever the clear does
  `MPSN_ASSERT(a_clear_blocked, !set_ni |-> caught_q, clk_i, rst_ni)

endmodule
