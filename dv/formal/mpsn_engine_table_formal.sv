// =============================================================================
// mpsn_engine_table_formal.sv : Tag state proof harness of the tag table
// =============================================================================

module mpsn_engine_table_formal
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input tag_t                                    track_i,
    input logic      [CasCountW-1:0]               rmw_limit_i,
    input logic      [   CountW-1:0]               node_count_i,
    input logic      [    MissW-1:0]               fail_limit_i,
    input logic                                    admit_valid_i,
    input admit_e                                  admit_kind_i,
    input host_req_t                               admit_req_i,
    input cpl_code_e                               admit_code_i,
    input poll_t                                   admit_poll_i,
    input logic                                    hold_done_valid_i,
    input tag_t                                    hold_done_tag_i,
    input logic                                    deadline_valid_i,
    input tag_t                                    deadline_tag_i,
    input logic                                    deadline_last_i,
    input logic                                    release_valid_i,
    input tag_t                                    release_tag_i,
    input logic      [ NumNodes-1:0]               failed_i,
    input logic      [ NumNodes-1:0]               failed_clear_i,
    input logic                                    ring_up_i,
    input logic                                    ring_down_i,
    input logic                                    evt_valid_i,
    input rx_evt_t                                 evt_i,
    input logic                                    take_valid_i,
    input tag_t                                    take_tag_i,
    input logic                                    cpl_ready_i,
    input logic                                    ext_cpl_valid_i,
    input host_cpl_t                               ext_cpl_i,
    input node_t                                   ext_cpl_node_i,
    input logic                                    poll_accept_i,
    input logic      [ NumPolls-1:0]               abandon_i
);

  logic                                   admit_ready;
  tag_t                                   admit_tag;
  logic      [NumHosts-1:0][NumNodes-1:0] busy;
  logic      [ NumTags-1:0]               in_use;
  logic      [NumHosts-1:0]               host_active;
  logic      [NumHosts-1:0]               bcast_fence;
  logic                                   bcast_busy;
  logic      [NumNodes-1:0]               bcast_map;
  logic                                   alloc_valid;
  tag_t                                   alloc_tag;
  logic                                   end_valid;
  tag_t                                   end_tag;
  logic                                   end_quarantine;
  logic                                   result_valid;
  node_t                                  result_node;
  logic                                   result_timeout;
  tag_view_t [ NumTags-1:0]               tag_view;
  slot_t     [ NumTags-1:0]               slot;
  logic                                   start_valid;
  tag_t                                   start_tag;
  logic                                   cpl_valid;
  host_cpl_t                              cpl;
  logic                                   ext_cpl_taken;
  logic      [NumPolls-1:0]               poll_ret_valid;
  cpl_code_e [NumPolls-1:0]               poll_ret_code;
  word_t     [NumPolls-1:0]               poll_ret_value;
  logic                                   stale;
  logic                                   duplicate;
  logic                                   phase_timeout;

  mpsn_engine_table u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rmw_limit_i      (rmw_limit_i),
      .node_count_i     (node_count_i),
      .fail_limit_i     (fail_limit_i),
      .admit_valid_i    (admit_valid_i),
      .admit_kind_i     (admit_kind_i),
      .admit_req_i      (admit_req_i),
      .admit_code_i     (admit_code_i),
      .admit_poll_i     (admit_poll_i),
      .admit_ready_o    (admit_ready),
      .admit_tag_o      (admit_tag),
      .busy_o           (busy),
      .in_use_o         (in_use),
      .host_active_o    (host_active),
      .bcast_fence_o    (bcast_fence),
      .bcast_busy_o     (bcast_busy),
      .bcast_map_o      (bcast_map),
      .hold_done_valid_i(hold_done_valid_i),
      .hold_done_tag_i  (hold_done_tag_i),
      .alloc_valid_o    (alloc_valid),
      .alloc_tag_o      (alloc_tag),
      .end_valid_o      (end_valid),
      .end_tag_o        (end_tag),
      .end_quarantine_o (end_quarantine),
      .deadline_valid_i (deadline_valid_i),
      .deadline_tag_i   (deadline_tag_i),
      .deadline_last_i  (deadline_last_i),
      .release_valid_i  (release_valid_i),
      .release_tag_i    (release_tag_i),
      .result_valid_o   (result_valid),
      .result_node_o    (result_node),
      .result_timeout_o (result_timeout),
      .failed_i         (failed_i),
      .failed_clear_i   (failed_clear_i),
      .ring_up_i        (ring_up_i),
      .ring_down_i      (ring_down_i),
      .evt_valid_i      (evt_valid_i),
      .evt_i            (evt_i),
      .tag_view_o       (tag_view),
      .take_valid_i     (take_valid_i),
      .take_tag_i       (take_tag_i),
      .slot_o           (slot),
      .start_valid_o    (start_valid),
      .start_tag_o      (start_tag),
      .cpl_valid_o      (cpl_valid),
      .cpl_o            (cpl),
      .cpl_ready_i      (cpl_ready_i),
      .ext_cpl_valid_i  (ext_cpl_valid_i),
      .ext_cpl_i        (ext_cpl_i),
      .ext_cpl_node_i   (ext_cpl_node_i),
      .poll_accept_i    (poll_accept_i),
      .ext_cpl_taken_o  (ext_cpl_taken),
      .abandon_i        (abandon_i),
      .poll_ret_valid_o (poll_ret_valid),
      .poll_ret_code_o  (poll_ret_code),
      .poll_ret_value_o (poll_ret_value),
      .stale_o          (stale),
      .duplicate_o      (duplicate),
      .phase_timeout_o  (phase_timeout)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The tracked tag is any one tag, held from reset on. A reserve is granted
  // only to the tag that holds it, as the engine does.
  logic started_q = 1'b0;
  tag_t track_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      track_q <= track_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (hold_done_valid_i) begin
      assume (slot[hold_done_tag_i].state == SlotHold);
    end
  end

  // ===========================================================================
  // Last cycle of the tracked tag
  // ===========================================================================

  slot_t     was_q;
  logic      was_live_q;
  logic      was_released_q;
  logic      was_started_q;
  slot_t     now;

  assign now = slot[track_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_q          <= '0;
      was_live_q     <= 1'b0;
      was_released_q <= 1'b0;
      was_started_q  <= 1'b0;
    end else begin
      was_q          <= now;
      was_live_q     <= 1'b1;
      was_released_q <= release_valid_i && release_tag_i == track_q;
      was_started_q  <= start_valid && start_tag == track_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (started_q && rst_ni && was_live_q) begin
      // A quarantined tag leaves quarantine only on its own release
      p_quarantine_held : assert (was_q.state != SlotQuar || was_released_q ||
                                  now.state == SlotQuar);
      // and no late answer changes the outcome that it holds
      p_quarantine_unmatched : assert (was_q.state != SlotQuar || was_released_q ||
                                       (now.code == was_q.code && now.value == was_q.value &&
                                        now.has_data == was_q.has_data));
      // A tag waits only after a phase start announced for it
      p_wait_started : assert (now.state != SlotWait || was_q.state == SlotWait ||
                               was_started_q);
    end
  end

  // A free tag is never shown as waiting or in use
  always_comb begin
    if (started_q && rst_ni) begin
      p_free_not_waiting : assert (now.state != SlotFree ||
                                   tag_view[track_q].state == TagFree);
      p_admit_free : assert (!admit_ready || slot[admit_tag].state == SlotFree);
    end
  end

  // A quarantined tag that sees a matching late answer, and one released
  always_comb begin
    if (started_q && rst_ni && was_live_q) begin
      v_late_answer : cover (was_q.state == SlotQuar && now.state == SlotQuar &&
                             evt_valid_i && evt_i.kind == RxFinal && evt_i.hdr.tag == track_q &&
                             evt_i.hdr.seq == now.seq && evt_i.hdr.node == now.node);
      v_released : cover (was_q.state == SlotQuar && now.state != SlotQuar);
    end
  end

endmodule
