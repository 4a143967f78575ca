// =============================================================================
// mpsn_cdc_sync.sv : Two-flop synchronizer
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_cdc_sync #(
    parameter int unsigned             Width      = 1,
    parameter logic        [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  // Bits are synchronized one by one. A word crosses here only if it is Gray
  // coded or held stable until the receiver has seen a separate flag.
  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

  `MPSN_ASSERT_INIT(c_width, Width >= 1)

endmodule
