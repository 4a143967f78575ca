// =============================================================================
// mpsn_cdc_handshake_formal.sv : Transfer proof harness of the clock crossing
// =============================================================================

module mpsn_cdc_handshake_formal (
    input logic src_clk_i,
    input logic dst_clk_i,
    input logic src_rst_ni,
    input logic dst_rst_ni,
    input logic req_valid_i,
    input logic dst_rsp_valid_i
);

  localparam int unsigned SeqW = 4;

  // Each request carries its accept number and each answer its answer
  // number, so a lost, repeated or reordered transfer shows as a wrong number.
  logic [SeqW-1:0] accepted_q;
  logic [SeqW-1:0] answered_q;
  logic [SeqW-1:0] returned_q;
  logic            req_ready;
  logic            rsp_valid;
  logic            rsp_reset;
  logic [SeqW-1:0] rsp_data;
  logic            dst_in_reset;
  logic            dst_req_valid;
  logic [SeqW-1:0] dst_req_data;
  logic            src_in_reset;
  logic            answer;
  logic            started_q = 1'b0;

  mpsn_cdc_handshake #(
      .ReqWidth(SeqW),
      .RspWidth(SeqW)
  ) u_dut (
      .src_clk_i      (src_clk_i),
      .src_rst_ni     (src_rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_data_i     (accepted_q),
      .rsp_valid_o    (rsp_valid),
      .rsp_reset_o    (rsp_reset),
      .rsp_data_o     (rsp_data),
      .dst_in_reset_o (dst_in_reset),
      .dst_clk_i      (dst_clk_i),
      .dst_rst_ni     (dst_rst_ni),
      .dst_req_valid_o(dst_req_valid),
      .dst_req_data_o (dst_req_data),
      .dst_rsp_valid_i(dst_rsp_valid_i),
      .dst_rsp_data_i (answered_q),
      .src_in_reset_o (src_in_reset)
  );

  assign answer = dst_req_valid && dst_rsp_valid_i;

  // Source counts
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      accepted_q <= '0;
      returned_q <= '0;
    end else begin
      if (req_valid_i && req_ready) begin
        accepted_q <= accepted_q + 1'b1;
      end
      if (rsp_valid) begin
        returned_q <= returned_q + 1'b1;
      end
    end
  end

  // Destination count
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      answered_q <= '0;
    end else if (answer) begin
      answered_q <= answered_q + 1'b1;
    end
  end

  // Both domains start in reset and then stay out of it
  always_ff @(posedge src_clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!src_rst_ni && !dst_rst_ni);
    end else begin
      assume (src_rst_ni && dst_rst_ni);
    end
    assume (!dst_rsp_valid_i || dst_req_valid);
  end

  // Properties
  always_comb begin
    if (started_q) begin
      p_one_open : assert (SeqW'(accepted_q - returned_q) <= 1);
      p_shown_once : assert (SeqW'(accepted_q - answered_q) <= 1);
      p_answer_order : assert (!answer || dst_req_data == answered_q);
      p_shown_open : assert (!dst_req_valid || accepted_q != answered_q);
      p_return_order : assert (!rsp_valid || (rsp_data == returned_q && answered_q != returned_q));
      p_answered_first : assert (SeqW'(answered_q - returned_q) <= 1);
      p_ready_idle : assert (!req_ready || SeqW'(accepted_q - returned_q) == SeqW'(rsp_valid));
      p_no_abort : assert (!rsp_reset);
    end
  end

  // Progress seen at least once, so the assumptions leave room for traffic
  always_comb begin
    if (started_q) begin
      v_two_returned : cover (returned_q == SeqW'(2));
    end
  end

endmodule
