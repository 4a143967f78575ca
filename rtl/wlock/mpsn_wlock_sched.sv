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
  // Pushes in a cycle, and the cases of none, one or both late ones
  localparam int unsigned MaxPushes = 3;
  localparam int unsigned LateCases = 3;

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
  // Set while timer_q is zero, so that the timeout takes no compare
  logic       [NumChannels-1:0]             timer_last_q;

  // Views padded to every channel number, so a channel field indexes them
  // directly and a number at or above NumChannels reads as idle
  logic       [MaxChannels-1:0]             out_view;
  logic       [MaxChannels-1:0]             queued_view;
  logic       [MaxChannels-1:0]             hold_view;
  logic       [MaxChannels-1:0]             inflight_view;
  logic       [MaxChannels-1:0]             dac_view;
  logic       [MaxChannels-1:0][ClassW-1:0] class_view;
  req_count_t [MaxChannels-1:0]             count_view;

  always_comb begin
    out_view      = '0;
    queued_view   = '0;
    hold_view     = '0;
    inflight_view = '0;
    dac_view      = '0;
    class_view    = '0;
    count_view    = '0;
    for (int c = 0; c < NumChannels; c++) begin
      out_view[c]      = out_q[c];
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
  // answer. Both channels are registered decoded, so the match starts from
  // one-hot vectors.
  logic                       rsp_valid_q;
  logic     [NumChannels-1:0] rsp_select_q;
  adc_tag_t                   rsp_tag_q;
  logic     [       AdcW-1:0] rsp_data_q;
  logic                       rsp_error_q;
  logic     [NumChannels-1:0] moved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_select_q <= '0;
      moved_q      <= '0;
    end else begin
      rsp_valid_q <= adc_rsp_valid_i;
      for (int c = 0; c < NumChannels; c++) begin
        rsp_select_q[c] <= adc_rsp_valid_i && (adc_rsp_tag_i[TagW-1:CountTagW] == ChanW'(c));
        moved_q[c]      <= transfer && (req_chan_q == ChanW'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adc_rsp_valid_i) begin
      rsp_tag_q   <= adc_rsp_tag_i;
      rsp_data_q  <= adc_rsp_data_i;
      rsp_error_q <= adc_rsp_error_i;
    end
  end

  chan_t                        rsp_chan;
  req_count_t                   rsp_count;
  logic                         rsp_match;
  logic                         rsp_discard;
  logic       [NumChannels-1:0] rsp_open;
  logic       [NumChannels-1:0] rsp_hit;
  req_count_t                   open_count;
  logic                         count_match;
  logic       [NumChannels-1:0] cmd_select;
  logic       [NumChannels-1:0] discard_now;

  assign rsp_chan  = rsp_tag_q[TagW-1:CountTagW];
  assign rsp_count = rsp_tag_q[CountTagW-1:0];

  // Per-channel match, with the count of the selected channel compared once
  always_comb begin
    open_count = '0;
    for (int c = 0; c < NumChannels; c++) begin
      cmd_select[c]  = cmd_chan_i == ChanW'(c);
      discard_now[c] = discard_q[c] || (cmd_admit_i && cmd_select[c]);
      rsp_open[c]    = rsp_select_q[c] && out_q[c] && sent_q[c] && !moved_q[c];
      open_count     = open_count | (rsp_select_q[c] ? count_q[c] : '0);
    end
  end

  assign count_match = open_count == rsp_count;
  assign rsp_hit     = count_match ? rsp_open : '0;
  assign rsp_match   = count_match && |rsp_open;

  // A command entering in the cycle that ends the request still discards it.
  // cmd_admit_i settles late, so it enters last.
  assign rsp_discard = |(rsp_select_q & discard_q) || (cmd_admit_i && |(rsp_select_q & cmd_select));

  // ===========================================================================
  // Timeouts
  // ===========================================================================

  // With one timeout for all requests and one transfer a cycle, two requests
  // expire together only after ADC_TIMEOUT changed between their transfers.
  // The lowest channel then goes first and the other a cycle later.
  logic  [NumChannels-1:0] timed_out;
  logic  [NumChannels-1:0] due_first;
  logic  [NumChannels-1:0] due_second;
  logic                    first_answered;
  logic  [NumChannels-1:0] expired_first;
  logic                    tmo_fire;
  chan_t                   tmo_chan;
  logic                    tmo_discard;
  logic                    tmo_marked;
  logic                    tmo_commanded;
  logic                    tmo_hold;

  // Bit c of the result is set when any bit below c is set
  function automatic logic [NumChannels-1:0] lower_set(logic [NumChannels-1:0] bits);
    logic [NumChannels-1:0] spread;
    spread = NumChannels'({bits, 1'b0});
    for (int span = 1; span < NumChannels; span *= 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  // Bit c of the result is set when two or more bits below c are set
  function automatic logic [NumChannels-1:0] lower_two(logic [NumChannels-1:0] bits);
    logic [NumChannels-1:0] one;
    logic [NumChannels-1:0] two;
    one = NumChannels'({bits, 1'b0});
    two = '0;
    for (int span = 1; span < NumChannels; span *= 2) begin
      two = two | (two << span) | (one & (one << span));
      one = one | (one << span);
    end
    return two;
  endfunction

  // Number of the set bit of a one-hot vector, zero when none is set
  function automatic chan_t chan_of(logic [NumChannels-1:0] bits);
    chan_t chan;
    chan = '0;
    for (int c = 0; c < NumChannels; c++) begin
      chan = chan | (bits[c] ? ChanW'(c) : '0);
    end
    return chan;
  endfunction

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      timed_out[c] = out_q[c] && sent_q[c] && timer_last_q[c];
    end
  end

  // The response of the cycle ends at most one request, and a timed-out
  // request it ends does not time out. The two lowest timed-out channels are
  // found from registers alone, so the late match only selects between them.
  assign due_first      = timed_out & ~lower_set(timed_out);
  assign due_second     = timed_out & lower_set(timed_out) & ~lower_two(timed_out);
  assign first_answered = count_match && |(rsp_open & due_first);

  assign expired_first  = first_answered ? due_second : due_first;
  assign tmo_fire       = first_answered ? |due_second : |due_first;
  assign tmo_chan       = first_answered ? chan_of(due_second) : chan_of(due_first);
  assign tmo_marked     = first_answered ? |(due_second & discard_q) : |(due_first & discard_q);
  assign tmo_commanded  = first_answered ? |(due_second & cmd_select) : |(due_first & cmd_select);
  assign tmo_discard    = tmo_marked || (cmd_admit_i && tmo_commanded);
  assign tmo_hold       = first_answered ? |(due_second & hold_q) : |(due_first & hold_q);

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (transfer && (req_chan_q == ChanW'(c))) begin
        timer_q[c]      <= (adc_timeout_i == '0) ? '0 : adc_timeout_i - TimeoutW'(1);
        timer_last_q[c] <= adc_timeout_i <= TimeoutW'(1);
      end else if (timer_q[c] != '0) begin
        timer_q[c]      <= timer_q[c] - TimeoutW'(1);
        timer_last_q[c] <= timer_q[c] == TimeoutW'(1);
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
        if (rsp_hit[c] || expired_first[c]) begin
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

        if (((rsp_hit[c] || expired_first[c]) && !discard_now[c])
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
    tmo_event.hold             = tmo_hold;

    tick_event                 = '0;
    tick_event.kind            = OpTick;
    tick_event.chan            = slot_q;
    tick_event.hold            = hold_i;
    tick_event.grant           = grant;
  end

  event_t                 body_q       [BodyDepth];
  logic   [     PtrW-1:0] wr_ptr_q;
  logic   [     PtrW-1:0] rd_ptr_q;
  // Entries in the body, one-hot
  logic   [  BodyDepth:0] level_hot_q;
  logic                   head_valid_q;
  event_t                 head_q;

  logic   [LateCases-1:0] late_case;
  logic   [     PtrW-1:0] wr_ptr_after [LateCases];
  logic   [LateCases-1:0] level_load;
  logic   [  BodyDepth:0] level_after  [LateCases];
  logic   [     PtrW-1:0] wr_ptr_next;
  logic   [  BodyDepth:0] level_next;
  logic                   body_empty;
  logic   [MaxPushes-1:0] row_free;
  logic   [BodyDepth-1:0] push_row     [MaxPushes];
  event_t                 first_push;
  event_t                 second_push;
  logic                   head_free;
  logic                   head_load;

  assign ev_pop     = head_valid_q && ev_ready_i;
  assign head_free  = !head_valid_q || ev_ready_i;
  assign body_empty = level_hot_q[0];

  // The response and timeout pushes settle last in the cycle. The pointer and
  // level are formed ahead for none, one and both of them, and the pushes
  // only pick one at the end. The level is kept one-hot, so that its update
  // is a shift and synthesis builds no adder behind the pushes.
  assign late_case  = {push_rsp && push_tmo, push_rsp ^ push_tmo, !push_rsp && !push_tmo};

  always_comb begin
    wr_ptr_next = '0;
    level_next  = '0;
    for (int k = 0; k < LateCases; k++) begin
      wr_ptr_after[k] = wr_ptr_q + PtrW'(k) + (issue_tick ? PtrW'(1) : '0);
      level_load[k]   = head_free && (!body_empty || issue_tick || (k != 0));
      level_after[k]  = issue_tick ? level_hot_q << (k + 1) : level_hot_q << k;
      if (level_load[k]) begin
        level_after[k] = level_after[k] >> 1;
      end
      wr_ptr_next = wr_ptr_next | (late_case[k] ? wr_ptr_after[k] : '0);
      level_next  = level_next | (late_case[k] ? level_after[k] : '0);
    end
  end

  // Body rows
  // The pushes of a cycle go to consecutive rows from wr_ptr_q. Every free
  // row of those three takes the push it would get, whether or not that push
  // happens, so the late pushes select data and enable no write. A free row
  // holds no event, so what it takes is never read.
  always_comb begin
    for (int k = 0; k < MaxPushes; k++) begin
      row_free[k] = (level_hot_q >> (BodyDepth - k)) == '0;
      for (int i = 0; i < BodyDepth; i++) begin
        push_row[k][i] = row_free[k] && ((wr_ptr_q + PtrW'(k)) == PtrW'(i));
      end
    end
  end

  assign first_push  = push_rsp ? rsp_event : (push_tmo ? tmo_event : tick_event);
  assign second_push = late_case[2] ? tmo_event : tick_event;
  assign head_load   = head_free && (!body_empty || push_rsp || push_tmo || issue_tick);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BodyDepth; i++) begin
      if (push_row[0][i]) begin
        body_q[i] <= first_push;
      end else if (push_row[1][i]) begin
        body_q[i] <= second_push;
      end else if (push_row[2][i]) begin
        body_q[i] <= tick_event;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      level_hot_q  <= (BodyDepth + 1)'(1);
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      wr_ptr_q    <= wr_ptr_next;
      level_hot_q <= level_next;
      if (head_load) begin
        rd_ptr_q     <= rd_ptr_q + PtrW'(1);
        head_valid_q <= 1'b1;
        head_q       <= body_empty ? first_push : body_q[rd_ptr_q];
      end else if (head_free) begin
        head_valid_q <= 1'b0;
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
  logic                     owed_rsp;
  logic                     owed_tmo;
  sched_count_t             counts_q;

  assign owed_rsp = rsp_match && rsp_discard;
  assign owed_tmo = tmo_fire && tmo_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= '0;
      counts_q <= '0;
    end else begin
      if (owed_rsp && owed_tmo) begin
        owed_q <= owed_q + OwedW'(1);
      end else if (!owed_rsp && !owed_tmo && (owed_q != '0)) begin
        owed_q <= owed_q - OwedW'(1);
      end
      counts_q.dropped   <= rsp_valid_q && !rsp_match;
      counts_q.flagged   <= push_rsp && rsp_error_q;
      counts_q.timeout   <= push_tmo;
      counts_q.skip_dac  <= skip_dac;
      counts_q.skip_busy <= skip_busy;
      counts_q.skip_port <= skip_port;
      counts_q.discarded <= owed_rsp || owed_tmo || (owed_q != '0);
    end
  end

  assign counts_o = counts_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [EventCountW-1:0] ev_total;
  logic [     LevelW-1:0] level;
  logic [NumChannels-1:0] timer_zero;

  always_comb begin
    level = '0;
    for (int n = 0; n <= BodyDepth; n++) begin
      level = level | (level_hot_q[n] ? LevelW'(n) : '0);
    end
    for (int c = 0; c < NumChannels; c++) begin
      timer_zero[c] = timer_q[c] == '0;
    end
  end

  assign ev_total = EventCountW'(level) + EventCountW'(head_valid_q);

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
  `MPSN_ASSERT(a_level_onehot, $onehot(level_hot_q), clk_i, rst_ni)
  `MPSN_ASSERT(a_timer_last, ((timer_last_q ^ timer_zero) & sent_q) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_head_first, !body_empty |-> head_valid_q, clk_i, rst_ni)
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
