// =============================================================================
// mpsn_timebase.sv : poll tick every TICK_DIV core cycles
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_timebase
  import mpsn_host_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [TickDivW-1:0] tick_div_i,
    output logic                tick_o
);

  logic [TickDivW-1:0] limit_q;
  logic [TickDivW-1:0] count_q;
  logic                tick_q;
  logic                wrap;

  // The last count is registered, so the compare below sees no subtractor
  assign wrap = (count_q >= limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      count_q <= '0;
      tick_q  <= 1'b0;
    end else begin
      limit_q <= (tick_div_i == '0) ? '0 : tick_div_i - 1'b1;
      count_q <= wrap ? '0 : count_q + 1'b1;
      tick_q  <= wrap;
    end
  end

  assign tick_o = tick_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_count_below_limit, $stable(limit_q) |-> count_q <= limit_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_tick_at_wrap, tick_o |-> count_q == '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_tick_known, tick_o, clk_i, rst_ni)

endmodule
