// =============================================================================
// fakeram_256x64.sv : Simulation model of the ASAP7 fakeram_256x64 macro
// =============================================================================

`include "mpsn_assert.svh"

// Read data changes only on a read and holds through writes and idle cycles
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_q[256];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

  `MPSN_ASSERT_KNOWN(a_ce_known, ce_in, clk, 1'b1)
  `MPSN_ASSERT_KNOWN(a_access_known, ce_in ? {we_in, addr_in} : '0, clk, 1'b1)

endmodule
