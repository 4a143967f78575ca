// =============================================================================
// mpsn_engine_update.sv : next state of the tag slots
// =============================================================================

module mpsn_engine_update
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input  slot_t [NumTags-1:0] slot_i,
    input  logic  [NumTags-1:0] cpl_pend_i,
    input  logic  [NumTags-1:0] end_pend_i,
    input  logic  [NumTags-1:0] end_quar_i,
    input  logic  [NumTags-1:0] res_pend_i,
    input  logic  [NumTags-1:0] res_tmo_i,
    output slot_t [NumTags-1:0] slot_o,
    output logic  [NumTags-1:0] cpl_pend_o,
    output logic  [NumTags-1:0] end_pend_o,
    output logic  [NumTags-1:0] end_quar_o,
    output logic  [NumTags-1:0] res_pend_o,
    output logic  [NumTags-1:0] res_tmo_o,

    // Transmission
    input logic take_valid_i,
    input tag_t take_tag_i,

    // Receiver events
    input logic      [  NumTags-1:0] final_hit_i,
    input logic      [  NumTags-1:0] unserved_hit_i,
    input logic      [  NumTags-1:0] ack_new_hit_i,
    input logic      [  NumTags-1:0] ack_bad_hit_i,
    input logic                      ack_done_i,
    input logic      [   CountW-1:0] ack_count_i,
    input logic                      fin_cont_i,
    input step_e                     fin_step_i,
    input word_t                     fin_value_i,
    input logic      [CasCountW-1:0] fin_cas_i,
    input cpl_code_e                 fin_code_i,
    input logic                      fin_has_data_i,

    // Deadlines and releases
    input logic [NumTags-1:0] dl_retransmit_hit_i,
    input logic [NumTags-1:0] dl_end_hit_i,
    input logic [NumTags-1:0] dl_again_hit_i,
    input logic release_valid_i,
    input tag_t release_tag_i,

    // Phase start
    input tag_t      start_tag_i,
    input logic      start_go_i,
    input logic      start_refuse_i,
    input step_e     start_step_i,
    input node_t     start_node_i,
    input seq_t      start_seq_i,
    input reg_addr_t start_addr_i,
    input cpl_code_e start_code_i,

    // Poll reads abandoned
    input logic [NumTags-1:0] abandon_hit_i,

    // Migration and admission
    input logic      migrate_i,
    input tag_t      move_tag_i,
    input tag_t      free_tag_i,
    input logic      admit_load_i,
    input logic      admit_i,
    input admit_e    admit_kind_i,
    // verilator lint_off UNUSEDSIGNAL
    input host_req_t admit_req_i,
    // verilator lint_on UNUSEDSIGNAL
    input cpl_code_e admit_code_i,
    input poll_t     admit_poll_i,
    input logic      admit_synced_i,
    input logic      hold_done_valid_i,
    input tag_t      hold_done_tag_i,

    // Notices taken
    input logic cpl_load_i,
    input tag_t cpl_tag_i,
    input logic end_load_i,
    input tag_t end_tag_i,
    input logic res_load_i,
    input tag_t res_tag_i
);

  slot_t [NumTags-1:0] slot_d;
  logic  [NumTags-1:0] cpl_pend_d;
  logic  [NumTags-1:0] end_pend_d;
  logic  [NumTags-1:0] end_quar_d;
  logic  [NumTags-1:0] res_pend_d;
  logic  [NumTags-1:0] res_tmo_d;

  always_comb begin
    slot_d = slot_i;
    cpl_pend_d = cpl_pend_i;
    end_pend_d = end_pend_i;
    end_quar_d = end_quar_i;
    res_pend_d = res_pend_i;
    res_tmo_d = res_tmo_i;

    for (int t = 0; t < NumTags; t++) begin
      logic                taking;
      logic                returned;
      logic [AttemptW-1:0] attempts;
      logic                quarantine;
      logic                was_sent;

      taking   = take_valid_i && take_tag_i == tag_t'(t);
      returned = unserved_hit_i[t];
      was_sent = slot_i[t].sent || taking;

      // transmission and returned requests
      attempts = slot_i[t].attempts;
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
      if (dl_retransmit_hit_i[t]) begin
        slot_d[t].tx_pending = 1'b1;
        slot_d[t].retry = 1'b1;
        slot_d[t].returned = 1'b0;
      end

      // final answer
      if (final_hit_i[t]) begin
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].step = fin_step_i;
        slot_d[t].value = fin_value_i;
        slot_d[t].cas_count = fin_cas_i;
        slot_d[t].code = fin_code_i;
        slot_d[t].has_data = fin_has_data_i;
        slot_d[t].cont = fin_cont_i && quarantine;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = quarantine;
        res_pend_d[t] = 1'b1;
        res_tmo_d[t] = 1'b0;
        if (quarantine) begin
          slot_d[t].state = SlotQuar;
        end else if (fin_cont_i) begin
          slot_d[t].state = SlotNext;
        end else begin
          slot_d[t].state = SlotFree;
        end
        if (!fin_cont_i && slot_i[t].op != OpPoll) begin
          cpl_pend_d[t] = 1'b1;
        end
      end

      // last deadline without a final answer, or a broadcast's sync op that
      // is sent again on a new phase
      if (dl_again_hit_i[t]) begin
        slot_d[t].state = SlotQuar;
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].cont = 1'b1;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = 1'b1;
        res_pend_d[t] = 1'b1;
        res_tmo_d[t] = 1'b1;
      end else if (dl_end_hit_i[t]) begin
        slot_d[t].state = SlotQuar;
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].cont = 1'b0;
        slot_d[t].code = (was_sent && slot_i[t].op != OpBroadcast) ? CplTimeout : CplNotSent;
        slot_d[t].has_data = 1'b0;
        cpl_pend_d[t] = slot_i[t].op != OpPoll;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = 1'b1;
        res_pend_d[t] = was_sent && slot_i[t].step != StepBcast;
        if (slot_i[t].step == StepBcast) begin
          slot_d[t].code = (slot_i[t].acks >= slot_i[t].wanted) ? CplOk : CplPartial;
          slot_d[t].has_data = 1'b1;
          slot_d[t].value = word_t'(slot_i[t].acks);
        end
        res_tmo_d[t] = 1'b1;
      end

      // quarantine over
      if (release_valid_i && release_tag_i == tag_t'(t) && slot_i[t].state == SlotQuar) begin
        slot_d[t].state = slot_i[t].cont ? SlotNext : SlotFree;
        slot_d[t].cont  = 1'b0;
      end

      // phase start, or the checks of allocation failing for a continuation
      if (start_tag_i == tag_t'(t)) begin
        if (start_go_i) begin
          slot_d[t].state = SlotWait;
          slot_d[t].tx_pending = 1'b1;
          slot_d[t].sent = 1'b0;
          slot_d[t].retry = 1'b0;
          slot_d[t].returned = 1'b0;
          slot_d[t].attempts = '0;
          slot_d[t].step = start_step_i;
          slot_d[t].node = start_node_i;
          slot_d[t].acks = '0;
          slot_d[t].seq = start_seq_i;
          slot_d[t].phase_addr = start_addr_i;
        end else if (start_refuse_i) begin
          slot_d[t].state = SlotFree;
          slot_d[t].code = start_code_i;
          slot_d[t].has_data = 1'b0;
          cpl_pend_d[t] = slot_i[t].op != OpPoll;
        end
      end

      // acknowledgement with another code, the broadcast ends at once
      if (ack_bad_hit_i[t]) begin
        slot_d[t].state = SlotQuar;
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].code = CplPartial;
        slot_d[t].has_data = 1'b1;
        slot_d[t].value = word_t'(slot_i[t].acks);
        cpl_pend_d[t] = 1'b1;
        end_pend_d[t] = 1'b1;
        end_quar_d[t] = 1'b1;
      end

      // acknowledgement counted, the last expected one ends the broadcast
      if (ack_new_hit_i[t]) begin
        slot_d[t].acks = ack_count_i;
        if (ack_done_i) begin
          slot_d[t].state = SlotQuar;
          slot_d[t].tx_pending = 1'b0;
          slot_d[t].code = CplOk;
          slot_d[t].has_data = 1'b1;
          slot_d[t].value = word_t'(ack_count_i);
          cpl_pend_d[t] = 1'b1;
          end_pend_d[t] = 1'b1;
          end_quar_d[t] = 1'b1;
        end
      end

      // poll read abandoned at its timeout
      if (abandon_hit_i[t]) begin
        slot_d[t].tx_pending = 1'b0;
        slot_d[t].cont = 1'b0;
        case (slot_i[t].state)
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

      // Admission. The request is written into the free tag whether or not it
      // is admitted, because nothing reads a free tag without a notice. Only
      // the state and the notice wait for the late admission decision, and a
      // move below takes the tag instead.
      if (admit_load_i && free_tag_i == tag_t'(t)) begin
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
        if (admit_kind_i == AdmitPhase && admit_synced_i) begin
          slot_d[t].step = StepMain;
        end
        if (admit_i) begin
          case (admit_kind_i)
            AdmitPhase: slot_d[t].state = SlotNext;
            AdmitHold:  slot_d[t].state = SlotHold;
            default: begin
              slot_d[t].state = SlotFree;
              cpl_pend_d[t]   = 1'b1;
            end
          endcase
        end
      end

      // continuation moving off a quarantined tag
      if (migrate_i && move_tag_i == tag_t'(t)) begin
        slot_d[t].cont = 1'b0;
      end
      if (migrate_i && free_tag_i == tag_t'(t)) begin
        slot_d[t] = slot_i[move_tag_i];
        slot_d[t].state = SlotNext;
        slot_d[t].cont = 1'b0;
      end

      // reserve granted
      if (hold_done_valid_i && hold_done_tag_i == tag_t'(t)) begin
        slot_d[t].state = SlotFree;
        slot_d[t].code = CplOk;
        slot_d[t].has_data = 1'b0;
        cpl_pend_d[t] = 1'b1;
      end

      // notices taken
      if (cpl_load_i && cpl_tag_i == tag_t'(t)) begin
        cpl_pend_d[t] = 1'b0;
      end
      if (end_load_i && end_tag_i == tag_t'(t)) begin
        end_pend_d[t] = 1'b0;
      end
      if (res_load_i && res_tag_i == tag_t'(t)) begin
        res_pend_d[t] = 1'b0;
      end
    end
  end

  assign slot_o     = slot_d;
  assign cpl_pend_o = cpl_pend_d;
  assign end_pend_o = end_pend_d;
  assign end_quar_o = end_quar_d;
  assign res_pend_o = res_pend_d;
  assign res_tmo_o  = res_tmo_d;

endmodule
