// =============================================================================
// mpsn_ram_1p.sv : Single-port RAM with one-cycle read
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_ram_1p #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef MPSN_ASAP7_MACROS
  // Arrays up to this size stay in flops
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacros = Depth * Width > MaxFlopBits;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (UseMacros) begin : g_macro

    // =========================================================================
    // Banks of fakeram_256x128 or fakeram_256x64
    // =========================================================================

    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroAddrW = 8;
    localparam int unsigned MacroWidth = (Width > 64) ? 128 : 64;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0] wdata_wide;
    logic [Cols*MacroWidth-1:0] rdata_wide[Rows];
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;


    if (Cols * MacroWidth > Width) begin : g_wdata_pad
      assign wdata_wide = {{(Cols * MacroWidth - Width) {1'b0}}, wdata_i};
    end else begin : g_wdata
      assign wdata_wide = wdata_i;
    end

    if (AddrW > MacroAddrW) begin : g_row
      assign macro_addr = addr_i[MacroAddrW-1:0];
      assign row        = addr_i[AddrW-1:MacroAddrW];
    end else if (AddrW == MacroAddrW) begin : g_one_row
      assign macro_addr = addr_i;
      assign row        = '0;
    end else begin : g_shallow
      assign macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, addr_i};
      assign row        = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_bank_row
      logic ce;

      assign ce = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_bank_col
        if (MacroWidth == 128) begin : g_wide
          fakeram_256x128 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_wide[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_narrow
          fakeram_256x64 u_macro (
              .clk    (clk_i),
              .ce_in  (ce),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MacroWidth+:MacroWidth]),
              .rd_out (rdata_wide[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    logic [Cols*MacroWidth-1:0] rdata_row;

    // Output bank of the last read
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (req_i && !we_i) begin
          rd_row_q <= row;
        end
      end

      // Row values past the last bank never occur
      if (Rows == 2 ** RowW) begin : g_read
        assign rdata_row = rdata_wide[rd_row_q];
      end else begin : g_read_guarded
        assign rdata_row = (rd_row_q > RowW'(Rows - 1)) ? rdata_wide[0] : rdata_wide[rd_row_q];
      end
    end else begin : g_one_bank
      assign rdata_row = rdata_wide[0];
    end

    assign rdata_o = rdata_row[Width-1:0];

    if (Cols * MacroWidth > Width) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^rdata_row[Cols*MacroWidth-1:Width];
    end

  end else begin : g_array

    // =========================================================================
    // Behavioral array
    // =========================================================================

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;
    logic [Width-1:0] read_word;

    // Addresses past the end are illegal. Reading word 0 for them keeps
    // simulation and netlist alike for a depth that is not a power of two.
    if (Depth == 2 ** AddrW) begin : g_read
      assign read_word = mem_q[addr_i];
    end else begin : g_read_guarded
      assign read_word = (addr_i > AddrW'(Depth - 1)) ? mem_q[0] : mem_q[addr_i];
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= read_word;
        end
      end
    end

    assign rdata_o = rdata_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_depth, Depth >= 2)
  `MPSN_ASSERT_INIT(c_addr_width, AddrW == $clog2(Depth))

  `MPSN_ASSERT_KNOWN(a_req_known, req_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_access_known, req_i ? {we_i, addr_i} : '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_addr_range, req_i |-> 32'(addr_i) < Depth, clk_i, rst_ni)

endmodule
