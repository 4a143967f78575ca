// =============================================================================
// mpsn_engine_table.sv : tag table and phase outcomes
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_table
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [CasCountW-1:0] rmw_limit_i,
    input logic [   CountW-1:0] node_count_i,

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
    output logic phase_timeout_o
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
  seq_t                               start_bseq;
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

  // Headers, slots and records are read one field group at a time
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic hdr_matches(hdr_t hdr, slot_t slot);
    return hdr.node == slot.node && hdr.host == slot.host && hdr.op ==
        pkt_op_of(slot.step, slot.op) && hdr.seq == slot.seq && hdr.addr == slot.phase_addr;
  endfunction

  // An acknowledgement names the node that sent it, not the group
  function automatic logic ack_matches(hdr_t hdr, slot_t slot);
    return hdr.host == slot.host && hdr.op == PktWrite && hdr.seq == slot.seq &&
        hdr.addr == slot.phase_addr;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Per-tag summaries
  // ===========================================================================

  logic [NumTags-1:0] free_tags;
  logic [NumTags-1:0] next_tags;
  logic [NumTags-1:0] move_tags;
  logic [NumTags-1:0] abandon_hit;

  // A poll read is abandoned in whatever phase state its tag holds
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      abandon_hit[t] = slot_q[t].op == OpPoll && abandon_i[slot_q[t].poll] &&
          (slot_q[t].state inside {SlotNext, SlotWait} ||
           (slot_q[t].state == SlotQuar && slot_q[t].cont));
      free_tags[t] = slot_q[t].state == SlotFree && !cpl_pend_q[t] && !end_pend_q[t] &&
          !res_pend_q[t];
      next_tags[t] = slot_q[t].state == SlotNext && !end_pend_q[t] && !abandon_hit[t];
      move_tags[t] = slot_q[t].state == SlotQuar && slot_q[t].cont && !abandon_hit[t] &&
          !(release_valid_i && release_tag_i == tag_t'(t));
    end
  end

  logic [TagW:0] free_pick;
  logic [TagW:0] next_pick;
  logic [TagW:0] move_pick;
  logic          migrate;

  assign free_pick = first_of(free_tags);
  // The tag that starts its phase is picked a cycle ahead and checked again,
  // which keeps the pick out of the path to the sequence numbers.
  logic [TagW:0] next_pick_q;
  logic          next_still;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pick_q <= '0;
    end else begin
      next_pick_q <= first_of(next_tags);
    end
  end

  assign next_still = next_tags[next_pick_q[TagW-1:0]];
  assign next_pick = {next_pick_q[TagW] && next_still, next_pick_q[TagW-1:0]};
  assign move_pick = first_of(move_tags);

  // A continuation whose tag is quarantined moves to a free tag, so the next
  // phase does not wait out the quarantine. It has priority over admission.
  assign migrate = move_pick[TagW] && free_pick[TagW];
  assign admit_ready_o = free_pick[TagW] && !migrate;
  assign admit_tag_o = free_pick[TagW-1:0];
  assign in_use_o = ~free_tags;
  assign bcast_map_o = map;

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
  // Receiver events
  // ===========================================================================

  tag_t  evt_tag;
  slot_t evt_slot;
  logic  evt_match;
  logic  rx_final;
  logic  rx_unserved;

  assign evt_tag  = evt_i.hdr.tag;
  assign evt_slot = slot_q[evt_tag];
  logic ack_match;
  logic ack_new;
  logic ack_done;
  logic ack_repeat;
  logic returned_bcast;
  logic [CountW-1:0] ack_count;

  assign evt_match = evt_slot.state == SlotWait && !abandon_hit[evt_tag] &&
      evt_slot.step != StepBcast && hdr_matches(
      evt_i.hdr, evt_slot
  );
  assign rx_final = evt_valid_i && evt_i.kind == RxFinal && evt_match;
  assign rx_unserved = evt_valid_i && evt_i.kind == RxUnserved && evt_match;

  // broadcast acknowledgements, each node counted once
  assign ack_match = evt_valid_i && evt_i.kind == RxAck && evt_slot.state == SlotWait &&
      evt_slot.step == StepBcast && ack_matches(
      evt_i.hdr, evt_slot
  );
  assign ack_repeat = ack_match && map[evt_i.hdr.node];
  assign ack_new = ack_match && !map[evt_i.hdr.node] && evt_i.status.code == NodeOk;
  assign ack_count = evt_slot.acks + 1'b1;
  assign ack_done = ack_new && ack_count >= evt_slot.wanted;
  assign returned_bcast = evt_valid_i && evt_i.kind == RxBroadcast;

  assign duplicate_o = (evt_valid_i && !evt_match && evt_i.kind == RxFinal &&
                        evt_slot.state == SlotQuar && hdr_matches(
      evt_i.hdr, evt_slot
  )) || ack_repeat;
  assign stale_o = evt_valid_i && !rx_final && !rx_unserved && !ack_new && !returned_bcast &&
      !duplicate_o;

  // ===========================================================================
  // Phase outcome of a final answer
  // ===========================================================================

  node_code_e                   fin_node_code;
  // verilator lint_off UNUSEDSIGNAL
  sync_record_t                 fin_record;
  // verilator lint_on UNUSEDSIGNAL
  logic                         fin_cont;
  step_e                        fin_step;
  word_t                        fin_value;
  logic         [CasCountW-1:0] fin_cas;
  cpl_code_e                    fin_code;
  logic                         fin_has_data;
  logic                         fin_sync;
  logic                         fin_unsync;
  logic         [  CasCountW:0] cas_sent;
  logic         [  CasCountW:0] cas_limit;

  assign fin_node_code = evt_i.status.code;
  assign fin_record = sync_record_t'(evt_i.data);
  assign cas_sent = {1'b0, evt_slot.cas_count} + 1'b1;
  assign cas_limit = (rmw_limit_i == '0) ? (CasCountW + 1)'(1) : {1'b0, rmw_limit_i};

  always_comb begin
    fin_cont = 1'b0;
    fin_step = evt_slot.step;
    fin_value = evt_slot.value;
    fin_cas = evt_slot.cas_count;
    fin_code = cpl_of(fin_node_code);
    fin_has_data = 1'b0;
    fin_sync = 1'b0;

    case (evt_slot.step)
      StepSync: begin
        if (fin_node_code == NodeOk) begin
          fin_cont = 1'b1;
          fin_step = StepMain;
          fin_sync = 1'b1;
        end
      end
      StepMain: begin
        if (fin_node_code == NodeOk) begin
          if (evt_slot.op == OpRmw) begin
            fin_cont  = 1'b1;
            fin_step  = StepCas;
            fin_value = evt_i.data;
            fin_cas   = '0;
          end else if (evt_slot.op inside {OpRead, OpPoll}) begin
            fin_has_data = 1'b1;
            fin_value = evt_i.data;
          end
        end
      end
      default: begin
        if (fin_node_code == NodeOk) begin
          fin_has_data = 1'b1;
          fin_value = merge_of(evt_slot.value, evt_slot.data, evt_slot.mask);
        end else if (fin_node_code == NodeCasMismatch && cas_sent < cas_limit) begin
          fin_cont  = 1'b1;
          fin_value = evt_i.data;
          fin_cas   = cas_sent[CasCountW-1:0];
        end
      end
    endcase
  end

  assign fin_unsync = rx_final && fin_node_code == NodeNoRecord;

  // ===========================================================================
  // Deadlines
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  slot_t dl_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic  dl_live;
  logic  dl_taking;
  logic  dl_retransmit;
  logic  dl_end;
  logic  dl_was_sent;

  assign dl_slot = slot_q[deadline_tag_i];
  assign dl_live = deadline_valid_i && dl_slot.state == SlotWait &&
      !abandon_hit[deadline_tag_i] && !((rx_final || ack_done) && evt_tag == deadline_tag_i);
  assign dl_taking = take_valid_i && take_tag_i == deadline_tag_i;
  assign dl_was_sent = dl_slot.sent || dl_taking;
  assign dl_retransmit = dl_live && !deadline_last_i && dl_slot.sent && !dl_taking;
  assign dl_end = dl_live && deadline_last_i;
  assign phase_timeout_o = dl_end;

  // ===========================================================================
  // Phase start
  // ===========================================================================

  // verilator lint_off UNUSEDSIGNAL
  slot_t start_slot;
  // verilator lint_on UNUSEDSIGNAL
  seq_t  start_prev;
  logic  start_go;
  logic  start_fail;
  logic  start_down;
  logic  start_bcast;
  step_e start_step;
  node_t start_node;
  assign start_slot = slot_q[next_pick[TagW-1:0]];
  assign start_bcast = start_slot.op == OpBroadcast;

  // A broadcast first syncs every node of the ring that is neither synced for
  // its host nor failed, one node per phase
  assign start_step = !start_bcast ? start_slot.step :
      sync_any[start_slot.host] ? StepSync : StepBcast;
  assign start_node = !start_bcast ? start_slot.node :
      sync_any[start_slot.host] ? sync_node[start_slot.host] : start_slot.group;
  assign start_down = next_pick[TagW] && ring_down_i;
  assign start_fail = next_pick[TagW] && !ring_down_i && ring_up_i && !start_bcast &&
      failed_i[start_slot.node];
  assign start_go = next_pick[TagW] && !ring_down_i && ring_up_i && !start_fail &&
      !(start_bcast && sync_stale);
  assign start_valid_o = start_go;
  assign start_tag_o = next_pick[TagW-1:0];

  // ===========================================================================
  // Completion pick
  // ===========================================================================

  logic      [TagW:0] cpl_pick;
  // verilator lint_off UNUSEDSIGNAL
  slot_t              cpl_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic               cpl_load;
  host_cpl_t          cpl_q;
  logic               cpl_valid_q;

  assign cpl_pick = first_of(cpl_pend_q);
  assign cpl_slot = slot_q[cpl_pick[TagW-1:0]];
  logic cpl_free;
  logic ext_load;

  assign cpl_free = !cpl_valid_q || cpl_ready_i;
  assign cpl_load = cpl_pick[TagW] && cpl_free;
  assign ext_load = !cpl_pick[TagW] && cpl_free && ext_cpl_valid_i;
  assign ext_cpl_taken_o = ext_load;

  // ===========================================================================
  // Recovery notices
  // ===========================================================================

  logic [TagW:0] end_pick;
  logic [TagW:0] res_pick;

  assign end_pick = first_of(end_pend_q);
  assign res_pick = first_of(res_pend_q);

  // ===========================================================================
  // Slot update
  // ===========================================================================

  always_comb begin
    slot_d = slot_q;
    cpl_pend_d = cpl_pend_q;
    end_pend_d = end_pend_q;
    end_quar_d = end_quar_q;
    res_pend_d = res_pend_q;
    res_tmo_d = res_tmo_q;

    for (int t = 0; t < NumTags; t++) begin
      logic                taking;
      logic                returned;
      logic [AttemptW-1:0] attempts;
      logic                quarantine;

      taking   = take_valid_i && take_tag_i == tag_t'(t);
      returned = rx_unserved && evt_tag == tag_t'(t);

      // transmission and returned requests
      attempts = slot_q[t].attempts;
      if (taking && attempts != '1) begin
        attempts = attempts + 1'b1;
      end
      if (returned && attempts != '0) begin
        attempts = attempts - 1'b1;
      end
      slot_d[t].attempts = attempts;
      quarantine = attempts > AttemptW'(1);
      if (taking) begin
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].sent = 1'b1;
        slot_d[t].returned = 1'b0;
      end
      if (returned) begin
        slot_d[t].tx_pending = 1'b1;
        slot_d[t].returned   = 1'b1;
      end
      if (dl_retransmit && deadline_tag_i == tag_t'(t)) begin
        slot_d[t].tx_pending = 1'b1;
        slot_d[t].retry = 1'b1;
        slot_d[t].returned = 1'b0;
      end

      // final answer
      if (rx_final && evt_tag == tag_t'(t)) begin
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].step = fin_step;
        slot_d[t].value = fin_value;
        slot_d[t].cas_count = fin_cas;
        slot_d[t].code = fin_code;
        slot_d[t].has_data = fin_has_data;
        slot_d[t].cont = fin_cont && quarantine;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = quarantine;
        res_pend_d[t] = 1'b1;
        res_tmo_d[t] = 1'b0;
        if (quarantine) begin
          slot_d[t].state = SlotQuar;
        end else if (fin_cont) begin
          slot_d[t].state = SlotNext;
        end else begin
          slot_d[t].state = SlotFree;
        end
        if (!fin_cont && slot_q[t].op != OpPoll) begin
          cpl_pend_d[t] = 1'b1;
        end
      end

      // last deadline without a final answer
      if (dl_end && deadline_tag_i == tag_t'(t)) begin
        slot_d[t].state = SlotQuar;
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].cont = 1'b0;
        slot_d[t].code = dl_was_sent ? CplTimeout : CplNotSent;
        slot_d[t].has_data = 1'b0;
        cpl_pend_d[t] = slot_q[t].op != OpPoll;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = 1'b1;
        res_pend_d[t] = dl_was_sent && slot_q[t].step != StepBcast;
        if (slot_q[t].step == StepBcast) begin
          slot_d[t].code = (slot_q[t].acks >= slot_q[t].wanted) ? CplOk : CplPartial;
          slot_d[t].has_data = 1'b1;
          slot_d[t].value = word_t'(slot_q[t].acks);
        end
        res_tmo_d[t] = 1'b1;
      end

      // quarantine over
      if (release_valid_i && release_tag_i == tag_t'(t) && slot_q[t].state == SlotQuar) begin
        slot_d[t].state = slot_q[t].cont ? SlotNext : SlotFree;
        slot_d[t].cont  = 1'b0;
      end

      // phase start, or the checks of allocation failing for a continuation
      if (next_pick[TagW] && next_pick[TagW-1:0] == tag_t'(t)) begin
        if (start_go) begin
          slot_d[t].state = SlotWait;
          slot_d[t].tx_pending = 1'b1;
          slot_d[t].sent = 1'b0;
          slot_d[t].retry = 1'b0;
          slot_d[t].returned = 1'b0;
          slot_d[t].attempts = '0;
          slot_d[t].step = start_step;
          slot_d[t].node = start_node;
          slot_d[t].acks = '0;
          case (start_step)
            StepSync: begin
              slot_d[t].seq = start_prev;
              slot_d[t].phase_addr = reg_addr_t'(start_bseq);
            end
            StepBcast: begin
              slot_d[t].seq = start_bseq + 1'b1;
              slot_d[t].phase_addr = slot_q[t].addr;
            end
            default: begin
              slot_d[t].seq = start_prev + 1'b1;
              slot_d[t].phase_addr = slot_q[t].addr;
            end
          endcase
        end else if (start_down || start_fail) begin
          slot_d[t].state = SlotFree;
          slot_d[t].code = start_down ? CplRingDown : CplNodeFailed;
          slot_d[t].has_data = 1'b0;
          cpl_pend_d[t] = slot_q[t].op != OpPoll;
        end
      end

      // acknowledgement counted, the last expected one ends the broadcast
      if (ack_new && evt_tag == tag_t'(t)) begin
        slot_d[t].acks = ack_count;
        if (ack_done) begin
          slot_d[t].state = SlotQuar;
          slot_d[t].tx_pending = 1'b0;
          slot_d[t].code = CplOk;
          slot_d[t].has_data = 1'b1;
          slot_d[t].value = word_t'(ack_count);
          cpl_pend_d[t] = 1'b1;
          end_pend_d[t] = 1'b1;
          end_quar_d[t] = 1'b1;
        end
      end

      // poll read abandoned at its timeout
      if (abandon_hit[t]) begin
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].cont = 1'b0;
        case (slot_q[t].state)
          SlotWait: begin
            slot_d[t].state = SlotQuar;
            end_pend_d[t]   = 1'b1;
            end_quar_d[t]   = 1'b1;
          end
          SlotNext: slot_d[t].state = SlotFree;
          default: begin
            if (release_valid_i && release_tag_i == tag_t'(t)) begin
              slot_d[t].state = SlotFree;
            end
          end
        endcase
      end

      // continuation moving off a quarantined tag
      if (migrate && move_pick[TagW-1:0] == tag_t'(t)) begin
        slot_d[t].cont = 1'b0;
      end
      if (migrate && free_pick[TagW-1:0] == tag_t'(t)) begin
        slot_d[t] = slot_q[move_pick[TagW-1:0]];
        slot_d[t].state = SlotNext;
        slot_d[t].cont = 1'b0;
      end

      // admission
      if (admit_valid_i && admit_ready_o && free_pick[TagW-1:0] == tag_t'(t)) begin
        slot_d[t] = '0;
        slot_d[t].op = admit_req_i.op;
        slot_d[t].host = admit_req_i.host;
        slot_d[t].ring = admit_req_i.ring;
        slot_d[t].node = admit_req_i.node;
        slot_d[t].addr = admit_req_i.addr;
        slot_d[t].data = admit_req_i.data;
        slot_d[t].mask = admit_req_i.mask;
        slot_d[t].ticket = admit_req_i.ticket;
        slot_d[t].code = admit_code_i;
        slot_d[t].poll = admit_poll_i;
        slot_d[t].group = admit_req_i.node;
        slot_d[t].wanted = admit_req_i.ack_expected;
        case (admit_kind_i)
          AdmitPhase: begin
            slot_d[t].state = SlotNext;
            slot_d[t].step  = admit_synced ? StepMain : StepSync;
          end
          AdmitHold: slot_d[t].state = SlotHold;
          default: begin
            slot_d[t].state = SlotFree;
            cpl_pend_d[t]   = 1'b1;
          end
        endcase
      end

      // reserve granted
      if (hold_done_valid_i && hold_done_tag_i == tag_t'(t)) begin
        slot_d[t].state = SlotFree;
        slot_d[t].code = CplOk;
        slot_d[t].has_data = 1'b0;
        cpl_pend_d[t] = 1'b1;
      end

      // notices taken
      if (cpl_load && cpl_pick[TagW-1:0] == tag_t'(t)) begin
        cpl_pend_d[t] = 1'b0;
      end
      if (end_pick[TagW] && end_pick[TagW-1:0] == tag_t'(t)) begin
        end_pend_d[t] = 1'b0;
      end
      if (res_pick[TagW] && res_pick[TagW-1:0] == tag_t'(t)) begin
        res_pend_d[t] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Pair state
  // ===========================================================================

  // A broadcast is ordered by its fence, not by the pair state. A poll holds
  // its pair from acceptance to completion, so its host's later requests to
  // the node complete after it, and no tag is held between its reads.
  mpsn_engine_pairs u_pairs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_count_i(node_count_i),
      .failed_i(failed_i),
      .failed_clear_i(failed_clear_i),
      .start_valid_i(start_go),
      .start_host_i(start_slot.host),
      .start_node_i(start_node),
      .start_step_i(start_step),
      .start_seq_o(start_prev),
      .start_bseq_o(start_bseq),
      .sync_valid_i(rx_final && fin_sync),
      .unsync_valid_i(fin_unsync),
      .answer_host_i(evt_slot.host),
      .answer_node_i(evt_slot.node),
      .answer_seq_i(fin_record.seq),
      .ack_valid_i(ack_new),
      .ack_node_i(evt_i.hdr.node),
      .admit_host_i(admit_req_i.host),
      .admit_node_i(admit_req_i.node),
      .admit_hold_i     (poll_accept_i || (admit_valid_i && admit_ready_o &&
                                           !(admit_req_i.op inside {OpBroadcast, OpPoll}))),
      .admit_synced_o(admit_synced),
      .release_a_valid_i(cpl_load && cpl_slot.op != OpBroadcast),
      .release_a_host_i(cpl_slot.host),
      .release_a_node_i(cpl_slot.node),
      .release_b_valid_i(ext_load),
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
      if ((start_down || start_fail) && start_slot.op == OpPoll &&
          start_slot.poll == poll_t'(c)) begin
        ret_valid[c] = 1'b1;
        ret_code[c]  = start_down ? CplRingDown : CplNodeFailed;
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

  logic  alloc_valid_q;
  tag_t  alloc_tag_q;
  logic  end_valid_q;
  tag_t  end_tag_q;
  logic  end_quar_out_q;
  logic  result_valid_q;
  node_t result_node_q;
  logic  result_tmo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
      alloc_tag_q <= '0;
      end_valid_q <= 1'b0;
      end_tag_q <= '0;
      end_quar_out_q <= 1'b0;
      result_valid_q <= 1'b0;
      result_node_q <= '0;
      result_tmo_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      alloc_valid_q <= start_go;
      alloc_tag_q <= next_pick[TagW-1:0];
      end_valid_q <= end_pick[TagW];
      end_tag_q <= end_pick[TagW-1:0];
      end_quar_out_q <= end_quar_q[end_pick[TagW-1:0]];
      result_valid_q <= res_pick[TagW];
      result_node_q <= slot_q[res_pick[TagW-1:0]].node;
      result_tmo_q <= res_tmo_q[res_pick[TagW-1:0]];
      if (cpl_load) begin
        cpl_valid_q <= 1'b1;
        cpl_q.host <= cpl_slot.host;
        cpl_q.ring <= cpl_slot.ring;
        cpl_q.ticket <= cpl_slot.ticket;
        cpl_q.code <= cpl_slot.code;
        cpl_q.has_data <= cpl_slot.has_data;
        cpl_q.data <= cpl_slot.has_data ? cpl_slot.value : '0;
      end else if (ext_load) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= ext_cpl_i;
      end else if (cpl_ready_i) begin
        cpl_valid_q <= 1'b0;
      end
    end
  end

  assign alloc_valid_o = alloc_valid_q;
  assign alloc_tag_o = alloc_tag_q;
  assign end_valid_o = end_valid_q;
  assign end_tag_o = end_tag_q;
  assign end_quarantine_o = end_quar_out_q;
  assign result_valid_o = result_valid_q;
  assign result_node_o = result_node_q;
  assign result_timeout_o = result_tmo_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      case (slot_q[t].state)
        SlotWait: tag_view_o[t].state = TagWaiting;
        SlotQuar: tag_view_o[t].state = TagQuarantine;
        default:  tag_view_o[t].state = TagFree;
      endcase
      tag_view_o[t].bcast = slot_q[t].step == StepBcast;
      tag_view_o[t].node = slot_q[t].node;
      tag_view_o[t].host = slot_q[t].host;
      tag_view_o[t].op = pkt_op_of(slot_q[t].step, slot_q[t].op);
      tag_view_o[t].seq = slot_q[t].seq;
      tag_view_o[t].addr = slot_q[t].phase_addr;
    end
  end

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

  `MPSN_ASSERT(OnePhasePerPair, !pair_clash, clk_i, rst_ni)
  `MPSN_ASSERT(FreeNeverWaiting, !waiting_free, clk_i, rst_ni)
  `MPSN_ASSERT(AllocOnlyWhenEnded, alloc_valid_o |-> !live_q[alloc_tag_o], clk_i, rst_ni)
  `MPSN_ASSERT(EndOnlyWhenLive, end_valid_o |-> live_q[end_tag_o], clk_i, rst_ni)
  `MPSN_ASSERT(QuarantineNeverMatched,
               evt_valid_i && evt_slot.state == SlotQuar |-> !rx_final && !rx_unserved, clk_i,
               rst_ni)
  `MPSN_ASSERT(BusyCoversPhase,
               start_go && !start_bcast |-> busy[start_slot.host][start_slot.node], clk_i, rst_ni)
  `MPSN_ASSERT(
      AdmitToFreePair,
      admit_valid_i && admit_ready_o && !(admit_req_i.op inside {OpPoll, OpBroadcast}) |-> !busy[admit_req_i.host][admit_req_i.node],
      clk_i, rst_ni)
  `MPSN_ASSERT(
      SyncNotDuringStart,
      rx_final && fin_sync && start_go |-> evt_slot.host != start_slot.host || evt_slot.node != start_slot.node,
      clk_i, rst_ni)
  `MPSN_ASSERT(CplHeldUntilTaken, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o),
               clk_i, rst_ni)
  `MPSN_ASSERT(
      TakeOnlyPending,
      take_valid_i |-> slot_q[take_tag_i].state == SlotWait && slot_q[take_tag_i].tx_pending,
      clk_i, rst_ni)
  `MPSN_ASSERT(DeadlineOnWaiting, deadline_valid_i |-> live_q[deadline_tag_i], clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(OutputsKnown, {alloc_valid_o, end_valid_o, result_valid_o, cpl_valid_o},
                     clk_i, rst_ni)
`endif

endmodule
