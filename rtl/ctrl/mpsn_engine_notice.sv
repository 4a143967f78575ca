// =============================================================================
// mpsn_engine_notice.sv : completion and recovery notices of the tags
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_engine_notice
  import mpsn_pkg::*;
  import mpsn_engine_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input slot_t [NumTags-1:0] slot_i,
    input logic  [NumTags-1:0] cpl_pend_i,
    input logic  [NumTags-1:0] end_pend_i,
    input logic  [NumTags-1:0] end_quar_i,
    input logic  [NumTags-1:0] res_pend_i,
    input logic  [NumTags-1:0] res_tmo_i,

    // Picks taken by the table
    output logic cpl_load_o,
    output tag_t cpl_tag_o,
    output logic end_load_o,
    output tag_t end_tag_o,
    output logic res_load_o,
    output tag_t res_tag_o,

    // Pair release
    output logic  release_valid_o,
    output host_t release_host_o,
    output node_t release_node_o,

    // Completion
    output logic      cpl_valid_o,
    output host_cpl_t cpl_o,
    input  logic      cpl_ready_i,
    input  logic      ext_cpl_valid_i,
    input  host_cpl_t ext_cpl_i,
    output logic      ext_cpl_taken_o,

    // Recovery manager
    output logic  end_valid_o,
    output tag_t  end_tag_out_o,
    output logic  end_quarantine_o,
    output logic  result_valid_o,
    output node_t result_node_o,
    output logic  result_timeout_o
);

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
  // Picks
  // ===========================================================================

  logic      [TagW:0] cpl_pick;
  logic      [TagW:0] end_pick;
  logic      [TagW:0] res_pick;
  // verilator lint_off UNUSEDSIGNAL
  slot_t              cpl_slot;
  // verilator lint_on UNUSEDSIGNAL
  logic               cpl_free;
  logic               ext_load;
  logic               cpl_valid_q;
  host_cpl_t          cpl_q;

  assign cpl_pick = first_of(cpl_pend_i);
  assign end_pick = first_of(end_pend_i);
  assign res_pick = first_of(res_pend_i);
  assign cpl_slot = slot_i[cpl_pick[TagW-1:0]];

  assign cpl_free = !cpl_valid_q || cpl_ready_i;
  assign cpl_load_o = cpl_pick[TagW] && cpl_free;
  assign cpl_tag_o = cpl_pick[TagW-1:0];
  assign ext_load = !cpl_pick[TagW] && cpl_free && ext_cpl_valid_i;
  assign ext_cpl_taken_o = ext_load;
  assign end_load_o = end_pick[TagW];
  assign end_tag_o = end_pick[TagW-1:0];
  assign res_load_o = res_pick[TagW];
  assign res_tag_o = res_pick[TagW-1:0];

  // A broadcast holds no pair, and a poll releases its pair at its own
  // completion
  assign release_valid_o = cpl_load_o && cpl_slot.op != OpBroadcast;
  assign release_host_o = cpl_slot.host;
  assign release_node_o = cpl_slot.node;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic  end_valid_q;
  tag_t  end_tag_q;
  logic  end_quar_q;
  logic  result_valid_q;
  node_t result_node_q;
  logic  result_tmo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_valid_q <= 1'b0;
      end_tag_q <= '0;
      end_quar_q <= 1'b0;
      result_valid_q <= 1'b0;
      result_node_q <= '0;
      result_tmo_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      cpl_q <= '0;
    end else begin
      end_valid_q <= end_pick[TagW];
      end_tag_q <= end_pick[TagW-1:0];
      end_quar_q <= end_quar_i[end_pick[TagW-1:0]];
      result_valid_q <= res_pick[TagW];
      result_node_q <= slot_i[res_pick[TagW-1:0]].node;
      result_tmo_q <= res_tmo_i[res_pick[TagW-1:0]];
      if (cpl_load_o) begin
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

  assign end_valid_o = end_valid_q;
  assign end_tag_out_o = end_tag_q;
  assign end_quarantine_o = end_quar_q;
  assign result_valid_o = result_valid_q;
  assign result_node_o = result_node_q;
  assign result_timeout_o = result_tmo_q;
  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `MPSN_ASSERT(a_cpl_held_until_taken, cpl_valid_o && !cpl_ready_i |=> cpl_valid_o && $stable(cpl_o),
               clk_i, rst_ni)
  `MPSN_ASSERT(a_one_load, !(cpl_load_o && ext_load), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {end_valid_o, result_valid_o, cpl_valid_o}, clk_i, rst_ni)

endmodule
