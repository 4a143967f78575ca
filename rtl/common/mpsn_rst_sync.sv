// =============================================================================
// mpsn_rst_sync.sv : Reset synchronizer, asynchronous assert
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The output stage is a variable of its own, so the stages read as data
  // and the flop that drives downstream resets stay apart for lint.
  logic [Stages-2:0] stage_q;
  logic              out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= (Stages - 1)'({stage_q, 1'b1});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= 1'b0;
    end else begin
      out_q <= stage_q[Stages-2];
    end
  end

  assign rst_no = out_q;

  `MPSN_ASSERT_INIT(c_stages, Stages >= 2)

endmodule
