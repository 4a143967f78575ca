// =============================================================================
// mpsn_engine_view.sv : tag view for the receiver match
// =============================================================================

module mpsn_engine_view
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t     [NumTags-1:0] slot_i,
    // verilator lint_on UNUSEDSIGNAL
    output tag_view_t [NumTags-1:0] tag_view_o
);

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      case (slot_i[t].state)
        SlotWait: tag_view_o[t].state = TagWaiting;
        SlotQuar: tag_view_o[t].state = TagQuarantine;
        default:  tag_view_o[t].state = TagFree;
      endcase
      tag_view_o[t].bcast = slot_i[t].step == StepBcast;
      tag_view_o[t].node = slot_i[t].node;
      tag_view_o[t].host = slot_i[t].host;
      tag_view_o[t].op = pkt_op_of(slot_i[t].step, slot_i[t].op);
      tag_view_o[t].seq = slot_i[t].seq;
      tag_view_o[t].addr = slot_i[t].phase_addr;
    end
  end

endmodule
