// =============================================================================
// mpsn_cover_ring.sv : Test-plan cover points of a ring controller
// =============================================================================

module mpsn_cover_ring
  import mpsn_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      cpl_valid,
    input logic      cpl_ready,
    input host_cpl_t cpl,
    input logic      request_in_quarantine
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Completion codes
  // ===========================================================================

  logic done;

  assign done = cpl_valid && cpl_ready;

  c_cpl_ok: cover property (done && cpl.code == CplOk);
  c_cpl_conflict: cover property (done && cpl.code == CplConflict);
  c_cpl_timeout: cover property (done && cpl.code == CplTimeout);
  c_cpl_not_sent: cover property (done && cpl.code == CplNotSent);
  c_cpl_busy: cover property (done && cpl.code == CplBusy);
  c_cpl_bridge_timeout: cover property (done && cpl.code == CplBridgeTmo);
  c_cpl_inst_reset: cover property (done && cpl.code == CplInstReset);
  c_cpl_no_record: cover property (done && cpl.code == CplNoRecord);
  c_cpl_bad_reg: cover property (done && cpl.code == CplBadReg);
  c_cpl_reserved: cover property (done && cpl.code == CplReserved);
  c_cpl_node_failed: cover property (done && cpl.code == CplNodeFailed);
  c_cpl_ring_down: cover property (done && cpl.code == CplRingDown);
  c_cpl_poll_timeout: cover property (done && cpl.code == CplPollTimeout);
  c_cpl_partial: cover property (done && cpl.code == CplPartial);
  c_cpl_unsupported: cover property (done && cpl.code == CplUnsupported);

  // M-1: a request waits while the quarantine after a core reset runs
  c_m1_request_in_reset_quarantine: cover property (request_in_quarantine);

endmodule

bind mpsn_ring_ctrl mpsn_cover_ring u_cover_ring (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cpl_valid            (cpl_valid_o),
    .cpl_ready            (cpl_ready_i),
    .cpl                  (cpl_o),
    .request_in_quarantine((req_valid_i != '0) && !u_recovery.settled_q)
);
