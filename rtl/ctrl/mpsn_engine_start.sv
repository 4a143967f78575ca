// =============================================================================
// mpsn_engine_start.sv : phase start pick and pair lookups
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_start
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    input slot_t [ NumTags-1:0] slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic  [ NumTags-1:0] next_tags_i,
    input logic                 ring_up_i,
    input logic                 ring_down_i,
    input logic  [NumNodes-1:0] failed_i,
    input logic  [NumHosts-1:0] sync_any_i,
    input node_t [NumHosts-1:0] sync_node_i,
    input logic                 sync_stale_i,

    // Pair lookup
    output host_t lookup_host_o,
    output node_t lookup_node_o,
    input  seq_t  lookup_seq_i,
    input  seq_t  lookup_bseq_i,

    // Registered decision
    output logic      go_o,
    output logic      refuse_o,
    output tag_t      tag_o,
    output host_t     host_o,
    output node_t     node_o,
    output step_e     step_o,
    output seq_t      seq_o,
    output seq_t      pair_seq_o,
    output seq_t      bseq_o,
    output reg_addr_t phase_addr_o,
    output cpl_code_e refuse_code_o
);

  // ===========================================================================
  // Stage one, tag pick
  // ===========================================================================

  // The fields that the checks and lookups read are taken with the pick. A
  // tag keeps them while it waits for its start, so they hold as long as the
  // tag is still a candidate.
  typedef struct packed {
    logic      bcast;
    step_e     step;
    host_t     host;
    node_t     node;
    node_t     group;
    reg_addr_t addr;
  } pick_slot_t;

  logic       [TagW:0] pick_q;
  logic       [TagW:0] pick_d;
  pick_slot_t          pick_slot_q;
  pick_slot_t          pick_slot_d;
  logic                pick_valid;
  tag_t                pick_tag;

  always_comb begin
    pick_d = '0;
    for (int t = NumTags - 1; t >= 0; t--) begin
      if (next_tags_i[t]) begin
        pick_d = {1'b1, tag_t'(t)};
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  function automatic pick_slot_t fields_of(slot_t slot);
    pick_slot_t fields;
    fields.bcast = slot.op == OpBroadcast;
    fields.step  = slot.step;
    fields.host  = slot.host;
    fields.node  = slot.node;
    fields.group = slot.group;
    fields.addr  = slot.addr;
    return fields;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign pick_slot_d = fields_of(slot_i[pick_d[TagW-1:0]]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q      <= '0;
      pick_slot_q <= '0;
    end else begin
      pick_q      <= pick_d;
      pick_slot_q <= pick_slot_d;
    end
  end

  // The pick is one cycle old, so it is checked again against the candidates
  assign pick_tag   = pick_q[TagW-1:0];
  assign pick_valid = pick_q[TagW] && next_tags_i[pick_tag];

  // ===========================================================================
  // Stage two, checks and lookups
  // ===========================================================================

  logic bcast;
  step_e step;
  node_t node;
  logic down;
  logic fail;
  logic go;

  logic [HostSlots-1:0] sync_any;
  node_t [HostSlots-1:0] sync_node;

  assign sync_any = HostSlots'(sync_any_i);
  assign sync_node = {($bits(node_t) * HostSlots)'(sync_node_i)};
  assign bcast = pick_slot_q.bcast;

  // A broadcast first syncs every node of the ring that is neither synced for
  // its host nor failed, one node per phase
  assign step = !bcast ? pick_slot_q.step : sync_any[pick_slot_q.host] ? StepSync : StepBcast;
  assign node = !bcast ? pick_slot_q.node :
      sync_any[pick_slot_q.host] ? sync_node[pick_slot_q.host] : pick_slot_q.group;
  assign down = pick_valid && ring_down_i;
  assign fail = pick_valid && !ring_down_i && ring_up_i && !bcast && failed_i[pick_slot_q.node];
  assign go = pick_valid && !ring_down_i && ring_up_i && !fail && !(bcast && sync_stale_i);

  assign lookup_host_o = pick_slot_q.host;
  assign lookup_node_o = node;

  // The numbers are registered as looked up and combined after the register,
  // because the pair lookup ends late in the cycle
  reg_addr_t addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_o          <= 1'b0;
      refuse_o      <= 1'b0;
      tag_o         <= '0;
      host_o        <= '0;
      node_o        <= '0;
      step_o        <= StepSync;
      pair_seq_o    <= '0;
      bseq_o        <= '0;
      addr_q        <= '0;
      refuse_code_o <= CplOk;
    end else begin
      go_o          <= go;
      refuse_o      <= down || fail;
      tag_o         <= pick_tag;
      host_o        <= pick_slot_q.host;
      node_o        <= node;
      step_o        <= step;
      pair_seq_o    <= lookup_seq_i;
      bseq_o        <= lookup_bseq_i;
      addr_q        <= pick_slot_q.addr;
      refuse_code_o <= down ? CplRingDown : CplNodeFailed;
    end
  end

  // Phase number and address
  always_comb begin
    case (step_o)
      StepSync: begin
        seq_o = pair_seq_o;
        phase_addr_o = reg_addr_t'(bseq_o);
      end
      StepBcast: begin
        seq_o = bseq_o + 1'b1;
        phase_addr_o = addr_q;
      end
      default: begin
        seq_o = pair_seq_o + 1'b1;
        phase_addr_o = addr_q;
      end
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_go_or_refuse, !(go_o && refuse_o), clk_i, rst_ni)
  `MPSN_ASSERT(a_pick_is_next, pick_valid |-> slot_i[pick_tag].state == SlotNext, clk_i, rst_ni)
  `MPSN_ASSERT(a_pick_fields_held, pick_valid |-> pick_slot_q == fields_of(slot_i[pick_tag]), clk_i,
               rst_ni)
  `MPSN_ASSERT_KNOWN(a_go_known, {go_o, refuse_o}, clk_i, rst_ni)

endmodule
