// =============================================================================
// mpsn_cdc_handshake_props_tb.sv : Crossing proof properties as assertions
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_cdc_handshake_props_tb;

  localparam int unsigned SeqW = 4;
  localparam int unsigned Transfers = 3000;

  logic            src_clk;
  logic            dst_clk;
  logic            src_rst_n;
  logic            dst_rst_n;
  logic            req_valid;
  logic            req_ready;
  logic            rsp_valid;
  logic            rsp_reset;
  logic [SeqW-1:0] rsp_data;
  logic            dst_in_reset;
  logic            dst_req_valid;
  logic [SeqW-1:0] dst_req_data;
  logic            dst_rsp_valid;
  logic            src_in_reset;
  logic            answer;
  logic [SeqW-1:0] accepted_q;
  logic [SeqW-1:0] answered_q;
  logic [SeqW-1:0] returned_q;

  mpsn_cdc_handshake #(
      .ReqWidth(SeqW),
      .RspWidth(SeqW)
  ) u_dut (
      .src_clk_i      (src_clk),
      .src_rst_ni     (src_rst_n),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_data_i     (accepted_q),
      .rsp_valid_o    (rsp_valid),
      .rsp_reset_o    (rsp_reset),
      .rsp_data_o     (rsp_data),
      .dst_in_reset_o (dst_in_reset),
      .dst_clk_i      (dst_clk),
      .dst_rst_ni     (dst_rst_n),
      .dst_req_valid_o(dst_req_valid),
      .dst_req_data_o (dst_req_data),
      .dst_rsp_valid_i(dst_rsp_valid),
      .dst_rsp_data_i (answered_q),
      .src_in_reset_o (src_in_reset)
  );

  assign answer = dst_req_valid && dst_rsp_valid;

  // ===========================================================================
  // Reference counts
  // ===========================================================================

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      accepted_q <= '0;
      returned_q <= '0;
    end else begin
      if (req_valid && req_ready) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (rsp_valid) begin
        returned_q <= returned_q + 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      answered_q <= '0;
    end else if (answer) begin
      answered_q <= answered_q + 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Source domain
  `MPSN_ASSERT(p_one_open, SeqW'(accepted_q - returned_q) <= 1, src_clk, src_rst_n)
  `MPSN_ASSERT(p_return_order, rsp_valid |-> rsp_data == returned_q && answered_q != returned_q,
               src_clk, src_rst_n)
  `MPSN_ASSERT(p_answered_first, SeqW'(answered_q - returned_q) <= 1, src_clk, src_rst_n)
  `MPSN_ASSERT(p_ready_idle, req_ready |-> SeqW'(accepted_q - returned_q) == SeqW'(rsp_valid),
               src_clk, src_rst_n)
  `MPSN_ASSERT(p_no_abort, !rsp_reset, src_clk, src_rst_n)

  // Destination domain
  `MPSN_ASSERT(p_shown_once, SeqW'(accepted_q - answered_q) <= 1, dst_clk, dst_rst_n)
  `MPSN_ASSERT(p_answer_order, answer |-> dst_req_data == answered_q, dst_clk, dst_rst_n)
  `MPSN_ASSERT(p_shown_open, dst_req_valid |-> accepted_q != answered_q, dst_clk, dst_rst_n)

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Periods of the two clocks change with the seed
  realtime src_half;
  realtime dst_half;

  initial begin
    src_half = 1.111;
    dst_half = 1.0 + $urandom_range(4000) / 1000.0;
    src_clk  = 1'b0;
    forever #(src_half) src_clk = !src_clk;
  end

  initial begin
    dst_clk = 1'b0;
    #0.37;
    forever #(dst_half) dst_clk = !dst_clk;
  end

  // Destination answers after a random wait
  always_ff @(negedge dst_clk) begin
    dst_rsp_valid <= dst_req_valid && ($urandom_range(3) == 0);
  end

  int returns = 0;

  always_ff @(posedge src_clk) begin
    if (rsp_valid) begin
      returns <= returns + 1;
    end
  end

  // Cycle watchdog
  initial begin
    repeat (Transfers * 200) @(posedge src_clk);
    $display("watchdog expired after %0d returns", returns);
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    src_rst_n = 1'b0;
    dst_rst_n = 1'b0;
    req_valid = 1'b0;
    repeat (4) @(posedge src_clk);
    repeat (4) @(posedge dst_clk);
    @(negedge src_clk);
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;

    while (returns < Transfers) begin
      @(negedge src_clk);
      req_valid = $urandom_range(2) != 0;
    end
    req_valid = 1'b0;
    repeat (20) @(posedge src_clk);
    $display("%0d transfers returned", returns);
    $display("TEST PASSED");
    $finish;
  end

endmodule
