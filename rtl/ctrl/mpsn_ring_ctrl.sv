// =============================================================================
// mpsn_ring_ctrl.sv : controller of one ring
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_ring_ctrl
  import mpsn_pkg::*;
  import mpsn_fault_pkg::*;
#(
    parameter bit BcastEnable = 1'b1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ring_cfg_t                   cfg_i,
    input  logic                        tick_i,
    input  logic                        resync_i,
    input  logic         [NumNodes-1:0] failed_clear_i,
    input  logic         [NumHosts-1:0] host_reset_i,
    input  logic         [NumHosts-1:0] req_valid_i,
    input  host_req_t    [NumHosts-1:0] req_i,
    output logic         [NumHosts-1:0] req_ready_o,
    output logic                        cpl_valid_o,
    output host_cpl_t                   cpl_o,
    input  logic                        cpl_ready_i,
    output ring_status_t                status_o,
    output ring_events_t                events_o,
    output ring_fault_t                 fault_o,
    output byte_t                       tx_data_o,
    input  byte_t                       rx_data_i
);

  // ===========================================================================
  // Engine
  // ===========================================================================

  logic                         pkt_valid;
  pkt_t                         pkt;
  logic                         pkt_ready;
  tag_view_t     [ NumTags-1:0] tag_view;
  logic                         evt_valid;
  rx_evt_t                      evt;
  logic                         alloc_valid;
  tag_t                         alloc_tag;
  logic                         end_valid;
  tag_t                         end_tag;
  logic                         end_quarantine;
  logic                         deadline_valid;
  tag_t                         deadline_tag;
  logic                         deadline_last;
  logic                         release_valid;
  tag_t                         release_tag;
  logic                         result_valid;
  node_t                        result_node;
  logic                         result_timeout;
  logic          [NumNodes-1:0] failed;
  logic                         ring_up;
  logic                         ring_down;
  logic          [         4:0] tags_in_use;
  logic          [NumNodes-1:0] reserved;
  logic          [NumNodes-1:0] bcast_map;
  logic                         engine_stale;
  logic                         duplicate;
  logic                         retransmit;
  logic                         phase_timeout;
  engine_fault_t                engine_fault;

  mpsn_engine #(
      .BcastEnable(BcastEnable)
  ) u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .tick_i          (tick_i),
      .failed_clear_i  (failed_clear_i),
      .host_reset_i    (host_reset_i),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .req_ready_o     (req_ready_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_o           (cpl_o),
      .cpl_ready_i     (cpl_ready_i),
      .pkt_valid_o     (pkt_valid),
      .pkt_o           (pkt),
      .pkt_ready_i     (pkt_ready),
      .tag_view_o      (tag_view),
      .evt_valid_i     (evt_valid),
      .evt_i           (evt),
      .alloc_valid_o   (alloc_valid),
      .alloc_tag_o     (alloc_tag),
      .end_valid_o     (end_valid),
      .end_tag_o       (end_tag),
      .end_quarantine_o(end_quarantine),
      .deadline_valid_i(deadline_valid),
      .deadline_tag_i  (deadline_tag),
      .deadline_last_i (deadline_last),
      .release_valid_i (release_valid),
      .release_tag_i   (release_tag),
      .result_valid_o  (result_valid),
      .result_node_o   (result_node),
      .result_timeout_o(result_timeout),
      .failed_i        (failed),
      .ring_up_i       (ring_up),
      .ring_down_i     (ring_down),
      .tags_in_use_o   (tags_in_use),
      .reserved_o      (reserved),
      .bcast_map_o     (bcast_map),
      .stale_o         (engine_stale),
      .duplicate_o     (duplicate),
      .retransmit_o    (retransmit),
      .phase_timeout_o (phase_timeout),
      .fault_o         (engine_fault)
  );

  // ===========================================================================
  // Transmitter
  // ===========================================================================

  logic flush;
  logic flush_busy;

  mpsn_tx u_tx (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .idle_min_i  (cfg_i.idle_min),
      .flush_len_i (cfg_i.flush_len),
      .pkt_valid_i (pkt_valid),
      .pkt_i       (pkt),
      .pkt_ready_o (pkt_ready),
      .flush_i     (flush),
      .flush_busy_o(flush_busy),
      .tx_data_o   (tx_data_o)
  );

  // ===========================================================================
  // Receiver
  // ===========================================================================

  delin_state_e rx_state;
  logic         hec_bad;
  logic         crc_bad;
  logic         rx_stale;
  logic         unserved;
  logic         sync_lost;

  mpsn_rx u_rx (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rx_data_i  (rx_data_i),
      .alpha_i    (cfg_i.alpha),
      .delta_i    (cfg_i.delta),
      .tag_view_i (tag_view),
      .evt_valid_o(evt_valid),
      .evt_o      (evt),
      .state_o    (rx_state),
      .hec_bad_o  (hec_bad),
      .crc_bad_o  (crc_bad),
      .stale_o    (rx_stale),
      .unserved_o (unserved),
      .sync_lost_o(sync_lost)
  );

  // ===========================================================================
  // Recovery manager
  // ===========================================================================

  logic resyncing;

  mpsn_recovery u_recovery (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .attempt_time_i   (cfg_i.attempt_time),
      .retry_limit_i    (cfg_i.retry_limit),
      .quarantine_time_i(cfg_i.quarantine_time),
      .fail_limit_i     (cfg_i.fail_limit),
      .down_time_i      (cfg_i.down_time),
      .resync_i         (resync_i),
      .failed_clear_i   (failed_clear_i),
      .rx_state_i       (rx_state),
      .flush_o          (flush),
      .flush_busy_i     (flush_busy),
      .alloc_valid_i    (alloc_valid),
      .alloc_tag_i      (alloc_tag),
      .end_valid_i      (end_valid),
      .end_tag_i        (end_tag),
      .end_quarantine_i (end_quarantine),
      .deadline_valid_o (deadline_valid),
      .deadline_tag_o   (deadline_tag),
      .deadline_last_o  (deadline_last),
      .release_valid_o  (release_valid),
      .release_tag_o    (release_tag),
      .result_valid_i   (result_valid),
      .result_node_i    (result_node),
      .result_timeout_i (result_timeout),
      .failed_o         (failed),
      .ring_up_o        (ring_up),
      .ring_down_o      (ring_down),
      .resync_o         (resyncing)
  );

  // ===========================================================================
  // Status and counter events
  // ===========================================================================

  always_comb begin
    status_o.delin = rx_state;
    status_o.down = ring_down;
    status_o.resync = resyncing;
    status_o.tags_in_use = tags_in_use;
    status_o.failed = failed;
    status_o.reserved = reserved;
    status_o.bcast_map = bcast_map;

    events_o.hec_bad = hec_bad;
    events_o.crc_bad = crc_bad;
    events_o.stale = rx_stale || engine_stale;
    events_o.duplicate = duplicate;
    events_o.unserved = unserved;
    events_o.retransmit = retransmit;
    events_o.phase_timeout = phase_timeout;
    events_o.sync_lost = sync_lost;
  end

  // ===========================================================================
  // Fault records
  // ===========================================================================

  // Every source keeps its own place, so records of one cycle all reach the
  // staging queue of the error log
  logic        [NumNodes-1:0] failed_seen_q;
  logic                       down_seen_q;
  logic        [NumNodes-1:0] failed_new;
  node_t                      failed_node;
  ring_fault_t                fault_d;
  ring_fault_t                fault_q;

  assign failed_new = failed & ~failed_seen_q;

  always_comb begin
    failed_node = '0;
    for (int n = NumNodes - 1; n >= 0; n--) begin
      if (failed_new[n]) begin
        failed_node = node_t'(n);
      end
    end
  end

  always_comb begin
    fault_d.valid[SourceDeadline] = engine_fault.deadline_valid;
    fault_d.rec[SourceDeadline]   = engine_fault.deadline;
    fault_d.valid[SourceAnswer]   = engine_fault.answer_valid;
    fault_d.rec[SourceAnswer]     = engine_fault.answer;
    fault_d.valid[SourceFailed]   = |failed_new;
    fault_d.rec[SourceFailed]     = '{cause: FaultNodeFailed, node: failed_node, tag: '0};
    fault_d.valid[SourceDown]     = ring_down && !down_seen_q;
    fault_d.rec[SourceDown]       = '{cause: FaultRingDown, node: '0, tag: '0};
    fault_d.valid[SourceSync]     = sync_lost;
    fault_d.rec[SourceSync]       = '{cause: FaultSyncLost, node: '0, tag: '0};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_seen_q <= '0;
      down_seen_q   <= 1'b0;
      fault_q       <= '0;
    end else begin
      failed_seen_q <= failed;
      down_seen_q   <= ring_down;
      fault_q       <= fault_d;
    end
  end

  assign fault_o = fault_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_one_node_fails_at_once, $onehot0(failed_new), clk_i, rst_ni)
  `MPSN_ASSERT(a_stale_one_per_packet, !(rx_stale && engine_stale), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_tx_known, tx_data_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_cpl_valid_known, cpl_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_held, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o), clk_i,
               rst_ni)

endmodule
