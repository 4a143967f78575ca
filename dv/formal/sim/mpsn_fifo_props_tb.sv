// =============================================================================
// mpsn_fifo_props_tb.sv : FIFO proof properties as concurrent assertions
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_fifo_props_harness #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   pops_o
);

  localparam int unsigned SeqW = 8;
  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic              rst_n;
  logic              in_valid;
  logic              in_ready;
  logic              out_valid;
  logic              out_ready;
  logic [  SeqW-1:0] out_data;
  logic [LevelW-1:0] level;
  logic [  SeqW-1:0] pushed_q;
  logic [  SeqW-1:0] popped_q;
  logic [  SeqW-1:0] stored;

  mpsn_fifo #(
      .Width(SeqW),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (pushed_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
  );

  // Reference counts, the push number being the data
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  assign stored = pushed_q - popped_q;

  // ===========================================================================
  // Properties
  // ===========================================================================

  `MPSN_ASSERT(p_order, out_valid |-> out_data == popped_q, clk_i, rst_n)
  `MPSN_ASSERT(p_level, SeqW'(level) == stored, clk_i, rst_n)
  `MPSN_ASSERT(p_valid, out_valid == (stored != '0), clk_i, rst_n)
  `MPSN_ASSERT(p_ready, in_ready == (stored < SeqW'(Depth)), clk_i, rst_n)
  `MPSN_ASSERT(p_pop_next, out_valid && out_ready |=> !out_valid || out_data == $past(out_data) + 1'b1,
               clk_i, rst_n)

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int pops = 0;
  int full_cycles = 0;

  always_ff @(posedge clk_i) begin
    if (rst_n && out_valid && out_ready) begin
      pops <= pops + 1;
    end
    if (rst_n && !in_ready) begin
      full_cycles <= full_cycles + 1;
    end
  end

  initial begin
    int unsigned push_bias;
    int unsigned pop_bias;
    done_o      = 1'b0;
    pops_o      = 0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    out_ready   = 1'b0;
    push_bias   = 50;
    pop_bias    = 50;
    repeat (3) @(posedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle % 500 == 0) begin
        push_bias = $urandom_range(90, 10);
        pop_bias  = $urandom_range(90, 10);
      end
      in_valid  = $urandom_range(99) < push_bias;
      out_ready = $urandom_range(99) < pop_bias;

      // Reset held across a rising edge, now and then
      if ($urandom_range(2999) == 0) begin
        rst_n = 1'b0;
        @(posedge clk_i);
        @(negedge clk_i);
        rst_n = 1'b1;
      end
    end

    if (full_cycles == 0) begin
      $error("fifo depth %0d never full", Depth);
    end
    $display("fifo depth %0d: %0d pops, %0d full cycles", Depth, pops, full_cycles);
    pops_o = pops;
    done_o = 1'b1;
  end

endmodule

module mpsn_fifo_props_tb;

  logic       clk;
  logic [2:0] done;
  int         pops[3];

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  mpsn_fifo_props_harness #(
      .Depth(2)
  ) u_depth2 (
      .clk_i (clk),
      .done_o(done[0]),
      .pops_o(pops[0])
  );

  mpsn_fifo_props_harness #(
      .Depth(4)
  ) u_depth4 (
      .clk_i (clk),
      .done_o(done[1]),
      .pops_o(pops[1])
  );

  mpsn_fifo_props_harness #(
      .Depth(5)
  ) u_depth5 (
      .clk_i (clk),
      .done_o(done[2]),
      .pops_o(pops[2])
  );

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (pops[0] > 1000 && pops[1] > 1000 && pops[2] > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("too few pops to exercise the properties");
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
