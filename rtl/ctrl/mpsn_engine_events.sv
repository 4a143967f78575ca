// =============================================================================
// mpsn_engine_events.sv : answers and deadlines decoded against the tags
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_events
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic  [CasCountW-1:0] rmw_limit_i,
    input logic  [    MissW-1:0] fail_limit_i,
    input logic  [    MissW-1:0] misses_i,
    input slot_t [  NumTags-1:0] slot_i,
    input logic  [  NumTags-1:0] abandon_hit_i,
    input logic  [ NumNodes-1:0] map_i,
    input logic                  take_valid_i,
    input tag_t                  take_tag_i,

    // Receiver
    input  logic                  evt_valid_i,
    input  rx_evt_t               evt_i,
    output tag_t                  evt_tag_o,
    output slot_t                 evt_slot_o,
    output node_t                 evt_node_o,
    output logic                  rx_final_o,
    output logic                  rx_unserved_o,
    output logic                  ack_new_o,
    output logic                  ack_done_o,
    output logic                  ack_bad_o,
    output logic    [ CountW-1:0] ack_count_o,
    output logic    [NumTags-1:0] final_hit_o,
    output logic    [NumTags-1:0] unserved_hit_o,
    output logic    [NumTags-1:0] ack_new_hit_o,
    output logic    [NumTags-1:0] ack_bad_hit_o,
    output logic                  stale_o,
    output logic                  duplicate_o,

    // Outcome of a final answer
    output logic                      fin_cont_o,
    output step_e                     fin_step_o,
    output word_t                     fin_value_o,
    output logic      [CasCountW-1:0] fin_cas_o,
    output cpl_code_e                 fin_code_o,
    output logic                      fin_has_data_o,
    output logic                      fin_sync_o,
    output logic                      fin_unsync_o,
    output seq_t                      fin_seq_o,

    // Deadlines
    input  logic               deadline_valid_i,
    input  tag_t               deadline_tag_i,
    input  logic               deadline_last_i,
    output logic               dl_end_o,
    output logic               dl_was_sent_o,
    output logic [NumTags-1:0] dl_retransmit_hit_o,
    output logic [NumTags-1:0] dl_end_hit_o,
    output logic [NumTags-1:0] dl_again_hit_o
);

  // Headers and slots are read one field group at a time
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

  slot_t                        read_slot;
  slot_t                        dl_slot;
  sync_record_t                 read_record;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Match stage
  // ===========================================================================

  // The event is matched against its tag here and applied in the next cycle,
  // after its tag state is checked again. A tag that waits or is quarantined
  // in both cycles still holds the same phase, because a start needs a next
  // tag, and events come at least a packet apart, so the outcome computed
  // here from the slot still holds when it is applied.
  logic                         read_live;
  logic                         read_match;
  logic                         read_ack_match;
  node_code_e                   read_code;
  logic         [  CasCountW:0] cas_sent;
  logic         [  CasCountW:0] cas_limit;
  logic                         fin_cont;
  step_e                        fin_step;
  word_t                        fin_value;
  logic         [CasCountW-1:0] fin_cas;
  logic                         fin_has_data;
  logic                         fin_sync;

  assign read_slot = slot_i[evt_i.hdr.tag];
  assign read_live = read_slot.state inside {SlotWait, SlotQuar};
  assign read_match = read_live && read_slot.step != StepBcast && hdr_matches(evt_i.hdr, read_slot);
  assign read_ack_match = read_live && read_slot.step == StepBcast && ack_matches(
      evt_i.hdr, read_slot
  );
  assign read_code = evt_i.status.code;
  assign read_record = sync_record_t'(evt_i.data);
  assign cas_sent = {1'b0, read_slot.cas_count} + 1'b1;
  assign cas_limit = (rmw_limit_i == '0) ? (CasCountW + 1)'(1) : {1'b0, rmw_limit_i};

  always_comb begin
    fin_cont = 1'b0;
    fin_step = read_slot.step;
    fin_value = read_slot.value;
    fin_cas = read_slot.cas_count;
    fin_has_data = 1'b0;
    fin_sync = 1'b0;

    case (read_slot.step)
      StepSync: begin
        if (read_code == NodeOk) begin
          fin_cont = 1'b1;
          fin_step = StepMain;
          fin_sync = 1'b1;
        end
      end
      StepMain: begin
        if (read_code == NodeOk) begin
          if (read_slot.op == OpRmw) begin
            fin_cont  = 1'b1;
            fin_step  = StepCas;
            fin_value = evt_i.data;
            fin_cas   = '0;
          end else if (read_slot.op inside {OpRead, OpPoll}) begin
            fin_has_data = 1'b1;
            fin_value = evt_i.data;
          end
        end
      end
      default: begin
        if (read_code == NodeOk) begin
          fin_has_data = 1'b1;
          fin_value = merge_of(read_slot.value, read_slot.data, read_slot.mask);
        end else if (read_code == NodeCasMismatch && cas_sent < cas_limit) begin
          fin_cont  = 1'b1;
          fin_value = evt_i.data;
          fin_cas   = cas_sent[CasCountW-1:0];
        end
      end
    endcase
  end

  logic                       evt_valid_q;
  rx_kind_e                   evt_kind_q;
  tag_t                       evt_tag_q;
  node_t                      evt_node_q;
  node_code_e                 evt_code_q;
  slot_t                      evt_slot_q;
  logic                       match_q;
  logic                       ack_match_q;
  logic       [   CountW-1:0] ack_count_q;
  logic                       ack_full_q;
  logic                       fin_cont_q;
  step_e                      fin_step_q;
  word_t                      fin_value_q;
  logic       [CasCountW-1:0] fin_cas_q;
  logic                       fin_has_data_q;
  logic                       fin_sync_q;
  seq_t                       fin_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= evt_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_kind_q     <= RxFinal;
      evt_tag_q      <= '0;
      evt_node_q     <= '0;
      evt_code_q     <= NodeOk;
      evt_slot_q     <= '0;
      match_q        <= 1'b0;
      ack_match_q    <= 1'b0;
      ack_count_q    <= '0;
      ack_full_q     <= 1'b0;
      fin_cont_q     <= 1'b0;
      fin_step_q     <= StepSync;
      fin_value_q    <= '0;
      fin_cas_q      <= '0;
      fin_has_data_q <= 1'b0;
      fin_sync_q     <= 1'b0;
      fin_seq_q      <= '0;
    end else if (evt_valid_i) begin
      evt_kind_q     <= evt_i.kind;
      evt_tag_q      <= evt_i.hdr.tag;
      evt_node_q     <= evt_i.hdr.node;
      evt_code_q     <= read_code;
      evt_slot_q     <= read_slot;
      match_q        <= read_match;
      ack_match_q    <= read_ack_match;
      ack_count_q    <= read_slot.acks + 1'b1;
      ack_full_q     <= read_slot.acks + 1'b1 >= read_slot.wanted;
      fin_cont_q     <= fin_cont;
      fin_step_q     <= fin_step;
      fin_value_q    <= fin_value;
      fin_cas_q      <= fin_cas;
      fin_has_data_q <= fin_has_data;
      fin_sync_q     <= fin_sync;
      fin_seq_q      <= read_record.seq;
    end
  end

  // ===========================================================================
  // Apply stage
  // ===========================================================================

  logic [NumTags-1:0] evt_waiting;
  logic [NumTags-1:0] final_hit;
  logic [NumTags-1:0] unserved_hit;
  logic [NumTags-1:0] ack_hit;
  logic               rx_final;
  logic               rx_unserved;
  logic               ack_match;
  logic               ack_ok;
  logic               ack_seen;
  logic               ack_new;
  logic               ack_done;
  logic               ack_bad;
  logic               ack_repeat;
  logic               returned_bcast;

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      evt_waiting[t] = evt_valid_q && evt_tag_q == tag_t'(t) && slot_i[t].state == SlotWait;
      final_hit[t] = evt_waiting[t] && evt_kind_q == RxFinal && match_q && !abandon_hit_i[t];
      unserved_hit[t] = evt_waiting[t] && evt_kind_q == RxUnserved && match_q && !abandon_hit_i[t];
      ack_hit[t] = evt_waiting[t] && evt_kind_q == RxAck && ack_match_q;
    end
  end

  assign rx_final = |final_hit;
  assign rx_unserved = |unserved_hit;
  assign ack_match = |ack_hit;

  // Only OK acknowledgements are counted, each node once. Any other code ends
  // the broadcast at once.
  assign ack_ok = evt_code_q == NodeOk;
  assign ack_seen = map_i[evt_node_q];
  assign ack_bad = ack_match && !ack_ok;
  assign ack_repeat = ack_match && ack_ok && ack_seen;
  assign ack_new = ack_match && ack_ok && !ack_seen;
  assign ack_done = ack_new && ack_full_q;
  assign returned_bcast = evt_valid_q && evt_kind_q == RxBroadcast;

  assign duplicate_o = (evt_valid_q && evt_kind_q == RxFinal && match_q &&
                        slot_i[evt_tag_q].state == SlotQuar) || ack_repeat;
  assign stale_o = evt_valid_q && !rx_final && !rx_unserved && !ack_new && !ack_bad &&
      !returned_bcast && !duplicate_o;

  assign evt_tag_o = evt_tag_q;
  assign evt_slot_o = evt_slot_q;
  assign evt_node_o = evt_node_q;
  assign rx_final_o = rx_final;
  assign rx_unserved_o = rx_unserved;
  assign ack_new_o = ack_new;
  assign ack_done_o = ack_done;
  assign ack_bad_o = ack_bad;
  assign ack_count_o = ack_count_q;
  assign final_hit_o = final_hit;
  assign unserved_hit_o = unserved_hit;
  assign ack_new_hit_o = ack_ok && !ack_seen ? ack_hit : '0;
  assign ack_bad_hit_o = !ack_ok ? ack_hit : '0;

  assign fin_cont_o = fin_cont_q;
  assign fin_step_o = fin_step_q;
  assign fin_value_o = fin_value_q;
  assign fin_cas_o = fin_cas_q;
  assign fin_code_o = cpl_of(evt_code_q);
  assign fin_has_data_o = fin_has_data_q;
  assign fin_sync_o = fin_sync_q;
  assign fin_unsync_o = rx_final && evt_code_q == NodeNoRecord;
  assign fin_seq_o = fin_seq_q;

  // ===========================================================================
  // Deadlines
  // ===========================================================================

  logic dl_live;
  logic dl_taking;
  logic evt_ends;

  // An answer that ends the phase wins over its last deadline. The tag state
  // checks of the answer are those of the deadline, so they are not repeated.
  assign evt_ends = evt_valid_q && ((evt_kind_q == RxFinal && match_q) ||
                                    (evt_kind_q == RxAck && ack_match_q &&
                                     (!ack_ok || (!ack_seen && ack_full_q))));

  assign dl_slot = slot_i[deadline_tag_i];
  assign dl_live = deadline_valid_i && dl_slot.state == SlotWait &&
      !abandon_hit_i[deadline_tag_i] && !(evt_ends && evt_tag_q == deadline_tag_i);
  assign dl_taking = take_valid_i && take_tag_i == deadline_tag_i;
  assign dl_was_sent_o = dl_slot.sent || dl_taking;
  assign dl_end_o = dl_live && deadline_last_i;

  // A broadcast whose sync op went unanswered syncs the node again, until
  // FAIL_LIMIT such phases in a row have passed
  logic again_room;

  assign again_room = misses_i < fail_limit_i;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic again_of(slot_t slot, logic taking);
    return slot.op == OpBroadcast && slot.step == StepSync && (slot.sent || taking);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The table takes the deadline per tag, so the tag select stays off the
  // path into the slots
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      logic live;
      logic taking;
      live = deadline_valid_i && deadline_tag_i == tag_t'(t) && slot_i[t].state == SlotWait &&
          !abandon_hit_i[t] && !(evt_ends && evt_tag_q == tag_t'(t));
      taking = take_valid_i && take_tag_i == tag_t'(t);
      dl_retransmit_hit_o[t] = live && !deadline_last_i && slot_i[t].sent && !taking;
      dl_end_hit_o[t] = live && deadline_last_i;
      dl_again_hit_o[t] = dl_end_hit_o[t] && again_room && again_of(slot_i[t], taking);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_one_answer_kind, $onehot0({rx_final, rx_unserved, ack_new, ack_bad, ack_repeat}),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_ack_never_final, ack_match |-> !rx_final && !rx_unserved, clk_i, rst_ni)
  `MPSN_ASSERT(a_events_apart, evt_valid_i |=> !evt_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT(
      a_applied_slot_kept,
      rx_final || rx_unserved || ack_match |-> slot_i[evt_tag_q].seq == evt_slot_q.seq && slot_i[evt_tag_q].step == evt_slot_q.step,
      clk_i, rst_ni)

endmodule
