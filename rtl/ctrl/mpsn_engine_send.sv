// =============================================================================
// mpsn_engine_send.sv : packet selection for the transmitter
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_send
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  slot_t [NumTags-1:0] slot_i,
    input  logic                start_valid_i,
    input  tag_t                start_tag_i,
    output logic                pkt_valid_o,
    output pkt_t                pkt_o,
    input  logic                pkt_ready_i,
    output logic                take_valid_o,
    output tag_t                take_tag_o,
    output logic                retransmit_o
);

  // ===========================================================================
  // Allocation order
  // ===========================================================================

  // older_q[i][j] is set when tag i was allocated before tag j
  logic [NumTags-1:0][NumTags-1:0] older_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (start_valid_i) begin
      for (int j = 0; j < NumTags; j++) begin
        older_q[start_tag_i][j] <= 1'b0;
        if (tag_t'(j) != start_tag_i) begin
          older_q[j][start_tag_i] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic [NumTags-1:0] pending;
  logic [NumTags-1:0] retransmit;
  logic [NumTags-1:0] first;
  logic [NumTags-1:0] poll_read;
  logic [NumTags-1:0] members;
  logic [NumTags-1:0] oldest;

  // A request that came back unserved is sent again behind new phases. Sent
  // ahead of them, a few requests to an absent node would take every slot.
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      pending[t] = slot_i[t].state == SlotWait && slot_i[t].tx_pending;
      retransmit[t] = pending[t] && slot_i[t].retry && !slot_i[t].returned;
      first[t] = pending[t] && !slot_i[t].retry && !slot_i[t].returned;
      poll_read[t] = first[t] && slot_i[t].op == OpPoll && slot_i[t].step == StepMain;
    end
    if (|retransmit) begin
      members = retransmit;
    end else if (|poll_read) begin
      members = poll_read;
    end else if (|first) begin
      members = first;
    end else begin
      members = pending;
    end
    for (int i = 0; i < NumTags; i++) begin
      oldest[i] = members[i];
      for (int j = 0; j < NumTags; j++) begin
        if (members[j] && older_q[j][i]) begin
          oldest[i] = 1'b0;
        end
      end
    end
  end

  tag_t pick;
  logic pick_valid;

  always_comb begin
    pick = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (oldest[t]) begin
        pick = tag_t'(t);
      end
    end
  end

  assign pick_valid = |members;

  // The pick is registered, and the packet is built from the slot of the
  // picked tag in the next cycle
  logic pick_valid_q;
  tag_t pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
    end else begin
      pick_valid_q <= pick_valid;
      pick_q <= pick;
    end
  end

  // ===========================================================================
  // Packet build
  // ===========================================================================

  // The packet takes its header and payload fields from the slot
  // verilator lint_off UNUSEDSIGNAL
  slot_t        slot;
  // verilator lint_on UNUSEDSIGNAL
  req_payload_t payload;
  hdr_t         hdr;

  assign slot = slot_i[pick_q];

  always_comb begin
    hdr.kind = (slot.step == StepBcast) ? KindBroadcast : KindRequest;
    hdr.node = slot.node;
    hdr.tag = pick_q;
    hdr.host = slot.host;
    hdr.op = pkt_op_of(slot.step, slot.op);
    hdr.retry = slot.retry;
    hdr.seq = slot.seq;
    hdr.addr = slot.phase_addr;

    payload = '0;
    case (hdr.op)
      PktWrite: payload.word0 = slot.data;
      PktCas: begin
        payload.word0 = slot.value;
        payload.word1 = merge_of(slot.value, slot.data, slot.mask);
      end
      default:  payload = '0;
    endcase
  end

  // ===========================================================================
  // Offer
  // ===========================================================================

  // The offer is built from the table one cycle old, so it is withdrawn when
  // its tag stopped waiting for a transmission in the meantime. A tag cannot
  // end its phase and start another within that cycle.
  logic offer_valid_q;
  tag_t offer_tag_q;
  pkt_t offer_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_tag_q   <= '0;
      offer_pkt_q   <= '0;
    end else begin
      offer_valid_q <= pick_valid_q && pending[pick_q];
      offer_tag_q <= pick_q;
      offer_pkt_q.hdr <= hdr;
      offer_pkt_q.payload <= payload;
    end
  end

  assign pkt_valid_o = offer_valid_q && pending[offer_tag_q];
  assign pkt_o = offer_pkt_q;
  assign take_valid_o = pkt_valid_o && pkt_ready_i;
  assign take_tag_o = offer_tag_q;
  assign retransmit_o = take_valid_o && offer_pkt_q.hdr.retry;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_offer_is_request, pkt_valid_o |-> pkt_o.hdr.kind inside {KindRequest, KindBroadcast},
               clk_i, rst_ni)
  `MPSN_ASSERT(a_offer_tag_matches, pkt_valid_o |-> pkt_o.hdr.tag == offer_tag_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_oldest, $onehot0(oldest), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_offer_known, pkt_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_ready_known, pkt_ready_i, clk_i, rst_ni)

endmodule
