// =============================================================================
// mpsn_tap_core.sv : Core side of the TAP host port
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_tap_core
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      tap_in_reset_i,
    output logic                      session_o,
    input  logic                      xfer_valid_i,
    input  tap_xfer_t                 xfer_i,
    output logic                      xfer_answer_o,
    output logic                      xfer_accept_o,
    input  logic                      fetch_valid_i,
    input  logic                      fetch_session_i,
    output logic                      fetch_answer_o,
    output tap_fetch_t                fetch_o,
    output logic                      req_valid_o,
    output host_req_t                 req_o,
    input  logic       [NumRings-1:0] req_ready_i,
    input  logic                      cpl_valid_i,
    input  host_cpl_t                 cpl_i,
    output logic                      cpl_ready_o,
    output logic                      host_reset_o
);

  // ===========================================================================
  // Session
  // ===========================================================================

  // A request sent just before a TAP reset can reach this side after it, so
  // every transfer carries the session it was sent in. The session flips on
  // each TAP reset seen here. The seen flag resets high because the crossing
  // reports the TAP in reset through a core reset.
  logic session_q;
  logic tap_reset_seen_q;
  logic host_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_q        <= 1'b0;
      tap_reset_seen_q <= 1'b1;
    end else begin
      tap_reset_seen_q <= tap_in_reset_i;
      if (tap_in_reset_i && !tap_reset_seen_q) begin
        session_q <= !session_q;
      end
    end
  end

  assign session_o = session_q;

  // ===========================================================================
  // Entries
  // ===========================================================================

  entry_state_e [TapSlots-1:0] state_q;
  logic         [TapSlots-1:0] stale_q;
  logic         [TapSlots-1:0] gen_q;
  logic                        draining;

  assign draining = |stale_q;

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic xfer_current;
  logic accept;

  assign xfer_current = (xfer_i.session == session_q) && !tap_in_reset_i;
  assign accept        = xfer_valid_i && xfer_current && !draining && !host_reset_q &&
                         req_ready_i[xfer_i.req.ring];
  assign xfer_answer_o = xfer_valid_i;
  assign xfer_accept_o = accept;
  assign req_valid_o = accept;

  // The entry index stands in for the ticket on the way through the rings
  always_comb begin
    req_o               = '0;
    req_o.op            = xfer_i.req.op;
    req_o.ring          = xfer_i.req.ring;
    req_o.node          = xfer_i.req.node;
    req_o.addr          = xfer_i.req.addr;
    req_o.data          = xfer_i.req.data;
    req_o.mask          = xfer_i.req.mask;
    req_o.poll_interval = xfer_i.req.poll_interval;
    req_o.poll_timeout  = xfer_i.req.poll_timeout;
    req_o.ack_expected  = xfer_i.req.ack_expected;
    req_o.host          = HostTap;
    req_o.ticket        = ticket_t'(xfer_i.slot);
  end

  // ===========================================================================
  // Completions in arrival order
  // ===========================================================================

  slot_t             cpl_slot;
  logic              cpl_keep;
  tap_result_t       result;
  logic              head_valid;
  tap_result_t       head;
  logic              head_stale;
  logic              fetch_current;
  logic              pop;
  logic              result_room;
  logic        [3:0] result_level;

  // The ring of a completion is kept on the TAP side
  logic              unused_cpl;

  assign unused_cpl = ^{cpl_i.ring, cpl_i.ticket[TicketW-1:SlotW]};
  assign cpl_ready_o = 1'b1;
  assign cpl_slot = cpl_i.ticket[SlotW-1:0];
  assign cpl_keep = cpl_valid_i && !stale_q[cpl_slot];

  assign result = '{
          slot: cpl_slot,
          code: cpl_i.code,
          has_data: cpl_i.has_data,
          data: cpl_i.data
      };

  mpsn_fifo #(
      .Width($bits(tap_result_t)),
      .Depth(TapSlots)
  ) u_results (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_keep),
      .in_ready_o (result_room),
      .in_data_i  (result),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .level_o    (result_level)
  );

  // A fetch of an earlier session is answered empty, so that its answer,
  // which the TAP drops, never takes a completion.
  assign head_stale     = stale_q[head.slot];
  assign fetch_current  = (fetch_session_i == session_q) && !tap_in_reset_i;
  assign fetch_answer_o = fetch_valid_i && (!fetch_current || (head_valid && !head_stale));
  assign pop            = head_valid && (head_stale || (fetch_answer_o && fetch_current));

  always_comb begin
    fetch_o        = '0;
    fetch_o.valid  = fetch_current && head_valid && !head_stale;
    fetch_o.gen    = gen_q[head.slot];
    fetch_o.result = head;
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  entry_state_e [TapSlots-1:0] state_d;
  logic         [TapSlots-1:0] stale_d;
  logic         [TapSlots-1:0] gen_d;

  always_comb begin
    state_d = state_q;
    stale_d = stale_q;
    gen_d   = gen_q;

    if (accept) begin
      state_d[xfer_i.slot] = EntryBusy;
      gen_d[xfer_i.slot]   = xfer_i.gen;
    end

    if (cpl_valid_i) begin
      state_d[cpl_slot] = stale_q[cpl_slot] ? EntryFree : EntryDone;
      stale_d[cpl_slot] = 1'b0;
    end

    if (pop) begin
      state_d[head.slot] = EntryFree;
      stale_d[head.slot] = 1'b0;
    end

    // Requests of the TAP in reset run on and their records are dropped
    if (tap_in_reset_i) begin
      for (int k = 0; k < TapSlots; k++) begin
        stale_d[k] = (state_d[k] != EntryFree);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < TapSlots; k++) begin
        state_q[k] <= EntryFree;
      end
      stale_q <= '0;
      gen_q   <= '0;
    end else begin
      state_q <= state_d;
      stale_q <= stale_d;
      gen_q   <= gen_d;
    end
  end

  // ===========================================================================
  // Host reset of the rings
  // ===========================================================================

  // Held until the last request of an earlier session has completed, so
  // that a reserve of that session can never be granted afterwards.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_reset_q <= 1'b0;
    end else begin
      host_reset_q <= tap_in_reset_i || draining;
    end
  end

  assign host_reset_o = host_reset_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [TapSlots-1:0] in_done;
  logic [TapSlots-1:0] in_use;

  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      in_done[k] = (state_q[k] == EntryDone);
      in_use[k]  = (state_q[k] != EntryFree);
    end
  end

  `MPSN_ASSERT(a_push_only_when_ready, req_valid_o |-> req_ready_i[req_o.ring], clk_i, rst_ni)
  `MPSN_ASSERT(a_accept_into_free, accept |-> state_q[xfer_i.slot] == EntryFree, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_for_tap, cpl_valid_i |-> cpl_i.host == HostTap, clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_ticket_in_range, cpl_valid_i |-> cpl_i.ticket < ticket_t'(TapSlots), clk_i, rst_ni)
  `MPSN_ASSERT(a_cpl_for_busy, cpl_valid_i |-> state_q[cpl_slot] == EntryBusy, clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_done, pop |-> state_q[head.slot] == EntryDone, clk_i, rst_ni)
  `MPSN_ASSERT(a_answer_data, fetch_o.valid && fetch_answer_o |-> !stale_q[head.slot], clk_i, rst_ni)
  `MPSN_ASSERT(a_no_accept_while_draining, accept |-> !draining && !host_reset_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_drain_holds_reset, draining |=> host_reset_o, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_session_in_core, draining |-> (in_use & ~stale_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_stale_in_use, (stale_q & ~in_use) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_done_in_fifo, $countones(in_done) == int'(result_level), clk_i, rst_ni)
  `MPSN_ASSERT(a_fifo_room, cpl_keep |-> result_room, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_req_valid_known, req_valid_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_answer_known, {xfer_answer_o, fetch_answer_o}, clk_i, rst_ni)

  `MPSN_COVER(v_stale_completion, cpl_valid_i && stale_q[cpl_slot], clk_i, rst_ni)
  `MPSN_COVER(v_old_fetch, fetch_valid_i && !fetch_current && !tap_in_reset_i, clk_i, rst_ni)
  `MPSN_COVER(v_old_request, xfer_valid_i && !xfer_current && !tap_in_reset_i, clk_i, rst_ni)

endmodule
