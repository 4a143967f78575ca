// =============================================================================
// mpsn_cover_rx.sv : Test-plan cover points of the controller receiver
// =============================================================================

module mpsn_cover_rx
  import mpsn_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        lock_moved,
    input logic        sync_lost,
    // Check stage
    input logic        good,
    input hdr_t        hdr,
    input logic        final_rsp,
    input tag_view_t   view,
    // Last byte of a packet
    input logic        last_byte,
    input logic        hec_good,
    input logic [15:0] crc_computed,
    input logic [15:0] crc_received
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ===========================================================================
  // Delineation
  // ===========================================================================

  c_rx_lock_move: cover property (lock_moved);
  c_rx_sync_loss: cover property (sync_lost);

  // ===========================================================================
  // Answers
  // ===========================================================================

  logic answer;
  logic same_request;

  assign answer       = good && (hdr.kind == KindResponse) && final_rsp && !view.bcast;
  assign same_request = (view.host == hdr.host) && (view.seq == hdr.seq) &&
                        (view.op == hdr.op) && (view.node == hdr.node);

  // A FINAL that reaches its tag after the phase ended in quarantine
  c_late_response: cover property (answer && view.state == TagQuarantine && same_request);

  // DR-14: every field but the register address matches the waiting tag
  c_dr14_addr_mismatch: cover property (
      answer && view.state == TagWaiting && same_request && (view.addr != hdr.addr));

  // A syndrome confined to one check byte. A payload error gives this
  // pattern about once in 128 cases, which is accepted for a cover point.
  logic [15:0] syndrome;

  assign syndrome = crc_computed ^ crc_received;

  c_crc_byte_corrupt: cover property (
      last_byte && hec_good && (syndrome != '0) &&
      ((syndrome[15:8] == '0) || (syndrome[7:0] == '0)));

endmodule

bind mpsn_rx mpsn_cover_rx u_cover_rx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lock_moved  (lock_moved),
    .sync_lost   (sync_lost),
    .good        (good),
    .hdr         (done_hdr_q),
    .final_rsp   (done_rsp.status.final_rsp),
    .view        (view),
    .last_byte   (take_byte && active_q && (byte_index == LastIndex)),
    .hec_good    (hec_good_q),
    .crc_computed(crc_q),
    .crc_received({crc_high_q, rx_data_i})
);
