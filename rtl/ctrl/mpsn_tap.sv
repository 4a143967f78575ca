// =============================================================================
// mpsn_tap.sv : TAP host port with its core crossing
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_tap
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     tck_i,
    input  logic                     trst_ni,
    input  logic                     tms_i,
    input  logic                     tdi_i,
    output logic                     tdo_o,
    output logic                     tdo_en_o,
    output logic                     req_valid_o,
    output host_req_t                req_o,
    input  logic      [NumRings-1:0] req_ready_i,
    input  logic                     cpl_valid_i,
    input  host_cpl_t                cpl_i,
    output logic                     cpl_ready_o,
    output logic                     host_reset_o
);

  // ===========================================================================
  // TAP controller
  // ===========================================================================

  logic        capture;
  logic        update;
  tap_req_t    update_req;
  tap_status_t status;

  mpsn_tap_ctrl u_ctrl (
      .tck_i       (tck_i),
      .trst_ni     (trst_ni),
      .tms_i       (tms_i),
      .tdi_i       (tdi_i),
      .tdo_o       (tdo_o),
      .tdo_en_o    (tdo_en_o),
      .capture_o   (capture),
      .status_i    (status),
      .update_o    (update),
      .update_req_o(update_req)
  );

  // ===========================================================================
  // TAP side reset and session
  // ===========================================================================

  logic tck_rst_n;
  logic session_core;
  logic session_tck;

  mpsn_rst_sync u_tck_rst_sync (
      .clk_i (tck_i),
      .rst_ni(trst_ni),
      .rst_no(tck_rst_n)
  );

  // The session changes only while the TAP side is in reset
  mpsn_cdc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_session_sync (
      .clk_i (tck_i),
      .rst_ni(tck_rst_n),
      .d_i   (session_core),
      .q_o   (session_tck)
  );

  // ===========================================================================
  // Completion entries
  // ===========================================================================

  logic       xfer_valid;
  logic       xfer_ready;
  tap_xfer_t  xfer;
  logic       xfer_done;
  logic       xfer_abort;
  logic       xfer_accepted;
  logic       core_in_reset;
  logic       fetch_done;
  logic       fetch_abort;
  tap_fetch_t fetch;

  mpsn_tap_store u_store (
      .clk_i          (tck_i),
      .rst_ni         (tck_rst_n),
      .capture_i      (capture),
      .update_i       (update),
      .update_req_i   (update_req),
      .status_o       (status),
      .session_i      (session_tck),
      .core_in_reset_i(core_in_reset),
      .xfer_valid_o   (xfer_valid),
      .xfer_ready_i   (xfer_ready),
      .xfer_o         (xfer),
      .xfer_done_i    (xfer_done),
      .xfer_accepted_i(xfer_accepted),
      .xfer_abort_i   (xfer_abort),
      .fetch_done_i   (fetch_done),
      .fetch_i        (fetch)
  );

  // ===========================================================================
  // Crossings
  // ===========================================================================

  logic       core_xfer_valid;
  tap_xfer_t  core_xfer;
  logic       core_xfer_answer;
  logic       core_xfer_accept;
  logic       tap_in_reset;
  logic       fetch_ready;
  logic       fetch_core_in_reset;
  logic       core_fetch_valid;
  logic       core_fetch_session;
  logic       core_fetch_answer;
  tap_fetch_t core_fetch;
  logic       fetch_tap_in_reset;

  // Requests, answered with accepted or refused
  mpsn_cdc_handshake #(
      .ReqWidth($bits(tap_xfer_t)),
      .RspWidth(1)
  ) u_xfer_cdc (
      .src_clk_i      (tck_i),
      .src_rst_ni     (tck_rst_n),
      .req_valid_i    (xfer_valid),
      .req_ready_o    (xfer_ready),
      .req_data_i     (xfer),
      .rsp_valid_o    (xfer_done),
      .rsp_reset_o    (xfer_abort),
      .rsp_data_o     (xfer_accepted),
      .dst_in_reset_o (core_in_reset),
      .dst_clk_i      (clk_i),
      .dst_rst_ni     (rst_ni),
      .dst_req_valid_o(core_xfer_valid),
      .dst_req_data_o (core_xfer),
      .dst_rsp_valid_i(core_xfer_answer),
      .dst_rsp_data_i (core_xfer_accept),
      .src_in_reset_o (tap_in_reset)
  );

  // Completion fetches, one always waiting in the core for the next result
  mpsn_cdc_handshake #(
      .ReqWidth(1),
      .RspWidth($bits(tap_fetch_t))
  ) u_fetch_cdc (
      .src_clk_i      (tck_i),
      .src_rst_ni     (tck_rst_n),
      .req_valid_i    (1'b1),
      .req_ready_o    (fetch_ready),
      .req_data_i     (session_tck),
      .rsp_valid_o    (fetch_done),
      .rsp_reset_o    (fetch_abort),
      .rsp_data_o     (fetch),
      .dst_in_reset_o (fetch_core_in_reset),
      .dst_clk_i      (clk_i),
      .dst_rst_ni     (rst_ni),
      .dst_req_valid_o(core_fetch_valid),
      .dst_req_data_o (core_fetch_session),
      .dst_rsp_valid_i(core_fetch_answer),
      .dst_rsp_data_i (core_fetch),
      .src_in_reset_o (fetch_tap_in_reset)
  );

  // ===========================================================================
  // Core side
  // ===========================================================================

  mpsn_tap_core u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tap_in_reset_i (tap_in_reset),
      .session_o      (session_core),
      .xfer_valid_i   (core_xfer_valid),
      .xfer_i         (core_xfer),
      .xfer_answer_o  (core_xfer_answer),
      .xfer_accept_o  (core_xfer_accept),
      .fetch_valid_i  (core_fetch_valid),
      .fetch_session_i(core_fetch_session),
      .fetch_answer_o (core_fetch_answer),
      .fetch_o        (core_fetch),
      .req_valid_o    (req_valid_o),
      .req_o          (req_o),
      .req_ready_i    (req_ready_i),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_i          (cpl_i),
      .cpl_ready_o    (cpl_ready_o),
      .host_reset_o   (host_reset_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The fetch crossing reports the same resets as the request crossing, and
  // a fetch lost to a core reset is simply sent again.
  logic unused_status;

  assign unused_status = ^{fetch_ready, fetch_abort, fetch_core_in_reset, fetch_tap_in_reset};

  `MPSN_ASSERT(a_refused_in_core_reset, update && core_in_reset |-> !xfer_valid, tck_i, tck_rst_n)
  `MPSN_ASSERT(a_session_stable_out_of_reset, !tap_in_reset && $stable(tap_in_reset) |=> $stable
                                        (session_core), clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_always_taken, cpl_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_req_is_tap, req_valid_o |-> req_o.host == HostTap, clk_i, rst_ni)

endmodule
