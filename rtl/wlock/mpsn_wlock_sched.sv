// =============================================================================
// mpsn_wlock_sched.sv : Slot timer, ADC requests and event FIFO
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_sched
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 32,
    parameter int unsigned AdcW        = 12
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           run_i,
    input  logic         [      SlotW-1:0] slot_cycles_i,
    input  logic         [   TimeoutW-1:0] adc_timeout_i,
    input  logic                           hold_i,
    output logic                           adc_req_valid_o,
    input  logic                           adc_req_ready_i,
    output chan_t                          adc_req_chan_o,
    output adc_tag_t                       adc_req_tag_o,
    input  logic                           adc_rsp_valid_i,
    input  adc_tag_t                       adc_rsp_tag_i,
    input  logic         [       AdcW-1:0] adc_rsp_data_i,
    input  logic                           adc_rsp_error_i,
    output logic                           ev_valid_o,
    output event_t                         ev_o,
    input  logic                           ev_ready_i,
    input  logic         [NumChannels-1:0] inflight_i,
    input  logic                           cmd_admit_i,
    input  chan_t                          cmd_chan_i,
    input  logic                           wb_valid_i,
    input  chan_t                          wb_chan_i,
    input  class_e                         wb_class_i,
    input  logic                           wb_token_release_i,
    input  logic         [NumChannels-1:0] dac_busy_i,
    output sched_count_t                   counts_o
);

  localparam chan_t LastChan = ChanW'(NumChannels - 1);

  // A channel with an event in the FIFO is busy and gets no request or tick,
  // and its own request pushes only as it ends, so the FIFO never holds two
  // events of one channel. Its body of a power of two at or above
  // NumChannels therefore never overflows, and the pointers wrap on their own.
  localparam int unsigned BodyDepth = 2 ** $clog2((NumChannels > 2) ? NumChannels : 2);
  localparam int unsigned PtrW = $clog2(BodyDepth);
  localparam int unsigned LevelW = PtrW + 1;
  localparam int unsigned EventCountW = LevelW + 1;
  localparam int unsigned OwedW = ChanW + 1;
  localparam int unsigned ClassW = $bits(class_e);

  typedef logic [CountTagW-1:0] req_count_t;

  // ===========================================================================
  // Slot timer
  // ===========================================================================

  // The frame starts one cycle after run_i rises, which is the second cycle
  // after the access phase of the write that sets RUN
  logic              run_q;
  logic  [SlotW-1:0] slot_last_q;
  logic  [SlotW-1:0] slot_cycle_q;
  chan_t             slot_q;
  logic              running;
  logic              slot_start;
  logic              slot_end;

  assign running    = run_i && run_q;
  assign slot_start = running && (slot_cycle_q == '0);
  assign slot_end   = running && (slot_cycle_q == slot_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      slot_last_q  <= '0;
      slot_cycle_q <= '0;
      slot_q       <= '0;
    end else begin
      run_q       <= run_i;
      slot_last_q <= slot_cycles_i - SlotW'(1);
      if (!running) begin
        slot_cycle_q <= '0;
        slot_q       <= '0;
      end else if (slot_cycle_q == slot_last_q) begin
        slot_cycle_q <= '0;
        slot_q       <= (slot_q == LastChan) ? '0 : slot_q + ChanW'(1);
      end else begin
        slot_cycle_q <= slot_cycle_q + SlotW'(1);
      end
    end
  end

  // ===========================================================================
  // Channel table
  // ===========================================================================

  class_e     [NumChannels-1:0]             class_q;
  logic       [NumChannels-1:0]             hold_q;
  logic       [NumChannels-1:0]             out_q;
  logic       [NumChannels-1:0]             sent_q;
  logic       [NumChannels-1:0]             discard_q;
  logic       [NumChannels-1:0]             queued_q;
  req_count_t [NumChannels-1:0]             count_q;

  // Remaining cycles of a transferred request, zero in its last cycle
  logic       [   TimeoutW-1:0]             timer_q       [NumChannels];

  // Views padded to every channel number, so a channel field indexes them
  // directly and a number at or above NumChannels reads as idle
  logic       [MaxChannels-1:0]             out_view;
  logic       [MaxChannels-1:0]             sent_view;
  logic       [MaxChannels-1:0]             discard_view;
  logic       [MaxChannels-1:0]             queued_view;
  logic       [MaxChannels-1:0]             hold_view;
  logic       [MaxChannels-1:0]             inflight_view;
  logic       [MaxChannels-1:0]             dac_view;
  logic       [MaxChannels-1:0][ClassW-1:0] class_view;
  req_count_t [MaxChannels-1:0]             count_view;

  always_comb begin
    out_view      = '0;
    sent_view     = '0;
    discard_view  = '0;
    queued_view   = '0;
    hold_view     = '0;
    inflight_view = '0;
    dac_view      = '0;
    class_view    = '0;
    count_view    = '0;
    for (int c = 0; c < NumChannels; c++) begin
      out_view[c]      = out_q[c];
      sent_view[c]     = sent_q[c];
      discard_view[c]  = discard_q[c];
      queued_view[c]   = queued_q[c];
      hold_view[c]     = hold_q[c];
      inflight_view[c] = inflight_i[c];
      dac_view[c]      = dac_busy_i[c];
      class_view[c]    = class_q[c];
      count_view[c]    = count_q[c];
    end
  end

  // ===========================================================================
  // Slot decision
  // ===========================================================================

  class_e     slot_class;
  logic       slot_hold;
  logic       slot_busy;
  logic       slot_dac;
  req_count_t slot_count;

  assign slot_class = class_e'(class_view[slot_q]);
  assign slot_hold  = hold_view[slot_q];
  assign slot_busy  = inflight_view[slot_q] || queued_view[slot_q] || out_view[slot_q];
  assign slot_dac   = dac_view[slot_q];
  assign slot_count = count_view[slot_q];

  logic  hold_change;
  logic  want_tick;
  logic  want_req;
  logic  port_waiting;
  logic  skip_busy;
  logic  skip_dac;
  logic  skip_port;
  logic  issue_tick;
  logic  issue_req;
  logic  grant;
  logic  token_busy_q;
  chan_t token_owner_q;

  // A changed hold_i is carried by a tick in any mode
  assign hold_change  = hold_i != slot_hold;
  assign want_tick    = hold_change || (slot_class == ClassTick) || (slot_class == ClassQueue);
  assign want_req     = !hold_change && (slot_class == ClassSample);
  assign port_waiting = adc_req_valid_o && !adc_req_ready_i;

  // A channel that cannot be served at its slot start is tried again in
  // every later cycle of its slot, so that window polls or a code still on
  // the DAC port do not cost the sample. Only the last cycle counts a skip.
  logic deciding;
  logic slot_open_q;

  assign deciding     = slot_start || (running && slot_open_q);
  assign issue_tick   = deciding && want_tick && !slot_busy && !slot_dac;
  assign issue_req    = deciding && want_req && !slot_busy && !slot_dac && !port_waiting;
  assign skip_busy    = deciding && slot_end && (want_tick || want_req) && slot_busy;
  assign skip_dac     = deciding && slot_end && (want_tick || want_req) && !slot_busy && slot_dac;
  assign skip_port    = deciding && slot_end && want_req && !slot_busy && !slot_dac && port_waiting;
  assign grant        = issue_tick && !hold_change && (slot_class == ClassQueue) && !token_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_open_q <= 1'b0;
    end else if (!deciding || slot_end) begin
      slot_open_q <= 1'b0;
    end else begin
      slot_open_q <= (want_tick || want_req) && !issue_tick && !issue_req;
    end
  end

  // ===========================================================================
  // Request port
  // ===========================================================================

  logic       req_valid_q;
  chan_t      req_chan_q;
  req_count_t req_count_q;
  logic       transfer;

  assign transfer = req_valid_q && adc_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_chan_q  <= '0;
      req_count_q <= '0;
    end else if (issue_req) begin
      req_valid_q <= 1'b1;
      req_chan_q  <= slot_q;
      req_count_q <= slot_count;
    end else if (transfer) begin
      req_valid_q <= 1'b0;
    end
  end

  assign adc_req_valid_o = req_valid_q;
  assign adc_req_chan_o  = req_chan_q;
  assign adc_req_tag_o   = {req_chan_q, req_count_q};

  // ===========================================================================
  // Responses
  // ===========================================================================

  // A response is registered as it arrives and matched in the next cycle,
  // together with the transfer of the cycle it arrived in, which it cannot
  // answer
  logic                rsp_valid_q;
  adc_tag_t            rsp_tag_q;
  logic     [AdcW-1:0] rsp_data_q;
  logic                rsp_error_q;
  logic                moved_valid_q;
  chan_t               moved_chan_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q   <= 1'b0;
      moved_valid_q <= 1'b0;
      moved_chan_q  <= '0;
    end else begin
      rsp_valid_q   <= adc_rsp_valid_i;
      moved_valid_q <= transfer;
      moved_chan_q  <= req_chan_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adc_rsp_valid_i) begin
      rsp_tag_q   <= adc_rsp_tag_i;
      rsp_data_q  <= adc_rsp_data_i;
      rsp_error_q <= adc_rsp_error_i;
    end
  end

  chan_t      rsp_chan;
  req_count_t rsp_count;
  logic       rsp_match;
  logic       rsp_discard;

  assign rsp_chan = rsp_tag_q[TagW-1:CountTagW];
  assign rsp_count = rsp_tag_q[CountTagW-1:0];

  assign rsp_match = rsp_valid_q && out_view[rsp_chan] && sent_view[rsp_chan]
                  && (count_view[rsp_chan] == rsp_count)
                  && !(moved_valid_q && (moved_chan_q == rsp_chan));
  // A command entering in the cycle that ends the request still discards it
  assign rsp_discard = discard_view[rsp_chan] || (cmd_admit_i && (cmd_chan_i == rsp_chan));

  // ===========================================================================
  // Timeouts
  // ===========================================================================

  // With one timeout for all requests and one transfer a cycle, two requests
  // expire together only after ADC_TIMEOUT changed between their transfers.
  // The lowest channel then goes first and the other a cycle later.
  logic  [NumChannels-1:0] expired;
  logic  [NumChannels-1:0] expired_first;
  logic                    tmo_fire;
  chan_t                   tmo_chan;
  logic                    tmo_discard;

  // Bit c of the result is set when any bit below c is set
  function automatic logic [NumChannels-1:0] lower_set(logic [NumChannels-1:0] bits);
    logic [NumChannels-1:0] spread;
    spread = NumChannels'({bits, 1'b0});
    for (int span = 1; span < NumChannels; span *= 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      expired[c] = out_q[c] && sent_q[c] && (timer_q[c] == '0)
                && !(rsp_match && (rsp_chan == ChanW'(c)));
    end
  end

  assign expired_first = expired & ~lower_set(expired);
  assign tmo_fire      = |expired;

  always_comb begin
    tmo_chan = '0;
    for (int c = 0; c < NumChannels; c++) begin
      tmo_chan = tmo_chan | (expired_first[c] ? ChanW'(c) : '0);
    end
  end

  assign tmo_discard = |(expired_first & discard_q) || (cmd_admit_i && (cmd_chan_i == tmo_chan));

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (transfer && (req_chan_q == ChanW'(c))) begin
        timer_q[c] <= (adc_timeout_i == '0) ? '0 : adc_timeout_i - TimeoutW'(1);
      end else if (timer_q[c] != '0) begin
        timer_q[c] <= timer_q[c] - TimeoutW'(1);
      end
    end
  end

  // ===========================================================================
  // Request state
  // ===========================================================================

  logic push_rsp;
  logic push_tmo;
  logic ev_pop;

  assign push_rsp = rsp_match && !rsp_discard;
  assign push_tmo = tmo_fire && !tmo_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q   <= {NumChannels{ClassNone}};
      hold_q    <= '0;
      out_q     <= '0;
      sent_q    <= '0;
      discard_q <= '0;
      queued_q  <= '0;
      count_q   <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if ((rsp_match && (rsp_chan == ChanW'(c))) || expired_first[c]) begin
          out_q[c]     <= 1'b0;
          sent_q[c]    <= 1'b0;
          discard_q[c] <= 1'b0;
          count_q[c]   <= count_q[c] + req_count_t'(1);
        end else begin
          if (issue_req && (slot_q == ChanW'(c))) begin
            out_q[c] <= 1'b1;
          end
          if (transfer && (req_chan_q == ChanW'(c))) begin
            sent_q[c] <= 1'b1;
          end
          if (cmd_admit_i && (cmd_chan_i == ChanW'(c)) && out_q[c]) begin
            discard_q[c] <= 1'b1;
          end
        end

        if ((issue_req || issue_tick) && (slot_q == ChanW'(c))) begin
          hold_q[c] <= hold_i;
        end

        if (wb_valid_i && (wb_chan_i == ChanW'(c))) begin
          class_q[c] <= wb_class_i;
        end

        if ((push_rsp && (rsp_chan == ChanW'(c))) || (push_tmo && (tmo_chan == ChanW'(c)))
            || (issue_tick && (slot_q == ChanW'(c)))) begin
          queued_q[c] <= 1'b1;
        end else if (ev_pop && (ev_o.chan == ChanW'(c))) begin
          queued_q[c] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Sweep token
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_busy_q  <= 1'b0;
      token_owner_q <= '0;
    end else if (grant) begin
      token_busy_q  <= 1'b1;
      token_owner_q <= slot_q;
    end else if (wb_valid_i && wb_token_release_i && (wb_chan_i == token_owner_q)) begin
      token_busy_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Event FIFO
  // ===========================================================================

  // Every push is written to the body, in the order response, timeout, tick.
  // The head register takes the oldest body entry, or the first push when
  // the body is empty, so the write side never waits on ev_ready_i.
  event_t rsp_event;
  event_t tmo_event;
  event_t tick_event;

  always_comb begin
    rsp_event                  = '0;
    rsp_event.kind             = rsp_error_q ? OpMissing : OpSample;
    rsp_event.chan             = rsp_chan;
    rsp_event.hold             = hold_view[rsp_chan];
    rsp_event.sample[AdcW-1:0] = rsp_data_q;

    tmo_event                  = '0;
    tmo_event.kind             = OpMissing;
    tmo_event.chan             = tmo_chan;
    tmo_event.hold             = |(expired_first & hold_q);

    tick_event                 = '0;
    tick_event.kind            = OpTick;
    tick_event.chan            = slot_q;
    tick_event.hold            = hold_i;
    tick_event.grant           = grant;
  end

  event_t              body_q       [BodyDepth];
  logic   [  PtrW-1:0] wr_ptr_q;
  logic   [  PtrW-1:0] rd_ptr_q;
  logic   [LevelW-1:0] level_q;
  logic                head_valid_q;
  event_t              head_q;

  logic   [LevelW-1:0] push_count;
  logic   [  PtrW-1:0] push_span;
  logic   [  PtrW-1:0] tmo_slot;
  logic   [  PtrW-1:0] tick_slot;
  logic                head_free;
  logic                head_load;
  event_t              first_push;

  assign push_count = (push_rsp ? LevelW'(1) : '0) + (push_tmo ? LevelW'(1) : '0)
                    + (issue_tick ? LevelW'(1) : '0);
  assign push_span = push_count[PtrW-1:0];
  assign tmo_slot = wr_ptr_q + (push_rsp ? PtrW'(1) : '0);
  assign tick_slot = tmo_slot + (push_tmo ? PtrW'(1) : '0);

  assign ev_pop = head_valid_q && ev_ready_i;
  assign head_free = !head_valid_q || ev_ready_i;
  assign head_load = head_free && ((level_q != '0) || (push_count != '0));
  assign first_push = push_rsp ? rsp_event : (push_tmo ? tmo_event : tick_event);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BodyDepth; i++) begin
      if (push_rsp && (wr_ptr_q == PtrW'(i))) begin
        body_q[i] <= rsp_event;
      end else if (push_tmo && (tmo_slot == PtrW'(i))) begin
        body_q[i] <= tmo_event;
      end else if (issue_tick && (tick_slot == PtrW'(i))) begin
        body_q[i] <= tick_event;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      level_q      <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + push_span;
      if (head_load) begin
        rd_ptr_q     <= rd_ptr_q + PtrW'(1);
        level_q      <= level_q + push_count - LevelW'(1);
        head_valid_q <= 1'b1;
        head_q       <= (level_q != '0) ? body_q[rd_ptr_q] : first_push;
      end else begin
        level_q <= level_q + push_count;
        if (head_free) begin
          head_valid_q <= 1'b0;
        end
      end
    end
  end

  assign ev_valid_o = head_valid_q;
  assign ev_o       = head_q;

  // ===========================================================================
  // Counts
  // ===========================================================================

  // Two discarded requests can end in one cycle, by a response and by a
  // timeout. The second count is then given a cycle later.
  logic         [OwedW-1:0] owed_q;
  logic         [OwedW-1:0] owed_total;
  sched_count_t             counts_q;

  assign owed_total = owed_q + OwedW'(rsp_match && rsp_discard) + OwedW'(tmo_fire && tmo_discard);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      counts_q <= '0;
    end else begin
      owed_q             <= (owed_total == '0) ? '0 : owed_total - OwedW'(1);
      counts_q.dropped   <= rsp_valid_q && !rsp_match;
      counts_q.flagged   <= push_rsp && rsp_error_q;
      counts_q.timeout   <= push_tmo;
      counts_q.skip_dac  <= skip_dac;
      counts_q.skip_busy <= skip_busy;
      counts_q.skip_port <= skip_port;
      counts_q.discarded <= owed_total != '0;
    end
  end

  assign counts_o = counts_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [EventCountW-1:0] ev_total;

  assign ev_total = EventCountW'(level_q) + EventCountW'(head_valid_q);

  `MPSN_ASSERT_INIT(c_channels, (NumChannels >= 1) && (NumChannels <= MaxChannels))
  `MPSN_ASSERT_INIT(c_adc_width, (AdcW >= 10) && (AdcW <= SampleW))

  `MPSN_ASSERT_KNOWN(a_inputs_known, {run_i, hold_i, adc_req_ready_i, adc_rsp_valid_i, ev_ready_i,
                                      inflight_i, cmd_admit_i, wb_valid_i, dac_busy_i}, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_outputs_known, {adc_req_valid_o, ev_valid_o, counts_o}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_rsp_known, adc_rsp_valid_i ? {adc_rsp_tag_i, adc_rsp_error_i} : '0, clk_i,
                     rst_ni)
  `MPSN_ASSERT_KNOWN(a_event_known, ev_valid_o ? ev_o : '0, clk_i, rst_ni)

  // Handshakes
  `MPSN_ASSERT(a_req_held, port_waiting |=> adc_req_valid_o && $stable(adc_req_tag_o), clk_i,
               rst_ni)
  `MPSN_ASSERT(a_event_held, ev_valid_o && !ev_ready_i |=> ev_valid_o && $stable(ev_o), clk_i,
               rst_ni)

  // One request per channel, one event per channel, and a bounded FIFO
  `MPSN_ASSERT(a_issue_idle, issue_req |-> !out_view[slot_q] && !queued_view[slot_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_tick_idle, issue_tick |-> !out_view[slot_q] && !queued_view[slot_q], clk_i, rst_ni)
  `MPSN_ASSERT(a_rsp_push_idle, push_rsp |-> !queued_view[rsp_chan], clk_i, rst_ni)
  `MPSN_ASSERT(a_tmo_push_idle, push_tmo |-> !queued_view[tmo_chan], clk_i, rst_ni)
  `MPSN_ASSERT(a_sent_open, (sent_q & ~out_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_open_not_queued, (out_q & queued_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_fifo_bound, ev_total <= EventCountW'(NumChannels), clk_i, rst_ni)
  `MPSN_ASSERT(a_fifo_queued, EventCountW'($countones(queued_q)) == ev_total, clk_i, rst_ni)
  `MPSN_ASSERT(a_head_first, (level_q != '0) |-> head_valid_q, clk_i, rst_ni)
  `MPSN_ASSERT(a_owed_bound, owed_q <= OwedW'(NumChannels), clk_i, rst_ni)

  // Interface rules of the neighbours
  `MPSN_ASSERT(a_timeout_range, transfer |-> adc_timeout_i != '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_release_owner,
               wb_valid_i && wb_token_release_i |-> token_busy_q && (wb_chan_i == token_owner_q),
               clk_i, rst_ni)
  if (NumChannels < MaxChannels) begin : g_range
    `MPSN_ASSERT(a_wb_range, wb_valid_i |-> wb_chan_i <= LastChan, clk_i, rst_ni)
    `MPSN_ASSERT(a_cmd_range, cmd_admit_i |-> cmd_chan_i <= LastChan, clk_i, rst_ni)
  end
  `MPSN_ASSERT(a_cmd_inflight, cmd_admit_i |-> inflight_view[cmd_chan_i], clk_i, rst_ni)
  `MPSN_ASSERT(a_slot_cycles_stable, run_i |-> $stable(slot_cycles_i), clk_i, rst_ni)

endmodule
