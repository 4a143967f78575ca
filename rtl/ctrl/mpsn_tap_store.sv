// =============================================================================
// mpsn_tap_store.sv : TAP completion entries and request hand-over
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_tap_store
  import mpsn_pkg::*;
  import mpsn_tap_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        capture_i,
    input  logic        update_i,
    input  tap_req_t    update_req_i,
    output tap_status_t status_o,
    input  logic        session_i,
    input  logic        core_in_reset_i,
    output logic        xfer_valid_o,
    input  logic        xfer_ready_i,
    output tap_xfer_t   xfer_o,
    input  logic        xfer_done_i,
    input  logic        xfer_accepted_i,
    input  logic        xfer_abort_i,
    input  logic        fetch_done_i,
    input  tap_fetch_t  fetch_i
);

  // ===========================================================================
  // Entry registers
  // ===========================================================================

  store_state_e [TapSlots-1:0]               state_q;
  logic         [TapSlots-1:0]               gen_q;
  ticket_t      [TapSlots-1:0]               ticket_q;
  ring_t        [TapSlots-1:0]               ring_q;
  logic         [TapSlots-1:0]               expect_data_q;
  cpl_code_e    [TapSlots-1:0]               code_q;
  logic         [TapSlots-1:0]               has_data_q;
  word_t        [TapSlots-1:0]               data_q;
  logic         [TapSlots-1:0][TapSlots-1:0] older_q;

  store_state_e [TapSlots-1:0]               state_d;
  logic         [TapSlots-1:0]               gen_d;
  ticket_t      [TapSlots-1:0]               ticket_d;
  ring_t        [TapSlots-1:0]               ring_d;
  logic         [TapSlots-1:0]               expect_data_d;
  cpl_code_e    [TapSlots-1:0]               code_d;
  logic         [TapSlots-1:0]               has_data_d;
  word_t        [TapSlots-1:0]               data_d;
  logic         [TapSlots-1:0][TapSlots-1:0] older_d;

  // ===========================================================================
  // Free and done entries
  // ===========================================================================

  logic         [TapSlots-1:0]               free;
  logic         [TapSlots-1:0]               done;
  logic         [TapSlots-1:0]               oldest;
  slot_t                                     free_slot;
  slot_t                                     oldest_slot;
  logic                                      any_free;
  logic                                      any_done;

  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      free[k] = (state_q[k] == StoreFree);
      done[k] = (state_q[k] == StoreDone);
    end
  end

  // An entry is the oldest when no other done entry completed before it
  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      oldest[k] = done[k];
      for (int j = 0; j < TapSlots; j++) begin
        if (done[j] && older_q[j][k]) begin
          oldest[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    free_slot   = '0;
    oldest_slot = '0;
    for (int k = TapSlots - 1; k >= 0; k--) begin
      if (free[k]) begin
        free_slot = slot_t'(k);
      end
      if (oldest[k]) begin
        oldest_slot = slot_t'(k);
      end
    end
  end

  assign any_free = |free;
  assign any_done = |done;

  // ===========================================================================
  // Outstanding tickets
  // ===========================================================================

  // An outstanding ticket is always held by an entry that waits or is done,
  // because an entry takes its ticket at acceptance and is freed only by the
  // Capture-DR that pops it. The guard compares the next ticket with the eight
  // entries instead of keeping a map of all 256 tickets.
  ticket_t                next_ticket_q;
  logic    [TapSlots-1:0] held;
  logic    [TapSlots-1:0] ticket_match;
  logic                   ticket_busy;

  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      held[k]         = (state_q[k] == StoreWait) || (state_q[k] == StoreDone);
      ticket_match[k] = held[k] && (ticket_q[k] == next_ticket_q);
    end
  end

  assign ticket_busy = |ticket_match;

  // ===========================================================================
  // Request hand-over
  // ===========================================================================

  logic  sending_q;
  slot_t send_slot_q;
  logic  send_reset_q;
  logic  latest_q;
  logic  refused_q;
  logic  send;
  logic  accepted;
  logic  pop;

  assign send         = update_i && any_free && xfer_ready_i && !ticket_busy;
  assign accepted     = xfer_done_i && xfer_accepted_i;
  assign pop          = capture_i && any_done;
  assign xfer_valid_o = send;

  always_comb begin
    xfer_o         = '0;
    xfer_o.session = session_i;
    xfer_o.slot    = free_slot;
    xfer_o.gen     = !gen_q[free_slot];
    xfer_o.req     = update_req_i;
  end

  // Bit 141 follows the latest Update-DR. A request refused while an earlier
  // one is still crossing leaves the answer of the earlier one unreported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q     <= 1'b0;
      send_slot_q   <= '0;
      send_reset_q  <= 1'b0;
      latest_q      <= 1'b0;
      refused_q     <= 1'b0;
      next_ticket_q <= '0;
    end else begin
      if (send) begin
        sending_q    <= 1'b1;
        send_slot_q  <= free_slot;
        send_reset_q <= 1'b0;
      end else if (xfer_done_i || xfer_abort_i) begin
        sending_q <= 1'b0;
      end else if (sending_q && core_in_reset_i) begin
        send_reset_q <= 1'b1;
      end

      if (update_i) begin
        latest_q  <= send;
        refused_q <= !send;
      end else if ((xfer_done_i || xfer_abort_i) && latest_q) begin
        latest_q  <= 1'b0;
        refused_q <= !accepted;
      end

      if (accepted) begin
        next_ticket_q <= next_ticket_q + ticket_t'(1);
      end
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [TapSlots-1:0] newly_done;
  logic [TapSlots-1:0] fetch_match;
  logic [TapSlots-1:0] fetch_take;
  logic                reset_seen;
  logic                fetch_hit;

  assign reset_seen = send_reset_q || core_in_reset_i;
  assign fetch_hit  = fetch_done_i && fetch_i.valid;

  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      fetch_match[k] = fetch_hit && fetch_i.result.slot == slot_t'(k) && fetch_i.gen == gen_q[k];
    end
  end

  always_comb begin
    state_d       = state_q;
    gen_d         = gen_q;
    ticket_d      = ticket_q;
    ring_d        = ring_q;
    expect_data_d = expect_data_q;
    code_d        = code_q;
    has_data_d    = has_data_q;
    data_d        = data_q;
    newly_done    = '0;
    fetch_take    = '0;

    for (int k = 0; k < TapSlots; k++) begin
      case (state_q[k])
        StoreFree: begin
          if (send && free_slot == slot_t'(k)) begin
            state_d[k]       = StoreSend;
            gen_d[k]         = !gen_q[k];
            ring_d[k]        = update_req_i.ring;
            expect_data_d[k] = update_req_i.op inside {OpRead, OpRmw, OpPoll, OpBroadcast};
          end
        end

        // Handed over, or caught by a core reset after the core took it. A
        // request that the core completes at once can have its result cross
        // back on the same edge as its acceptance, so that result is taken here.
        StoreSend: begin
          if (xfer_abort_i || (xfer_done_i && !xfer_accepted_i)) begin
            state_d[k] = StoreFree;
          end else if (accepted) begin
            ticket_d[k] = next_ticket_q;
            if (fetch_match[k]) begin
              state_d[k]    = StoreDone;
              code_d[k]     = fetch_i.result.code;
              has_data_d[k] = fetch_i.result.has_data;
              data_d[k]     = fetch_i.result.data;
              newly_done[k] = 1'b1;
              fetch_take[k] = 1'b1;
            end else if (reset_seen) begin
              state_d[k]    = StoreDone;
              code_d[k]     = CplCoreReset;
              has_data_d[k] = expect_data_q[k];
              data_d[k]     = '0;
              newly_done[k] = 1'b1;
            end else begin
              state_d[k] = StoreWait;
            end
          end
        end

        // A completion that arrives with the core reset is kept
        StoreWait: begin
          if (fetch_match[k]) begin
            state_d[k]    = StoreDone;
            code_d[k]     = fetch_i.result.code;
            has_data_d[k] = fetch_i.result.has_data;
            data_d[k]     = fetch_i.result.data;
            newly_done[k] = 1'b1;
            fetch_take[k] = 1'b1;
          end else if (core_in_reset_i) begin
            state_d[k]    = StoreDone;
            code_d[k]     = CplCoreReset;
            has_data_d[k] = expect_data_q[k];
            data_d[k]     = '0;
            newly_done[k] = 1'b1;
          end
        end

        default: begin
          if (pop && oldest_slot == slot_t'(k)) begin
            state_d[k] = StoreFree;
          end
        end
      endcase
    end
  end

  // Entries ended together are ordered by index
  always_comb begin
    older_d = older_q;
    for (int k = 0; k < TapSlots; k++) begin
      if (newly_done[k]) begin
        for (int j = 0; j < TapSlots; j++) begin
          older_d[j][k] = done[j] || (newly_done[j] && j < k);
          older_d[k][j] = newly_done[j] && k < j;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < TapSlots; k++) begin
        state_q[k] <= StoreFree;
        code_q[k]  <= CplOk;
      end
      gen_q         <= '0;
      ticket_q      <= '0;
      ring_q        <= '0;
      expect_data_q <= '0;
      has_data_q    <= '0;
      data_q        <= '0;
      older_q       <= '0;
    end else begin
      state_q       <= state_d;
      gen_q         <= gen_d;
      ticket_q      <= ticket_d;
      ring_q        <= ring_d;
      expect_data_q <= expect_data_d;
      code_q        <= code_d;
      has_data_q    <= has_data_d;
      data_q        <= data_d;
      older_q       <= older_d;
    end
  end

  // ===========================================================================
  // Capture value
  // ===========================================================================

  always_comb begin
    status_o            = '0;
    status_o.cpl_valid  = any_done;
    status_o.core_reset = core_in_reset_i;
    status_o.refused    = refused_q;
    status_o.pending    = sending_q;
    if (any_done) begin
      status_o.cpl.host     = HostTap;
      status_o.cpl.ring     = ring_q[oldest_slot];
      status_o.cpl.ticket   = ticket_q[oldest_slot];
      status_o.cpl.code     = code_q[oldest_slot];
      status_o.cpl.has_data = has_data_q[oldest_slot];
      status_o.cpl.data     = data_q[oldest_slot];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [TapSlots-1:0] in_send;
  logic                fetch_after_reset;

  // A result can still cross after its entry was ended by a core reset
  assign fetch_after_reset = done[fetch_i.result.slot] &&
      code_q[fetch_i.result.slot] == CplCoreReset;

  always_comb begin
    for (int k = 0; k < TapSlots; k++) begin
      in_send[k] = (state_q[k] == StoreSend);
    end
  end

  `MPSN_ASSERT(a_sending_matches_entry, sending_q == (in_send != '0), clk_i, rst_ni)
  `MPSN_ASSERT(a_one_sending, $onehot0(in_send), clk_i, rst_ni)
  `MPSN_ASSERT(a_sending_slot, sending_q |-> in_send[send_slot_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_send_when_idle, send |-> !sending_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_answer_when_sending, xfer_done_i || xfer_abort_i |-> sending_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_one_answer, !(xfer_done_i && xfer_abort_i), clk_i, rst_ni)
  `MPSN_ASSERT(a_oldest_unique, any_done |-> $onehot(oldest), clk_i, rst_ni)
  `MPSN_ASSERT(a_pop_done, pop |-> state_q[oldest_slot] == StoreDone, clk_i, rst_ni)
  `MPSN_ASSERT(a_no_capture_with_update, update_i |-> !capture_i, clk_i, rst_ni)
  `MPSN_ASSERT(a_fetch_kept, fetch_hit |-> fetch_take != '0 || fetch_after_reset, clk_i, rst_ni)
  `MPSN_ASSERT(a_refused_on_busy_ticket, update_i && ticket_busy |-> !send, clk_i, rst_ni)
  `MPSN_ASSERT(a_ticket_not_reused, accepted |-> !ticket_busy, clk_i, rst_ni)
  `MPSN_ASSERT(a_ticket_steady_while_sending, sending_q |-> $stable(next_ticket_q), clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_store_state_known, state_q, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_answer_known, {xfer_done_i, xfer_abort_i, fetch_done_i}, clk_i, rst_ni)

  for (genvar i = 0; i < TapSlots; i++) begin : g_age_check
    for (genvar j = 0; j < TapSlots; j++) begin : g_pair
      if (i != j) begin : g_other
        `MPSN_ASSERT(a_age_ordered, done[i] && done[j] |-> older_q[i][j] != older_q[j][i], clk_i,
                     rst_ni)
        `MPSN_ASSERT(a_tickets_distinct, held[i] && held[j] |-> ticket_q[i] != ticket_q[j], clk_i,
                     rst_ni)
      end
    end
  end

  `MPSN_COVER(v_fetch_in_core_reset, fetch_hit && core_in_reset_i, clk_i, rst_ni)
  `MPSN_COVER(v_fetch_with_acceptance, fetch_hit && accepted, clk_i, rst_ni)
  `MPSN_COVER(v_store_full, !any_free, clk_i, rst_ni)
  `MPSN_COVER(v_refused_while_sending, update_i && sending_q, clk_i, rst_ni)
  `MPSN_COVER(v_refused_on_ticket, update_i && ticket_busy && any_free && xfer_ready_i, clk_i, rst_ni)

endmodule
