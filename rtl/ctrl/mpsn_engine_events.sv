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
    input slot_t [  NumTags-1:0] slot_i,
    input logic  [  NumTags-1:0] abandon_hit_i,
    input logic  [ NumNodes-1:0] map_i,
    input logic                  take_valid_i,
    input tag_t                  take_tag_i,

    // Receiver
    input  logic    evt_valid_i,
    input  rx_evt_t evt_i,
    output tag_t    evt_tag_o,
    output logic    rx_final_o,
    output logic    rx_unserved_o,
    output logic    ack_new_o,
    output logic    ack_done_o,
    output logic    ack_bad_o,
    output logic [CountW-1:0] ack_count_o,
    output logic    stale_o,
    output logic    duplicate_o,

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
    input  logic deadline_valid_i,
    input  tag_t deadline_tag_i,
    input  logic deadline_last_i,
    output logic dl_retransmit_o,
    output logic dl_end_o,
    output logic dl_was_sent_o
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

  slot_t                     evt_slot;
  slot_t                     dl_slot;
  sync_record_t              fin_record;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Receiver events
  // ===========================================================================

  tag_t                      evt_tag;
  logic                      evt_match;
  logic                      rx_final;
  logic                      rx_unserved;
  logic                      ack_match;
  logic                      ack_ok;
  logic                      ack_new;
  logic                      ack_done;
  logic                      ack_bad;
  logic                      ack_repeat;
  logic                      returned_bcast;
  logic         [CountW-1:0] ack_count;

  assign evt_tag = evt_i.hdr.tag;
  assign evt_slot = slot_i[evt_tag];

  assign evt_match = evt_slot.state == SlotWait && !abandon_hit_i[evt_tag] &&
      evt_slot.step != StepBcast && hdr_matches(
      evt_i.hdr, evt_slot
  );
  assign rx_final = evt_valid_i && evt_i.kind == RxFinal && evt_match;
  assign rx_unserved = evt_valid_i && evt_i.kind == RxUnserved && evt_match;

  // Only OK acknowledgements are counted, each node once. Any other code ends
  // the broadcast at once.
  assign ack_match = evt_valid_i && evt_i.kind == RxAck && evt_slot.state == SlotWait &&
      evt_slot.step == StepBcast && ack_matches(
      evt_i.hdr, evt_slot
  );
  assign ack_ok = ack_match && evt_i.status.code == NodeOk;
  assign ack_bad = ack_match && evt_i.status.code != NodeOk;
  assign ack_repeat = ack_ok && map_i[evt_i.hdr.node];
  assign ack_new = ack_ok && !map_i[evt_i.hdr.node];
  assign ack_count = evt_slot.acks + 1'b1;
  assign ack_done = ack_new && ack_count >= evt_slot.wanted;
  assign returned_bcast = evt_valid_i && evt_i.kind == RxBroadcast;

  assign duplicate_o = (evt_valid_i && !evt_match && evt_i.kind == RxFinal &&
                        evt_slot.state == SlotQuar && hdr_matches(
      evt_i.hdr, evt_slot
  )) || ack_repeat;
  assign stale_o = evt_valid_i && !rx_final && !rx_unserved && !ack_new && !ack_bad &&
      !returned_bcast && !duplicate_o;

  assign evt_tag_o = evt_tag;
  assign rx_final_o = rx_final;
  assign rx_unserved_o = rx_unserved;
  assign ack_new_o = ack_new;
  assign ack_done_o = ack_done;
  assign ack_bad_o = ack_bad;
  assign ack_count_o = ack_count;

  // ===========================================================================
  // Outcome of a final answer
  // ===========================================================================

  node_code_e               fin_node_code;
  logic       [CasCountW:0] cas_sent;
  logic       [CasCountW:0] cas_limit;

  assign fin_node_code = evt_i.status.code;
  assign fin_record = sync_record_t'(evt_i.data);
  assign fin_seq_o = fin_record.seq;
  assign cas_sent = {1'b0, evt_slot.cas_count} + 1'b1;
  assign cas_limit = (rmw_limit_i == '0) ? (CasCountW + 1)'(1) : {1'b0, rmw_limit_i};

  always_comb begin
    fin_cont_o = 1'b0;
    fin_step_o = evt_slot.step;
    fin_value_o = evt_slot.value;
    fin_cas_o = evt_slot.cas_count;
    fin_code_o = cpl_of(fin_node_code);
    fin_has_data_o = 1'b0;
    fin_sync_o = 1'b0;

    case (evt_slot.step)
      StepSync: begin
        if (fin_node_code == NodeOk) begin
          fin_cont_o = 1'b1;
          fin_step_o = StepMain;
          fin_sync_o = 1'b1;
        end
      end
      StepMain: begin
        if (fin_node_code == NodeOk) begin
          if (evt_slot.op == OpRmw) begin
            fin_cont_o  = 1'b1;
            fin_step_o  = StepCas;
            fin_value_o = evt_i.data;
            fin_cas_o   = '0;
          end else if (evt_slot.op inside {OpRead, OpPoll}) begin
            fin_has_data_o = 1'b1;
            fin_value_o = evt_i.data;
          end
        end
      end
      default: begin
        if (fin_node_code == NodeOk) begin
          fin_has_data_o = 1'b1;
          fin_value_o = merge_of(evt_slot.value, evt_slot.data, evt_slot.mask);
        end else if (fin_node_code == NodeCasMismatch && cas_sent < cas_limit) begin
          fin_cont_o  = 1'b1;
          fin_value_o = evt_i.data;
          fin_cas_o   = cas_sent[CasCountW-1:0];
        end
      end
    endcase
  end

  assign fin_unsync_o = rx_final && fin_node_code == NodeNoRecord;

  // ===========================================================================
  // Deadlines
  // ===========================================================================

  logic dl_live;
  logic dl_taking;

  assign dl_slot = slot_i[deadline_tag_i];
  assign dl_live = deadline_valid_i && dl_slot.state == SlotWait &&
      !abandon_hit_i[deadline_tag_i] &&
      !((rx_final || ack_done || ack_bad) && evt_tag == deadline_tag_i);
  assign dl_taking = take_valid_i && take_tag_i == deadline_tag_i;
  assign dl_was_sent_o = dl_slot.sent || dl_taking;
  assign dl_retransmit_o = dl_live && !deadline_last_i && dl_slot.sent && !dl_taking;
  assign dl_end_o = dl_live && deadline_last_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(OneAnswerKind, $onehot0({rx_final, rx_unserved, ack_new, ack_bad, ack_repeat}),
               clk_i, rst_ni)
  `MPSN_ASSERT(AckNeverFinal, ack_match |-> !evt_match, clk_i, rst_ni)

endmodule
