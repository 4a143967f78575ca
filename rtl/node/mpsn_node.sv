// =============================================================================
// mpsn_node.sv : ring node top
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_node
  import mpsn_pkg::*;
  import mpsn_node_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  node_t                node_id_i,
    input  byte_t                ring_data_i,
    output byte_t                ring_data_o,
    input  logic                 inst_clk_i,
    input  logic                 inst_rst_ni,
    output logic                 inst_req_o,
    output logic                 inst_write_o,
    output logic  [InstRegW-1:0] inst_addr_o,
    output word_t                inst_wdata_o,
    input  logic                 inst_ack_i,
    input  word_t                inst_rdata_i,
    input  logic                 inst_side_effect_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n;

  mpsn_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ===========================================================================
  // Delineator
  // ===========================================================================

  logic         [3:0] alpha;
  logic         [3:0] delta;
  delin_state_e       delin_state;
  phase_t             byte_index;
  logic               hdr_valid;
  logic               hdr_good;
  logic               last_good;
  logic               lock_moved;
  logic               unused_sync_lost;

  mpsn_delin u_delin (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .data_i      (ring_data_i),
      .alpha_i     (alpha),
      .delta_i     (delta),
      .state_o     (delin_state),
      .byte_index_o(byte_index),
      .hdr_valid_o (hdr_valid),
      .hdr_good_o  (hdr_good),
      .last_good_o (last_good),
      .lock_moved_o(lock_moved),
      .sync_lost_o (unused_sync_lost)
  );

  // ===========================================================================
  // Ring datapath
  // ===========================================================================

  reg_addr_t                     local_addr;
  word_t                         local_data;
  logic                          local_exists;
  logic                          local_writable;
  logic                          local_wr_valid;
  reg_addr_t                     local_wr_addr;
  word_t                         local_wr_data;
  logic          [NumGroups-1:0] group_mask;
  logic          [         15:0] insert_limit;
  logic          [         15:0] bridge_timeout;
  logic                          hec_error;
  logic                          crc_error;
  logic          [          1:0] insert_drops;
  host_record_t  [ NumHosts-1:0] records;
  bcast_record_t [ NumHosts-1:0] bcast_records;
  logic          [ NumHosts-1:0] busy;
  logic                          req_valid;
  bridge_req_t                   req;
  logic                          req_ready;
  logic                          rsp_valid;
  bridge_rsp_t                   rsp;
  logic                          stalled;
  logic                          inst_reset;

  mpsn_node_ring u_ring (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .node_id_i       (node_id_i),
      .ring_data_i     (ring_data_i),
      .ring_data_o     (ring_data_o),
      .delin_state_i   (delin_state),
      .byte_index_i    (byte_index),
      .hdr_valid_i     (hdr_valid),
      .hdr_good_i      (hdr_good),
      .last_good_i     (last_good),
      .lock_moved_i    (lock_moved),
      .local_addr_o    (local_addr),
      .local_data_i    (local_data),
      .local_exists_i  (local_exists),
      .local_writable_i(local_writable),
      .local_wr_valid_o(local_wr_valid),
      .local_wr_addr_o (local_wr_addr),
      .local_wr_data_o (local_wr_data),
      .group_mask_i    (group_mask),
      .insert_limit_i  (insert_limit),
      .hec_error_o     (hec_error),
      .crc_error_o     (crc_error),
      .insert_drops_o  (insert_drops),
      .records_o       (records),
      .bcast_records_o (bcast_records),
      .busy_o          (busy),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_ready_i     (req_ready),
      .rsp_valid_i     (rsp_valid),
      .rsp_i           (rsp),
      .stalled_i       (stalled),
      .inst_reset_i    (inst_reset)
  );

  // ===========================================================================
  // Node-local registers
  // ===========================================================================

  mpsn_node_regs u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .node_id_i       (node_id_i),
      .rd_addr_i       (local_addr),
      .rd_data_o       (local_data),
      .rd_exists_o     (local_exists),
      .rd_writable_o   (local_writable),
      .wr_valid_i      (local_wr_valid),
      .wr_addr_i       (local_wr_addr),
      .wr_data_i       (local_wr_data),
      .delin_state_i   (delin_state),
      .stalled_i       (stalled),
      .inst_reset_i    (inst_reset),
      .busy_i          (busy),
      .records_i       (records),
      .bcast_records_i (bcast_records),
      .hec_error_i     (hec_error),
      .crc_error_i     (crc_error),
      .insert_drops_i  (insert_drops),
      .group_mask_o    (group_mask),
      .alpha_o         (alpha),
      .delta_o         (delta),
      .bridge_timeout_o(bridge_timeout),
      .insert_limit_o  (insert_limit)
  );

  // ===========================================================================
  // Instrument bridge
  // ===========================================================================

  mpsn_node_bridge u_bridge (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .inst_clk_i        (inst_clk_i),
      .inst_rst_ni       (inst_rst_ni),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_ready_o       (req_ready),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .timeout_i         (bridge_timeout),
      .stalled_o         (stalled),
      .inst_reset_o      (inst_reset),
      .inst_req_o        (inst_req_o),
      .inst_write_o      (inst_write_o),
      .inst_addr_o       (inst_addr_o),
      .inst_wdata_o      (inst_wdata_o),
      .inst_ack_i        (inst_ack_i),
      .inst_rdata_i      (inst_rdata_i),
      .inst_side_effect_i(inst_side_effect_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT_KNOWN(a_ring_out_known_in_sync, (delin_state == DelinSync) ? ring_data_o : 8'h00, clk_i,
                     rst_n)
  `MPSN_ASSERT(a_bridge_handshake_held, req_valid && !req_ready && !inst_reset |=> req_valid, clk_i,
               rst_n)
  `MPSN_ASSERT(a_rsp_after_req, rsp_valid |-> !req_valid, clk_i, rst_n)

endmodule
