// =============================================================================
// mpsn_fifo.sv : Flop-based synchronous FIFO
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_fifo #(
    parameter int unsigned Width  = 8,
    parameter int unsigned Depth  = 4,
    parameter int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [ Width-1:0] in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [ Width-1:0] out_data_o,
    output logic [LevelW-1:0] level_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(Depth - 1);
  localparam logic [LevelW-1:0] FullLevel = LevelW'(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [LevelW-1:0] level_q;
  logic push;
  logic pop;

  assign in_ready_o  = level_q != FullLevel;
  assign out_valid_o = level_q != '0;
  assign level_o     = level_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers and level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        level_q <= level_q + 1'b1;
      end else if (pop && !push) begin
        level_q <= level_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Pointers past the last entry never occur. Mapping them to entry 0 keeps
  // simulation and netlist alike for a depth that is not a power of two.
  if (Depth == 2 ** PtrW) begin : g_read
    assign out_data_o = mem_q[rd_ptr_q];
  end else begin : g_read_guarded
    assign out_data_o = (rd_ptr_q > LastPtr) ? mem_q[0] : mem_q[rd_ptr_q];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_depth, Depth >= 2)
  `MPSN_ASSERT_INIT(c_level_width, LevelW >= $clog2(Depth + 1))

  `MPSN_ASSERT_KNOWN(a_in_valid_known, in_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_out_ready_known, out_ready_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_out_data_known, out_valid_o ? out_data_o : '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_push_full, push |-> level_q < FullLevel, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_pop_empty, pop |-> level_q != '0, clk_i, rst_ni)
  if (Depth != 2 ** LevelW - 1) begin : g_level_range
    `MPSN_ASSERT(a_level_bound, level_q <= FullLevel, clk_i, rst_ni)
  end
  if (Depth != 2 ** PtrW) begin : g_pointer_range
    `MPSN_ASSERT(a_pointers, wr_ptr_q <= LastPtr && rd_ptr_q <= LastPtr, clk_i, rst_ni)
  end
  `MPSN_ASSERT(a_level_step, 1'b1 |=> level_q == $past(level_q) + $past(push) - $past(pop), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_out_held, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o),
               clk_i, rst_ni)

  `MPSN_COVER(v_full, !in_ready_o, clk_i, rst_ni)
  `MPSN_COVER(v_push_pop_full, !in_ready_o && out_ready_i && in_valid_i, clk_i, rst_ni)

endmodule
