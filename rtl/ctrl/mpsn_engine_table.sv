// =============================================================================
// mpsn_engine_table.sv : tag table and phase outcomes
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_table
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
  import mpsn_fault_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [CasCountW-1:0] rmw_limit_i,
    input logic [   CountW-1:0] node_count_i,
    input logic [    MissW-1:0] fail_limit_i,

    // Admission
    input  logic                                   admit_valid_i,
    input  admit_e                                 admit_kind_i,
    // verilator lint_off UNUSEDSIGNAL
    input  host_req_t                              admit_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cpl_code_e                              admit_code_i,
    input  poll_t                                  admit_poll_i,
    output logic                                   admit_ready_o,
    output tag_t                                   admit_tag_o,
    output logic      [NumHosts-1:0][NumNodes-1:0] busy_o,
    output logic      [ NumTags-1:0]               in_use_o,
    output logic      [NumHosts-1:0]               host_active_o,
    output logic      [NumHosts-1:0]               bcast_fence_o,
    output logic                                   bcast_busy_o,
    output logic      [NumNodes-1:0]               bcast_map_o,
    input  logic                                   hold_done_valid_i,
    input  tag_t                                   hold_done_tag_i,

    // Recovery manager
    output logic                 alloc_valid_o,
    output tag_t                 alloc_tag_o,
    output logic                 end_valid_o,
    output tag_t                 end_tag_o,
    output logic                 end_quarantine_o,
    input  logic                 deadline_valid_i,
    input  tag_t                 deadline_tag_i,
    input  logic                 deadline_last_i,
    input  logic                 release_valid_i,
    input  tag_t                 release_tag_i,
    output logic                 result_valid_o,
    output node_t                result_node_o,
    output logic                 result_timeout_o,
    input  logic  [NumNodes-1:0] failed_i,
    input  logic  [NumNodes-1:0] failed_clear_i,
    input  logic                 ring_up_i,
    input  logic                 ring_down_i,

    // Receiver
    input  logic                    evt_valid_i,
    input  rx_evt_t                 evt_i,
    output tag_view_t [NumTags-1:0] tag_view_o,

    // Transmitter
    input  logic                take_valid_i,
    input  tag_t                take_tag_i,
    output slot_t [NumTags-1:0] slot_o,
    output logic                start_valid_o,
    output tag_t                start_tag_o,

    // Completion
    output logic      cpl_valid_o,
    output host_cpl_t cpl_o,
    input  logic      cpl_ready_i,
    input  logic      ext_cpl_valid_i,
    input  host_cpl_t ext_cpl_i,
    input  node_t     ext_cpl_node_i,
    input  logic      poll_accept_i,
    output logic      ext_cpl_taken_o,

    // Poll reads
    input  logic      [NumPolls-1:0] abandon_i,
    output logic      [NumPolls-1:0] poll_ret_valid_o,
    output cpl_code_e [NumPolls-1:0] poll_ret_code_o,
    output word_t     [NumPolls-1:0] poll_ret_value_o,

    // Counter events
    output logic stale_o,
    output logic duplicate_o,
    output logic phase_timeout_o,

    // Fault records
    output engine_fault_t fault_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  slot_t [NumTags-1:0] slot_q;
  slot_t [NumTags-1:0] slot_d;
  logic [NumTags-1:0] cpl_pend_q, cpl_pend_d;
  logic [NumTags-1:0] end_pend_q, end_pend_d;
  logic [NumTags-1:0] end_quar_q, end_quar_d;
  logic [NumTags-1:0] res_pend_q, res_pend_d;
  logic [NumTags-1:0] res_tmo_q, res_tmo_d;

  logic  [NumHosts-1:0][NumNodes-1:0] busy;
  logic  [NumNodes-1:0]               map;
  logic  [NumHosts-1:0]               sync_any;
  node_t [NumHosts-1:0]               sync_node;
  logic                               sync_stale;
  logic                               admit_synced;

  assign busy_o = busy;
  assign slot_o = slot_q;

  function automatic logic [TagW:0] first_of(logic [NumTags-1:0] bits);
    logic [TagW:0] pick;
    pick = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (bits[t]) begin
        pick = {1'b1, tag_t'(t)};
      end
    end
    return pick;
  endfunction

  // ===========================================================================
  // Phase start stages
  // ===========================================================================

  logic                    st_go;
  logic                    st_refuse;
  tag_t                    st_tag;
  host_t                   st_host;
  node_t                   st_node;
  step_e                   st_step;
  seq_t                    st_seq;
  seq_t                    st_pair_seq;
  seq_t                    st_bseq;
  reg_addr_t               st_addr;
  cpl_code_e               st_code;
  host_t                   lookup_host;
  node_t                   lookup_node;
  seq_t                    lookup_seq;
  seq_t                    lookup_bseq;
  logic                    start_still;
  // verilator lint_off UNUSEDSIGNAL
  slot_t                   st_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic                    start_go;
  logic                    start_refuse;

  // ===========================================================================
  // Per-tag summaries
  // ===========================================================================

  logic      [NumTags-1:0] free_tags;
  logic      [NumTags-1:0] next_tags;
  logic      [NumTags-1:0] move_tags;
  logic      [NumTags-1:0] abandon_hit;

  // A poll read is abandoned in whatever phase state its tag holds. The tag
  // in the last start stage is no candidate, so it is never started twice.
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      abandon_hit[t] = slot_q[t].op == OpPoll && abandon_i[slot_q[t].poll] &&
          (slot_q[t].state inside {SlotNext, SlotWait} ||
           (slot_q[t].state == SlotQuar && slot_q[t].cont));
      free_tags[t] = slot_q[t].state == SlotFree && !cpl_pend_q[t] && !end_pend_q[t] &&
          !res_pend_q[t];
      next_tags[t] = slot_q[t].state == SlotNext && !end_pend_q[t] && !abandon_hit[t] &&
          !((st_go || st_refuse) && st_tag == tag_t'(t));
      move_tags[t] = slot_q[t].state == SlotQuar && slot_q[t].cont && !abandon_hit[t] &&
          !(release_valid_i && release_tag_i == tag_t'(t));
    end
  end

  logic [TagW:0] free_pick;
  logic [TagW:0] move_pick;
  logic          migrate;

  assign free_pick = first_of(free_tags);
  assign move_pick = first_of(move_tags);

  // A continuation whose tag is quarantined moves to a free tag, so the next
  // phase does not wait out the quarantine. It has priority over admission.
  // The candidate is registered, so the wide copy is steered from registers.
  // It stays quarantined with its continuation unless it is released,
  // abandoned or moved, and the first two are checked again here.
  logic  move_valid_q;
  tag_t  move_tag_q;
  logic  move_poll_q;
  poll_t move_ctx_q;
  logic  move_still;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_valid_q <= 1'b0;
      move_tag_q   <= '0;
      move_poll_q  <= 1'b0;
      move_ctx_q   <= '0;
    end else begin
      move_valid_q <= move_pick[TagW] && !migrate;
      move_tag_q   <= move_pick[TagW-1:0];
      move_poll_q  <= slot_q[move_pick[TagW-1:0]].op == OpPoll;
      move_ctx_q   <= slot_q[move_pick[TagW-1:0]].poll;
    end
  end

  assign move_still = !(release_valid_i && release_tag_i == move_tag_q) &&
      !(move_poll_q && abandon_i[move_ctx_q]);

  // A free tag stays free until a move or an admission takes it, and at most
  // one of them does so in a cycle. So a tag is known to be free in this cycle
  // if two were free in the last one, or one that was not taken. Counting from
  // the last cycle keeps the free tags out of the admission decision.
  logic free_ready_q;
  logic free_many;
  logic free_taken;

  always_comb begin
    logic [TagW:0] count;
    count = '0;
    for (int t = 0; t < NumTags; t++) begin
      count = count + (TagW + 1)'(free_tags[t]);
    end
    free_many = count > (TagW + 1)'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_ready_q <= 1'b0;
    end else begin
      free_ready_q <= free_many || (free_pick[TagW] && !free_taken);
    end
  end

  assign free_taken = migrate || (admit_valid_i && admit_ready_o);
  assign migrate = move_valid_q && move_still && free_ready_q;
  assign admit_ready_o = free_ready_q && !migrate;
  assign admit_tag_o = free_pick[TagW-1:0];
  assign in_use_o = ~free_tags;
  assign bcast_map_o = map;

  mpsn_engine_start u_start (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_i       (slot_q),
      .next_tags_i  (next_tags),
      .ring_up_i    (ring_up_i),
      .ring_down_i  (ring_down_i),
      .failed_i     (failed_i),
      .sync_any_i   (sync_any),
      .sync_node_i  (sync_node),
      .sync_stale_i (sync_stale),
      .lookup_host_o(lookup_host),
      .lookup_node_o(lookup_node),
      .lookup_seq_i (lookup_seq),
      .lookup_bseq_i(lookup_bseq),
      .go_o         (st_go),
      .refuse_o     (st_refuse),
      .tag_o        (st_tag),
      .host_o       (st_host),
      .node_o       (st_node),
      .step_o       (st_step),
      .seq_o        (st_seq),
      .pair_seq_o   (st_pair_seq),
      .bseq_o       (st_bseq),
      .phase_addr_o (st_addr),
      .refuse_code_o(st_code)
  );

  // The decision is a cycle old. Only an abandoned poll read can have left
  // the tag since, and the start is then dropped. The slot update takes the
  // registered decision, because its abandon step frees such a tag anyway.
  assign st_slot = slot_q[st_tag];
  assign start_still = !(st_slot.op == OpPoll && abandon_i[st_slot.poll]);
  assign start_go = st_go && start_still;
  assign start_refuse = st_refuse && start_still;
  assign start_valid_o = start_go;
  assign start_tag_o = st_tag;

  // Fences of the broadcast
  logic [NumTags-1:0] in_flight;

  always_comb begin
    host_active_o = '0;
    bcast_fence_o = '0;
    bcast_busy_o  = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      in_flight[t] = slot_q[t].state inside {SlotNext, SlotWait, SlotHold} ||
          (slot_q[t].state == SlotQuar && slot_q[t].cont);
      if (in_flight[t]) begin
        host_active_o[slot_q[t].host] = 1'b1;
      end
      if (slot_q[t].op == OpBroadcast && (in_flight[t] || cpl_pend_q[t])) begin
        bcast_fence_o[slot_q[t].host] = 1'b1;
      end
      if (slot_q[t].op == OpBroadcast && in_flight[t]) begin
        bcast_busy_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Answers and deadlines
  // ===========================================================================

  tag_t                      evt_tag;
  // verilator lint_off UNUSEDSIGNAL
  slot_t                     evt_slot;
  // verilator lint_on UNUSEDSIGNAL
  node_t                     evt_node;
  logic                      rx_final;
  logic                      rx_unserved;
  logic                      ack_new;
  logic                      ack_done;
  logic                      ack_bad;
  logic      [   CountW-1:0] ack_count;
  logic      [  NumTags-1:0] final_hit;
  logic      [  NumTags-1:0] unserved_hit;
  logic      [  NumTags-1:0] ack_new_hit;
  logic      [  NumTags-1:0] ack_bad_hit;
  logic                      fin_cont;
  step_e                     fin_step;
  word_t                     fin_value;
  logic      [CasCountW-1:0] fin_cas;
  cpl_code_e                 fin_code;
  logic                      fin_has_data;
  logic                      fin_sync;
  logic                      fin_unsync;
  seq_t                      fin_seq;
  logic      [  NumTags-1:0] dl_retransmit_hit;
  logic      [  NumTags-1:0] dl_end_hit;
  logic      [  NumTags-1:0] dl_again_hit;
  logic                      dl_end;
  logic                      dl_was_sent;
  logic      [    MissW-1:0] sync_misses;

  mpsn_engine_events u_events (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rmw_limit_i        (rmw_limit_i),
      .fail_limit_i       (fail_limit_i),
      .misses_i           (sync_misses),
      .slot_i             (slot_q),
      .abandon_hit_i      (abandon_hit),
      .map_i              (map),
      .take_valid_i       (take_valid_i),
      .take_tag_i         (take_tag_i),
      .evt_valid_i        (evt_valid_i),
      .evt_i              (evt_i),
      .evt_tag_o          (evt_tag),
      .evt_slot_o         (evt_slot),
      .evt_node_o         (evt_node),
      .rx_final_o         (rx_final),
      .rx_unserved_o      (rx_unserved),
      .ack_new_o          (ack_new),
      .ack_done_o         (ack_done),
      .ack_bad_o          (ack_bad),
      .ack_count_o        (ack_count),
      .final_hit_o        (final_hit),
      .unserved_hit_o     (unserved_hit),
      .ack_new_hit_o      (ack_new_hit),
      .ack_bad_hit_o      (ack_bad_hit),
      .stale_o            (stale_o),
      .duplicate_o        (duplicate_o),
      .fin_cont_o         (fin_cont),
      .fin_step_o         (fin_step),
      .fin_value_o        (fin_value),
      .fin_cas_o          (fin_cas),
      .fin_code_o         (fin_code),
      .fin_has_data_o     (fin_has_data),
      .fin_sync_o         (fin_sync),
      .fin_unsync_o       (fin_unsync),
      .fin_seq_o          (fin_seq),
      .deadline_valid_i   (deadline_valid_i),
      .deadline_tag_i     (deadline_tag_i),
      .deadline_last_i    (deadline_last_i),
      .dl_end_o           (dl_end),
      .dl_was_sent_o      (dl_was_sent),
      .dl_retransmit_hit_o(dl_retransmit_hit),
      .dl_end_hit_o       (dl_end_hit),
      .dl_again_hit_o     (dl_again_hit)
  );

  assign phase_timeout_o = dl_end;

  // verilator lint_off UNUSEDSIGNAL
  slot_t dl_slot;
  // verilator lint_on UNUSEDSIGNAL

  assign dl_slot = slot_q[deadline_tag_i];

  // ===========================================================================
  // Notices
  // ===========================================================================

  logic  cpl_load;
  tag_t  cpl_tag;
  logic  end_load;
  tag_t  end_tag;
  logic  res_load;
  tag_t  res_tag;
  logic  release_a_valid;
  host_t release_a_host;
  node_t release_a_node;

  mpsn_engine_notice u_notice (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slot_i          (slot_q),
      .cpl_pend_i      (cpl_pend_q),
      .end_pend_i      (end_pend_q),
      .end_quar_i      (end_quar_q),
      .res_pend_i      (res_pend_q),
      .res_tmo_i       (res_tmo_q),
      .cpl_load_o      (cpl_load),
      .cpl_tag_o       (cpl_tag),
      .end_load_o      (end_load),
      .end_tag_o       (end_tag),
      .res_load_o      (res_load),
      .res_tag_o       (res_tag),
      .release_valid_o (release_a_valid),
      .release_host_o  (release_a_host),
      .release_node_o  (release_a_node),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_o           (cpl_o),
      .cpl_ready_i     (cpl_ready_i),
      .ext_cpl_valid_i (ext_cpl_valid_i),
      .ext_cpl_i       (ext_cpl_i),
      .ext_cpl_taken_o (ext_cpl_taken_o),
      .end_valid_o     (end_valid_o),
      .end_tag_out_o   (end_tag_o),
      .end_quarantine_o(end_quarantine_o),
      .result_valid_o  (result_valid_o),
      .result_node_o   (result_node_o),
      .result_timeout_o(result_timeout_o)
  );

  // ===========================================================================
  // Broadcast end
  // ===========================================================================

  // A broadcast that ends PARTIAL leaves the nodes' broadcast records in
  // doubt, so every node of the ring is synced before the next one. One that
  // ends before its broadcast phase was sent leaves them as they were.
  logic  bend_valid;
  host_t bend_host;
  logic  bend_fail;

  always_comb begin
    bend_valid = 1'b0;
    bend_host  = evt_slot.host;
    bend_fail  = 1'b0;
    if ((ack_done || ack_bad) || (rx_final && !fin_cont && evt_slot.op == OpBroadcast)) begin
      bend_valid = 1'b1;
      bend_fail  = ack_bad;
    end else if (dl_end && dl_slot.op == OpBroadcast) begin
      bend_valid = !(|dl_again_hit);
      bend_host  = dl_slot.host;
      bend_fail  = dl_slot.step == StepBcast && dl_slot.acks < dl_slot.wanted;
    end else if (start_refuse && st_slot.op == OpBroadcast) begin
      bend_valid = 1'b1;
      bend_host  = st_slot.host;
    end
  end

  // ===========================================================================
  // Slot update
  // ===========================================================================

  mpsn_engine_update u_update (
      .slot_i             (slot_q),
      .cpl_pend_i         (cpl_pend_q),
      .end_pend_i         (end_pend_q),
      .end_quar_i         (end_quar_q),
      .res_pend_i         (res_pend_q),
      .res_tmo_i          (res_tmo_q),
      .slot_o             (slot_d),
      .cpl_pend_o         (cpl_pend_d),
      .end_pend_o         (end_pend_d),
      .end_quar_o         (end_quar_d),
      .res_pend_o         (res_pend_d),
      .res_tmo_o          (res_tmo_d),
      .take_valid_i       (take_valid_i),
      .take_tag_i         (take_tag_i),
      .final_hit_i        (final_hit),
      .unserved_hit_i     (unserved_hit),
      .ack_new_hit_i      (ack_new_hit),
      .ack_bad_hit_i      (ack_bad_hit),
      .ack_done_i         (ack_done),
      .ack_count_i        (ack_count),
      .fin_cont_i         (fin_cont),
      .fin_step_i         (fin_step),
      .fin_value_i        (fin_value),
      .fin_cas_i          (fin_cas),
      .fin_code_i         (fin_code),
      .fin_has_data_i     (fin_has_data),
      .dl_retransmit_hit_i(dl_retransmit_hit),
      .dl_end_hit_i       (dl_end_hit),
      .dl_again_hit_i     (dl_again_hit),
      .release_valid_i    (release_valid_i),
      .release_tag_i      (release_tag_i),
      .start_tag_i        (st_tag),
      .start_go_i         (st_go),
      .start_refuse_i     (st_refuse),
      .start_step_i       (st_step),
      .start_node_i       (st_node),
      .start_seq_i        (st_seq),
      .start_addr_i       (st_addr),
      .start_code_i       (st_code),
      .abandon_hit_i      (abandon_hit),
      .migrate_i          (migrate),
      .move_tag_i         (move_tag_q),
      .free_tag_i         (free_pick[TagW-1:0]),
      .admit_load_i       (free_pick[TagW]),
      .admit_i            (admit_valid_i && admit_ready_o),
      .admit_kind_i       (admit_kind_i),
      .admit_req_i        (admit_req_i),
      .admit_code_i       (admit_code_i),
      .admit_poll_i       (admit_poll_i),
      .admit_synced_i     (admit_synced),
      .hold_done_valid_i  (hold_done_valid_i),
      .hold_done_tag_i    (hold_done_tag_i),
      .cpl_load_i         (cpl_load),
      .cpl_tag_i          (cpl_tag),
      .end_load_i         (end_load),
      .end_tag_i          (end_tag),
      .res_load_i         (res_load),
      .res_tag_i          (res_tag)
  );

  // ===========================================================================
  // Pair state
  // ===========================================================================

  // A timeout result on its way to the recovery manager can mark a node
  // failed, which the next node to sync must see
  logic result_wait;

  assign result_wait = (|(res_pend_q & res_tmo_q)) || (result_valid_o && result_timeout_o);

  mpsn_engine_pairs u_pairs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_count_i(node_count_i),
      .failed_i(failed_i),
      .failed_clear_i(failed_clear_i),
      .result_wait_i(result_wait),
      .bcast_admit_i    (admit_valid_i && admit_ready_o && admit_kind_i == AdmitPhase &&
                         admit_req_i.op == OpBroadcast),
      .start_bcast_i(st_slot.op == OpBroadcast),
      .answer_bcast_i(evt_slot.op == OpBroadcast),
      .again_valid_i(|dl_again_hit),
      .misses_o(sync_misses),
      .lookup_host_i(lookup_host),
      .lookup_node_i(lookup_node),
      .lookup_seq_o(lookup_seq),
      .lookup_bseq_o(lookup_bseq),
      .start_valid_i(start_go),
      .start_host_i(st_host),
      .start_node_i(st_node),
      .start_step_i(st_step),
      .start_seq_i(st_pair_seq),
      .start_bseq_i(st_bseq),
      .sync_valid_i(rx_final && fin_sync),
      .unsync_valid_i(fin_unsync),
      .answer_host_i(evt_slot.host),
      .answer_node_i(evt_slot.node),
      .answer_seq_i(fin_seq),
      .lapse_valid_i(dl_end && dl_slot.step != StepBcast),
      .lapse_host_i(dl_slot.host),
      .lapse_node_i(dl_slot.node),
      .bcast_end_valid_i(bend_valid),
      .bcast_end_host_i(bend_host),
      .bcast_end_fail_i(bend_fail),
      .ack_valid_i(ack_new),
      .ack_node_i(evt_node),
      .admit_host_i(admit_req_i.host),
      .admit_node_i(admit_req_i.node),
      .admit_hold_i     (poll_accept_i || (admit_valid_i && admit_ready_o &&
                                           !(admit_req_i.op inside {OpBroadcast, OpPoll}))),
      .admit_synced_o(admit_synced),
      .release_a_valid_i(release_a_valid),
      .release_a_host_i(release_a_host),
      .release_a_node_i(release_a_node),
      .release_b_valid_i(ext_cpl_taken_o),
      .release_b_host_i(ext_cpl_i.host),
      .release_b_node_i(ext_cpl_node_i),
      .busy_o(busy),
      .map_o(map),
      .sync_any_o(sync_any),
      .sync_node_o(sync_node),
      .sync_stale_o(sync_stale)
  );

  // ===========================================================================
  // Poll read outcomes
  // ===========================================================================

  logic      [NumPolls-1:0] ret_valid;
  cpl_code_e [NumPolls-1:0] ret_code;
  word_t     [NumPolls-1:0] ret_value;

  always_comb begin
    for (int c = 0; c < NumPolls; c++) begin
      ret_valid[c] = 1'b0;
      ret_code[c]  = CplOk;
      ret_value[c] = '0;
      if (rx_final && !fin_cont && evt_slot.op == OpPoll && evt_slot.poll == poll_t'(c)) begin
        ret_valid[c] = 1'b1;
        ret_code[c]  = fin_code;
        ret_value[c] = fin_value;
      end
      if (dl_end && dl_slot.op == OpPoll && dl_slot.poll == poll_t'(c)) begin
        ret_valid[c] = 1'b1;
        ret_code[c]  = dl_was_sent ? CplTimeout : CplNotSent;
      end
      if (start_refuse && st_slot.op == OpPoll && st_slot.poll == poll_t'(c)) begin
        ret_valid[c] = 1'b1;
        ret_code[c]  = st_code;
      end
    end
  end

  // Registered, because the poll timers sit at the end of the receive path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_ret_valid_o <= '0;
      poll_ret_code_o  <= {NumPolls{CplOk}};
      poll_ret_value_o <= '0;
    end else begin
      poll_ret_valid_o <= ret_valid;
      poll_ret_code_o  <= ret_code;
      poll_ret_value_o <= ret_value;
    end
  end

  // ===========================================================================
  // Fault records
  // ===========================================================================

  // Decided beside the slot update from the same inputs and registered, so
  // the records add no depth to the update paths
  engine_fault_t fault_d;
  engine_fault_t fault_q;

  always_comb begin
    fault_d = '0;

    // answer
    fault_d.answer.node = evt_slot.node;
    fault_d.answer.tag = evt_tag;
    if (rx_final && fin_code == CplNoRecord) begin
      fault_d.answer_valid = 1'b1;
      fault_d.answer.cause = FaultNoRecord;
    end else if (rx_final && fin_code inside {CplBridgeTmo, CplInstReset}) begin
      fault_d.answer_valid = 1'b1;
      fault_d.answer.cause = FaultBridge;
    end else if (ack_bad) begin
      fault_d.answer_valid = 1'b1;
      fault_d.answer.cause = FaultPartial;
      fault_d.answer.node  = evt_slot.group;
    end

    // last deadline
    fault_d.deadline.node = dl_slot.node;
    fault_d.deadline.tag  = deadline_tag_i;
    if (dl_end && dl_slot.step == StepBcast) begin
      fault_d.deadline_valid = dl_slot.acks < dl_slot.wanted;
      fault_d.deadline.cause = FaultPartial;
      fault_d.deadline.node  = dl_slot.group;
    end else if (dl_end) begin
      fault_d.deadline_valid = 1'b1;
      fault_d.deadline.cause = dl_was_sent ? FaultTimeout : FaultNotSent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= fault_d;
    end
  end

  assign fault_o = fault_q;

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      cpl_pend_q <= '0;
      end_pend_q <= '0;
      end_quar_q <= '0;
      res_pend_q <= '0;
      res_tmo_q <= '0;
    end else begin
      slot_q <= slot_d;
      cpl_pend_q <= cpl_pend_d;
      end_pend_q <= end_pend_d;
      end_quar_q <= end_quar_d;
      res_pend_q <= res_pend_d;
      res_tmo_q <= res_tmo_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic alloc_valid_q;
  tag_t alloc_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_tag_q   <= '0;
    end else begin
      alloc_valid_q <= start_go;
      alloc_tag_q   <= st_tag;
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_tag_o   = alloc_tag_q;

  mpsn_engine_view u_view (
      .slot_i    (slot_q),
      .tag_view_o(tag_view_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [NumTags-1:0] live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int t = 0; t < NumTags; t++) begin
        if (alloc_valid_o && alloc_tag_o == tag_t'(t)) begin
          live_q[t] <= 1'b1;
        end else if (end_valid_o && end_tag_o == tag_t'(t)) begin
          live_q[t] <= 1'b0;
        end
      end
    end
  end

  logic pair_clash;
  logic waiting_free;

  always_comb begin
    pair_clash   = 1'b0;
    waiting_free = 1'b0;
    for (int t = 0; t < NumTags; t++) begin
      if (slot_q[t].state == SlotFree && (slot_q[t].tx_pending || slot_q[t].cont)) begin
        waiting_free = 1'b1;
      end
      for (int u = t + 1; u < NumTags; u++) begin
        if (slot_q[t].state inside {SlotNext, SlotWait, SlotHold} &&
            slot_q[u].state inside {SlotNext, SlotWait, SlotHold} &&
            slot_q[t].host == slot_q[u].host && slot_q[t].node == slot_q[u].node) begin
          pair_clash = 1'b1;
        end
      end
    end
  end

  `MPSN_ASSERT(a_start_on_next, (st_go || st_refuse) |-> slot_q[st_tag].state == SlotNext, clk_i,
               rst_ni)
  `MPSN_ASSERT(a_start_still_exact, (st_go || st_refuse) |-> start_still == !abandon_hit[st_tag],
               clk_i, rst_ni)
  `MPSN_ASSERT(a_move_still_candidate, migrate |-> move_tags[move_tag_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_free_ready_has_tag, free_ready_q |-> free_pick[TagW], clk_i, rst_ni)
  `MPSN_ASSERT(a_one_phase_per_pair, !pair_clash, clk_i, rst_ni)
  `MPSN_ASSERT(a_free_never_waiting, !waiting_free, clk_i, rst_ni)
  `MPSN_ASSERT(a_alloc_only_when_ended, alloc_valid_o |-> !live_q[alloc_tag_o], clk_i, rst_ni)
  `MPSN_ASSERT(a_end_only_when_live, end_valid_o |-> live_q[end_tag_o], clk_i, rst_ni)
  `MPSN_ASSERT(a_quarantine_never_matched,
               slot_q[evt_tag].state == SlotQuar |-> !rx_final && !rx_unserved, clk_i, rst_ni)
  `MPSN_ASSERT(a_busy_covers_phase, start_go && st_slot.op != OpBroadcast |-> busy[st_host][st_node],
               clk_i, rst_ni)
  `MPSN_ASSERT(
      a_admit_to_free_pair,
      admit_valid_i && admit_ready_o && !(admit_req_i.op inside {OpPoll, OpBroadcast}) |-> !busy[admit_req_i.host][admit_req_i.node],
      clk_i, rst_ni)
  `MPSN_ASSERT(
      a_sync_not_during_start,
      rx_final && fin_sync && start_go |-> evt_slot.host != st_host || evt_slot.node != st_node,
      clk_i, rst_ni)
  `MPSN_ASSERT(
      a_end_sent_quarantined,
      rx_final && take_valid_i && take_tag_i == evt_tag && slot_q[evt_tag].attempts != '0 |-> end_quar_d[evt_tag],
      clk_i, rst_ni)
  `MPSN_ASSERT(
      a_take_only_pending,
      take_valid_i |-> slot_q[take_tag_i].state == SlotWait && slot_q[take_tag_i].tx_pending,
      clk_i, rst_ni)
  `MPSN_ASSERT(a_deadline_on_waiting, deadline_valid_i |-> live_q[deadline_tag_i], clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {alloc_valid_o, end_valid_o, result_valid_o, cpl_valid_o},
                     clk_i, rst_ni)
`endif

endmodule
