// =============================================================================
// mpsn_fifo_formal.sv : Order and count proof harness of mpsn_fifo
// =============================================================================

module mpsn_fifo_formal #(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic out_ready_i
);

  localparam int unsigned SeqW = 8;
  localparam int unsigned LevelW = $clog2(Depth + 1);

  // The FIFO never looks at its data, so each word carries its own push
  // number and a wrong, lost or repeated word shows up as a wrong number.
  logic [  SeqW-1:0] pushed_q;
  logic [  SeqW-1:0] popped_q;
  logic              in_ready;
  logic              out_valid;
  logic [  SeqW-1:0] out_data;
  logic [LevelW-1:0] level;
  logic [  SeqW-1:0] stored;
  logic              started_q = 1'b0;

  mpsn_fifo #(
      .Width(SeqW),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (pushed_q),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .level_o    (level)
  );

  // Reference counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (in_valid_i && in_ready) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (out_valid && out_ready_i) begin
        popped_q <= popped_q + 1'b1;
      end
    end
  end

  // Start in reset
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Properties
  assign stored = pushed_q - popped_q;

  always_comb begin
    if (started_q && rst_ni) begin
      p_order : assert (!out_valid || out_data == popped_q);
      p_level : assert (SeqW'(level) == stored);
      p_valid : assert (out_valid == (stored != '0));
      p_ready : assert (in_ready == (stored < SeqW'(Depth)));
    end
  end

  // Full after the pointers wrapped, so the assumptions leave room for traffic
  always_comb begin
    if (started_q && rst_ni) begin
      v_full_wrapped : cover (popped_q > SeqW'(Depth) && !in_ready);
    end
  end

endmodule
