// =============================================================================
// tb_mpsn_fifo.sv : Random traffic and reset test of mpsn_fifo
// =============================================================================


// One FIFO under random valid and ready, checked against a queue
module tb_mpsn_fifo_harness #(
    parameter int unsigned Width  = 16,
    parameter int unsigned Depth  = 5,
    parameter int unsigned Cycles = 20000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned LevelW = $clog2(Depth + 1);

  logic              rst_n;
  logic              in_valid;
  logic              in_ready;
  logic [ Width-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic [ Width-1:0] out_data;
  logic [LevelW-1:0] level;

  mpsn_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .level_o    (level)
  );

  // ===========================================================================
  // Reference queue and checks
  // ===========================================================================

  logic [Width-1:0] model[$];
  int errors;
  int pushes;
  int pops;
  int full_cycles;
  int blocked_pushes;
  int resets;
  int first_cycle_pushes;
  bit after_reset;
  bit pushed;

  function automatic void fail(string text);
    errors++;
    $error("[%0t] fifo depth %0d: %s", $time, Depth, text);
  endfunction

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (level != LevelW'(model.size())) begin
        fail($sformatf("level %0d, expected %0d", level, model.size()));
      end
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %0b with %0d entries", out_valid, model.size()));
      end
      if (in_ready != (model.size() < Depth)) begin
        fail($sformatf("in_ready %0b with %0d entries", in_ready, model.size()));
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          fail("pop from an empty model");
        end else begin
          if (out_data !== model[0]) begin
            fail($sformatf("out_data %h, expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
          pops++;
        end
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        pushed = 1'b1;
        pushes++;
        if (after_reset) begin
          first_cycle_pushes++;
        end
      end
      if (in_valid && !in_ready) begin
        blocked_pushes++;
      end
      if (model.size() == Depth) begin
        full_cycles++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned in_percent;
  int unsigned out_percent;

  task automatic drive_cycle();
    @(negedge clk_i);
    after_reset = 1'b0;
    if (!in_valid || pushed) begin
      in_valid = ($urandom_range(99) < in_percent);
      in_data  = Width'($urandom());
    end
    pushed = 1'b0;
    out_ready = ($urandom_range(99) < out_percent);
  endtask

  // Asserted between edges, released on a falling edge, then one push and pop
  // in the first cycle out of reset
  task automatic reset_in_traffic();
    #($urandom_range(900, 100) / 1000.0);
    rst_n = 1'b0;
    model.delete();
    pushed = 1'b0;
    resets++;
    repeat ($urandom_range(4, 2)) @(negedge clk_i);
    rst_n       = 1'b1;
    after_reset = 1'b1;
    in_valid    = 1'b1;
    in_data     = Width'($urandom());
    out_ready   = 1'b1;
  endtask

  initial begin
    errors             = 0;
    pushes             = 0;
    pops               = 0;
    full_cycles        = 0;
    blocked_pushes     = 0;
    resets             = 0;
    first_cycle_pushes = 0;
    after_reset        = 1'b0;
    pushed             = 1'b0;
    done_o             = 1'b0;
    in_valid           = 1'b0;
    in_data            = '0;
    out_ready          = 1'b0;
    rst_n              = 1'b1;

    // Power-on reset, asserted after time 0 so that every flop sees the edge
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      if (cycle % 500 == 0) begin
        case ($urandom_range(
            2
        ))
          0: begin
            in_percent  = 90;
            out_percent = 20;
          end
          1: begin
            in_percent  = 20;
            out_percent = 90;
          end
          default: begin
            in_percent  = 60;
            out_percent = 60;
          end
        endcase
      end
      if (cycle % 1000 == 700) begin
        @(posedge clk_i);
        reset_in_traffic();
      end else begin
        drive_cycle();
      end
    end

    // Drain
    @(negedge clk_i);
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (Depth + 2) @(negedge clk_i);
    if (model.size() != 0) begin
      fail($sformatf("%0d entries left after drain", model.size()));
    end

    // The run must have reached every corner it is meant to test
    if (pushes < Cycles / 4 || pops < Cycles / 4) begin
      fail($sformatf("only %0d pushes and %0d pops", pushes, pops));
    end
    if (full_cycles == 0 || blocked_pushes == 0) begin
      fail("FIFO never full");
    end
    if (resets == 0 || first_cycle_pushes != resets) begin
      fail($sformatf("%0d resets, %0d pushes in the first cycle", resets, first_cycle_pushes));
    end
    $display("fifo depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d resets", Depth, pushes,
             pops, full_cycles, resets);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule

module tb_mpsn_fifo;

  localparam int unsigned Harnesses = 3;

  logic clk;
  logic [Harnesses-1:0] done;
  int errors[Harnesses];

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  tb_mpsn_fifo_harness #(
      .Width(16),
      .Depth(2)
  ) u_depth2 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_mpsn_fifo_harness #(
      .Width(16),
      .Depth(5)
  ) u_depth5 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_mpsn_fifo_harness #(
      .Width(8),
      .Depth(16)
  ) u_depth16 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("%0d errors", total);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
