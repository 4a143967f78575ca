// =============================================================================
// mpsn_cdc_handshake.sv : Toggle request and response clock crossing
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_cdc_handshake #(
    parameter int unsigned ReqWidth = 32,
    parameter int unsigned RspWidth = 32
) (
    // Source side
    input  logic                src_clk_i,
    input  logic                src_rst_ni,
    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  logic [ReqWidth-1:0] req_data_i,
    output logic                rsp_valid_o,
    output logic                rsp_reset_o,
    output logic [RspWidth-1:0] rsp_data_o,
    output logic                dst_in_reset_o,

    // Destination side
    input  logic                dst_clk_i,
    input  logic                dst_rst_ni,
    output logic                dst_req_valid_o,
    output logic [ReqWidth-1:0] dst_req_data_o,
    input  logic                dst_rsp_valid_i,
    input  logic [RspWidth-1:0] dst_rsp_data_i,
    output logic                src_in_reset_o
);

  // ===========================================================================
  // Link
  // ===========================================================================

  // The toggles and their synchronizers are cleared only while both domains
  // are in reset. A reset of one domain alone never moves a toggle, so the
  // other side cannot see a stale toggle as a new transfer. A request caught
  // by a destination reset is answered in band with the abort flag instead.
  logic link_rst_n;

  assign link_rst_n = src_rst_ni | dst_rst_ni;

  // Registers that one half writes and the other reads
  logic                req_toggle_q;
  logic [ReqWidth-1:0] req_data_q;
  logic                ack_toggle_q;
  logic                rsp_abort_q;
  logic [RspWidth-1:0] rsp_data_q;
  logic                dst_alive;

  // ===========================================================================
  // Source half
  // ===========================================================================

  logic                src_up_q;
  logic                busy_q;
  logic                ack_src;
  logic                dst_rst_src_n;
  logic                dst_rst_seen_n;
  logic                dst_alive_src;
  logic                in_flight;
  logic                accept;
  logic                done;

  // Destination reset and alive flag
  mpsn_rst_sync u_dst_rst_src (
      .clk_i (src_clk_i),
      .rst_ni(dst_rst_ni),
      .rst_no(dst_rst_src_n)
  );

  mpsn_cdc_sync #(
      .Width     (2),
      .ResetValue(2'b00)
  ) u_dst_state_src (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   ({dst_rst_src_n, dst_alive}),
      .q_o   ({dst_rst_seen_n, dst_alive_src})
  );

  assign dst_in_reset_o = !(dst_rst_seen_n && dst_alive_src);

  // Acknowledge toggle
  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(link_rst_n),
      .d_i   (ack_toggle_q),
      .q_o   (ack_src)
  );

  // Request side control
  assign in_flight   = req_toggle_q != ack_src;
  assign req_ready_o = src_up_q && !in_flight && !dst_in_reset_o;
  assign accept      = req_valid_i && req_ready_o;
  assign done        = busy_q && !in_flight;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_up_q <= 1'b0;
      busy_q   <= 1'b0;
    end else begin
      src_up_q <= 1'b1;
      busy_q   <= accept || (busy_q && in_flight);
    end
  end

  always_ff @(posedge src_clk_i or negedge link_rst_n) begin
    if (!link_rst_n) begin
      req_toggle_q <= 1'b0;
    end else if (accept) begin
      req_toggle_q <= !req_toggle_q;
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (accept) begin
      req_data_q <= req_data_i;
    end
  end

  // Response words are read straight from the destination registers, which
  // were written a full synchronizer delay before the toggle is seen here.
  assign rsp_valid_o = done && !rsp_abort_q;
  assign rsp_reset_o = done && rsp_abort_q;
  assign rsp_data_o  = rsp_data_q;

  // ===========================================================================
  // Destination half
  // ===========================================================================

  logic dst_up_q;
  logic dst_up_sync;
  logic req_dst;
  logic src_rst_dst_n;
  logic src_rst_seen_n;
  logic shown_q;
  logic pending;
  logic answer;
  logic drop;

  // Source reset
  mpsn_rst_sync u_src_rst_dst (
      .clk_i (dst_clk_i),
      .rst_ni(src_rst_ni),
      .rst_no(src_rst_dst_n)
  );

  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_src_state_dst (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_rst_dst_n),
      .q_o   (src_rst_seen_n)
  );

  assign src_in_reset_o = !src_rst_seen_n;

  // Own reset, resynchronized so that it can steer the toggle. The source
  // sees the destination alive only after this abort window has closed.
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_up_q <= 1'b0;
    end else begin
      dst_up_q <= 1'b1;
    end
  end

  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_dst_up_sync (
      .clk_i (dst_clk_i),
      .rst_ni(link_rst_n),
      .d_i   (dst_up_q),
      .q_o   (dst_up_sync)
  );

  assign dst_alive = dst_up_sync;

  // Request toggle
  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(link_rst_n),
      .d_i   (req_toggle_q),
      .q_o   (req_dst)
  );

  // A request not yet shown waits while the source is in reset. Once shown it
  // is held until answered, and its answer is dropped at the source. The own
  // reset hides it at once, because the abort comes a synchronizer later.
  assign pending         = req_dst != ack_toggle_q;
  assign dst_req_valid_o = pending && dst_up_q && dst_up_sync && (shown_q || !src_in_reset_o);
  assign dst_req_data_o  = req_data_q;
  assign answer          = dst_req_valid_o && dst_rsp_valid_i;
  assign drop            = pending && !dst_up_sync;

  always_ff @(posedge dst_clk_i or negedge link_rst_n) begin
    if (!link_rst_n) begin
      ack_toggle_q <= 1'b0;
      rsp_abort_q  <= 1'b0;
      shown_q      <= 1'b0;
    end else begin
      if (answer || drop) begin
        ack_toggle_q <= !ack_toggle_q;
        rsp_abort_q  <= drop;
        shown_q      <= 1'b0;
      end else if (dst_req_valid_o) begin
        shown_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (answer) begin
      rsp_data_q <= dst_rsp_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_req_width, ReqWidth >= 1)
  `MPSN_ASSERT_INIT(c_rsp_width, RspWidth >= 1)

  `MPSN_ASSERT_KNOWN(a_req_valid_known, req_valid_i, src_clk_i, src_rst_ni)
  `MPSN_ASSERT_KNOWN(a_req_ready_known, req_ready_o, src_clk_i, src_rst_ni)
  `MPSN_ASSERT_KNOWN(a_rsp_known, {rsp_valid_o, rsp_reset_o}, src_clk_i, src_rst_ni)
  `MPSN_ASSERT(a_rsp_pulse, (rsp_valid_o || rsp_reset_o) |=> !(rsp_valid_o || rsp_reset_o),
               src_clk_i, src_rst_ni)
  `MPSN_ASSERT(a_req_held, in_flight && $past(in_flight) |-> $stable(req_data_q), src_clk_i,
               src_rst_ni)

  `MPSN_ASSERT_KNOWN(a_dst_valid_known, dst_req_valid_o, dst_clk_i, dst_rst_ni)
  `MPSN_ASSERT_KNOWN(a_dst_rsp_known, dst_rsp_valid_i, dst_clk_i, dst_rst_ni)
  `MPSN_ASSERT(a_dst_rsp_legal, dst_rsp_valid_i |-> dst_req_valid_o, dst_clk_i, dst_rst_ni)
  `MPSN_ASSERT(a_dst_shown_live, $rose(dst_req_valid_o) |-> !src_in_reset_o, dst_clk_i, dst_rst_ni)
  `MPSN_ASSERT(a_dst_hold, dst_req_valid_o && !dst_rsp_valid_i |=> dst_req_valid_o || !dst_up_sync,
               dst_clk_i, dst_rst_ni)
  `MPSN_ASSERT(a_dst_data_held, dst_req_valid_o && !dst_rsp_valid_i |=> $stable(dst_req_data_o),
               dst_clk_i, dst_rst_ni)

endmodule
