// =============================================================================
// mpsn_lsafe_clkmon.sv : Core and reference clock watches
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_lsafe_clkmon
  import mpsn_lsafe_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       ref_clk_i,
    input  logic       ref_rst_ni,
    input  limit_cnt_t ref_limit_i,
    input  limit_cnt_t clk_limit_i,
    input  logic       clk_limit_write_i,
    input  logic       clear_clock_i,
    output logic       ref_stale_o,
    output logic       clock_fault_o,
    output logic       clock_live_o,
    output logic       clock_ok_o
);

  localparam int unsigned DivW = $clog2(ToggleDiv);

  // Handshake word: clear flag over the CLK_LIMIT value
  typedef struct packed {
    logic       clear;
    limit_cnt_t limit;
  } xfer_t;

  localparam int unsigned XferW = $bits(xfer_t);

  // A limit of zero acts as one. The watches compare the count before its
  // increment with the limit less one, so the compare runs beside the adder.
  function automatic limit_cnt_t limit_less_one(limit_cnt_t limit);
    return (limit == '0) ? '0 : limit - 1'b1;
  endfunction

  // ===========================================================================
  // Core toggle
  // ===========================================================================

  logic [DivW-1:0] div_q;
  logic            core_toggle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_q         <= '0;
      core_toggle_q <= 1'b0;
    end else begin
      div_q <= div_q + 1'b1;
      if (div_q == DivW'(ToggleDiv - 1)) begin
        core_toggle_q <= !core_toggle_q;
      end
    end
  end

  // ===========================================================================
  // Limit and clear crossing, core side
  // ===========================================================================

  // A value and a clear each wait here while a transfer is in flight. The
  // value is read when the transfer starts, so only the latest is sent. When
  // both wait, the older goes first.
  logic  send_value_q;
  logic  send_clear_q;
  logic  clear_older_q;
  logic  send_clear;
  logic  xfer_valid;
  logic  xfer_ready;
  xfer_t xfer;
  logic  xfer_accept;

  assign send_clear  = send_clear_q && (!send_value_q || clear_older_q);
  assign xfer_valid  = send_value_q || send_clear_q;
  assign xfer.clear  = send_clear;
  assign xfer.limit  = clk_limit_i;
  assign xfer_accept = xfer_valid && xfer_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_value_q  <= 1'b0;
      send_clear_q  <= 1'b0;
      clear_older_q <= 1'b0;
    end else begin
      send_value_q <= clk_limit_write_i || (send_value_q && !(xfer_accept && !send_clear));
      send_clear_q <= clear_clock_i || (send_clear_q && !(xfer_accept && send_clear));
      if (clk_limit_write_i) begin
        clear_older_q <= 1'b1;
      end else if (clear_clock_i) begin
        clear_older_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Handshake crossing
  // ===========================================================================

  logic  ref_xfer_valid;
  xfer_t ref_xfer;
  logic  rsp_valid;
  logic  rsp_reset;
  logic  rsp_data;
  logic  ref_in_reset;
  logic  core_in_reset;

  mpsn_cdc_handshake #(
      .ReqWidth(XferW),
      .RspWidth(1)
  ) u_xfer (
      .src_clk_i      (clk_i),
      .src_rst_ni     (rst_ni),
      .req_valid_i    (xfer_valid),
      .req_ready_o    (xfer_ready),
      .req_data_i     (xfer),
      .rsp_valid_o    (rsp_valid),
      .rsp_reset_o    (rsp_reset),
      .rsp_data_o     (rsp_data),
      .dst_in_reset_o (ref_in_reset),
      .dst_clk_i      (ref_clk_i),
      .dst_rst_ni     (ref_rst_ni),
      .dst_req_valid_o(ref_xfer_valid),
      .dst_req_data_o (ref_xfer),
      .dst_rsp_valid_i(ref_xfer_valid),
      .dst_rsp_data_i (1'b0),
      .src_in_reset_o (core_in_reset)
  );

  // ===========================================================================
  // Reference watch of the core toggle
  // ===========================================================================

  logic       core_toggle_ref;
  logic       core_toggle_seen_q;
  logic       core_change;
  limit_cnt_t clk_limit_q;
  limit_cnt_t clk_bound_q;
  limit_cnt_t clk_count_q;
  logic       clk_expired_d;
  logic       clk_expired_q;
  logic       clock_latch_q;
  logic       clear_taken;

  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_core_toggle_sync (
      .clk_i (ref_clk_i),
      .rst_ni(ref_rst_ni),
      .d_i   (core_toggle_q),
      .q_o   (core_toggle_ref)
  );

  assign core_change   = core_toggle_ref != core_toggle_seen_q;
  assign clk_expired_d = !core_change && (clk_count_q >= clk_bound_q);

  // The latch is set in the cycle the watch expires, and a clear that
  // arrives while the watch is expired leaves it set
  assign clear_taken   = ref_xfer_valid && ref_xfer.clear && !clk_expired_q;

  always_ff @(posedge ref_clk_i or negedge ref_rst_ni) begin
    if (!ref_rst_ni) begin
      core_toggle_seen_q <= 1'b0;
      clk_limit_q        <= ClkLimitReset;
      clk_bound_q        <= limit_less_one(ClkLimitReset);
      clk_count_q        <= '0;
      clk_expired_q      <= 1'b0;
      clock_latch_q      <= 1'b0;
    end else begin
      core_toggle_seen_q <= core_toggle_ref;
      if (ref_xfer_valid && !ref_xfer.clear) begin
        clk_limit_q <= ref_xfer.limit;
      end
      clk_bound_q <= limit_less_one(clk_limit_q);
      if (core_change) begin
        clk_count_q <= '0;
      end else if (clk_count_q != '1) begin
        clk_count_q <= clk_count_q + 1'b1;
      end
      clk_expired_q <= clk_expired_d;
      clock_latch_q <= clk_expired_d || (clock_latch_q && !clear_taken);
    end
  end

  assign clock_ok_o = !clock_latch_q;

  // ===========================================================================
  // Reference toggle
  // ===========================================================================

  logic ref_toggle_q;

  always_ff @(posedge ref_clk_i or negedge ref_rst_ni) begin
    if (!ref_rst_ni) begin
      ref_toggle_q <= 1'b0;
    end else begin
      ref_toggle_q <= !ref_toggle_q;
    end
  end

  // ===========================================================================
  // Core watch of the reference toggle
  // ===========================================================================

  logic       ref_toggle_core;
  logic       ref_toggle_seen_q;
  logic       ref_change;
  limit_cnt_t ref_bound_q;
  limit_cnt_t ref_count_q;
  logic       ref_stale_q;

  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_ref_toggle_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ref_toggle_q),
      .q_o   (ref_toggle_core)
  );

  assign ref_change = ref_toggle_core != ref_toggle_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_toggle_seen_q <= 1'b0;
      ref_bound_q       <= limit_less_one(RefLimitReset);
      ref_count_q       <= '0;
      ref_stale_q       <= 1'b0;
    end else begin
      ref_toggle_seen_q <= ref_toggle_core;
      ref_bound_q       <= limit_less_one(ref_limit_i);
      if (ref_change) begin
        ref_count_q <= '0;
      end else if (ref_count_q != '1) begin
        ref_count_q <= ref_count_q + 1'b1;
      end
      ref_stale_q <= !ref_change && (ref_count_q >= ref_bound_q);
    end
  end

  assign ref_stale_o = ref_stale_q;

  // ===========================================================================
  // Latch and watch back into the core
  // ===========================================================================

  mpsn_cdc_sync #(
      .Width     (2),
      .ResetValue(2'b00)
  ) u_clock_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({clock_latch_q, clk_expired_q}),
      .q_o   ({clock_fault_o, clock_live_o})
  );

  // Aborted transfers need no retry, because both domains share the reset
  // and a reference reset returns the copy to its reset value
  logic unused_rsp;

  assign unused_rsp = ^{rsp_valid, rsp_reset, rsp_data, ref_in_reset, core_in_reset};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_INIT(c_toggle_div, ToggleDiv >= 2 && (1 << DivW) == ToggleDiv)

  `MPSN_ASSERT_KNOWN(a_write_known, {clk_limit_write_i, clear_clock_i}, clk_i, rst_ni)
  `MPSN_ASSERT(a_xfer_held, xfer_valid && !xfer_ready |=> xfer_valid, clk_i, rst_ni)
  `MPSN_ASSERT(a_write_alone, !(clk_limit_write_i && clear_clock_i), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_latch_known, clock_latch_q, ref_clk_i, ref_rst_ni)
  `MPSN_ASSERT(a_latch_expired, clk_expired_q |-> clock_latch_q, ref_clk_i, ref_rst_ni)
  `MPSN_ASSERT(a_latch_cause, $rose(clock_latch_q) |-> clk_expired_q, ref_clk_i, ref_rst_ni)

endmodule
