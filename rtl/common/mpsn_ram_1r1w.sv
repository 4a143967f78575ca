// =============================================================================
// mpsn_ram_1r1w.sv : One-read one-write RAM with one-cycle read
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_ram_1r1w #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 32,
    parameter int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             wr_en_i,
    input  logic [AddrW-1:0] wr_addr_i,
    input  logic [Width-1:0] wr_data_i,
    input  logic             rd_en_i,
    input  logic [AddrW-1:0] rd_addr_i,
    output logic [Width-1:0] rd_data_o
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
    // Banks of fakeregfile_128x64
    // =========================================================================

    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0] wr_data_wide;
    logic [Cols*MacroWidth-1:0] rd_data_wide[Rows];
    logic [MacroAddrW-1:0] wr_macro_addr;
    logic [MacroAddrW-1:0] rd_macro_addr;
    logic [RowW-1:0] wr_row;
    logic [RowW-1:0] rd_row;


    if (Cols * MacroWidth > Width) begin : g_wdata_pad
      assign wr_data_wide = {{(Cols * MacroWidth - Width) {1'b0}}, wr_data_i};
    end else begin : g_wdata
      assign wr_data_wide = wr_data_i;
    end

    if (AddrW > MacroAddrW) begin : g_row
      assign wr_macro_addr = wr_addr_i[MacroAddrW-1:0];
      assign rd_macro_addr = rd_addr_i[MacroAddrW-1:0];
      assign wr_row        = wr_addr_i[AddrW-1:MacroAddrW];
      assign rd_row        = rd_addr_i[AddrW-1:MacroAddrW];
    end else if (AddrW == MacroAddrW) begin : g_one_row
      assign wr_macro_addr = wr_addr_i;
      assign rd_macro_addr = rd_addr_i;
      assign wr_row        = '0;
      assign rd_row        = '0;
    end else begin : g_shallow
      assign wr_macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, wr_addr_i};
      assign rd_macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, rd_addr_i};
      assign wr_row        = '0;
      assign rd_row        = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_bank_row
      logic wen;
      logic ren;

      assign wen = wr_en_i && (wr_row == RowW'(r));
      assign ren = rd_en_i && (rd_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_bank_col
        fakeregfile_128x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (wr_macro_addr),
            .wdata_in (wr_data_wide[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (rd_macro_addr),
            .rdata_out(rd_data_wide[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    logic [Cols*MacroWidth-1:0] rd_data_row;

    // Output bank of the last read
    if (Rows > 1) begin : g_row_select
      logic [RowW-1:0] rd_row_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rd_row_q <= '0;
        end else if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      // Row values past the last bank never occur
      if (Rows == 2 ** RowW) begin : g_read
        assign rd_data_row = rd_data_wide[rd_row_q];
      end else begin : g_read_guarded
        assign rd_data_row = (rd_row_q > RowW'(Rows - 1)) ? rd_data_wide[0] : rd_data_wide[rd_row_q];
      end
    end else begin : g_one_bank
      assign rd_data_row = rd_data_wide[0];
    end

    assign rd_data_o = rd_data_row[Width-1:0];

    if (Cols * MacroWidth > Width) begin : g_pad
      logic unused_pad;

      assign unused_pad = ^rd_data_row[Cols*MacroWidth-1:Width];
    end

  end else begin : g_array

    // =========================================================================
    // Behavioral array
    // =========================================================================

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rd_data_q;
    logic [Width-1:0] read_word;

    // Addresses past the end are illegal. Reading word 0 for them keeps
    // simulation and netlist alike for a depth that is not a power of two.
    if (Depth == 2 ** AddrW) begin : g_read
      assign read_word = mem_q[rd_addr_i];
    end else begin : g_read_guarded
      assign read_word = (rd_addr_i > AddrW'(Depth - 1)) ? mem_q[0] : mem_q[rd_addr_i];
    end

    // A read of the word written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_q <= read_word;
      end
    end

    assign rd_data_o = rd_data_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_depth, Depth >= 2)
  `MPSN_ASSERT_INIT(c_addr_width, AddrW == $clog2(Depth))

  `MPSN_ASSERT_KNOWN(a_enable_known, {wr_en_i, rd_en_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_wr_addr_known, wr_en_i ? wr_addr_i : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_rd_addr_known, rd_en_i ? rd_addr_i : '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_wr_range, wr_en_i |-> 32'(wr_addr_i) < Depth, clk_i, rst_ni)
  `MPSN_ASSERT(a_rd_range, rd_en_i |-> 32'(rd_addr_i) < Depth, clk_i, rst_ni)

endmodule
