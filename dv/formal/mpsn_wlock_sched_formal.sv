// =============================================================================
// mpsn_wlock_sched_formal.sv : Request lifetime proof harness of the scheduler
// =============================================================================

module mpsn_wlock_sched_formal
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 3,
    parameter int unsigned MaxTimeout  = 6
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       run_i,
    input logic     [      SlotW-1:0] slot_cycles_i,
    input logic     [   TimeoutW-1:0] adc_timeout_i,
    input logic                       hold_i,
    input logic                       adc_req_ready_i,
    input logic                       adc_rsp_valid_i,
    input adc_tag_t                   adc_rsp_tag_i,
    input logic                       adc_rsp_error_i,
    input logic                       ev_ready_i,
    input logic     [NumChannels-1:0] inflight_i,
    input logic                       cmd_admit_i,
    input chan_t                      cmd_chan_i,
    input logic                       wb_valid_i,
    input chan_t                      wb_chan_i,
    input class_e                     wb_class_i,
    input logic                       wb_token_release_i,
    input logic     [NumChannels-1:0] dac_busy_i
);

  localparam int unsigned AdcW = 10;
  localparam int unsigned AgeW = 4;
  localparam int unsigned BalanceW = 3;

  typedef logic [CountTagW-1:0] req_count_t;
  typedef logic [AgeW-1:0] age_t;

  logic         adc_req_valid;
  chan_t        adc_req_chan;
  adc_tag_t     adc_req_tag;
  logic         ev_valid;
  event_t       ev;
  sched_count_t counts;

  mpsn_wlock_sched #(
      .NumChannels(NumChannels),
      .AdcW       (AdcW)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .run_i             (run_i),
      .slot_cycles_i     (slot_cycles_i),
      .adc_timeout_i     (adc_timeout_i),
      .hold_i            (hold_i),
      .adc_req_valid_o   (adc_req_valid),
      .adc_req_ready_i   (adc_req_ready_i),
      .adc_req_chan_o    (adc_req_chan),
      .adc_req_tag_o     (adc_req_tag),
      .adc_rsp_valid_i   (adc_rsp_valid_i),
      .adc_rsp_tag_i     (adc_rsp_tag_i),
      .adc_rsp_data_i    ('0),
      .adc_rsp_error_i   (adc_rsp_error_i),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .ev_ready_i        (ev_ready_i),
      .inflight_i        (inflight_i),
      .cmd_admit_i       (cmd_admit_i),
      .cmd_chan_i        (cmd_chan_i),
      .wb_valid_i        (wb_valid_i),
      .wb_chan_i         (wb_chan_i),
      .wb_class_i        (wb_class_i),
      .wb_token_release_i(wb_token_release_i),
      .dac_busy_i        (dac_busy_i),
      .counts_o          (counts)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Start in reset. The timeout in use is small so that the ages below stay
  // narrow, and it may change in any cycle.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume ((adc_timeout_i != '0) && (adc_timeout_i <= TimeoutW'(MaxTimeout)));
  end

  // ===========================================================================
  // Reference requests
  // ===========================================================================

  // A request is taken from the port in the cycle it first shows there, one
  // cycle after its slot start. Its age counts the cycles since its transfer.
  logic                         req_prev_q;
  logic                         new_req;
  logic                         transfer;

  logic       [NumChannels-1:0] open_q;
  logic       [NumChannels-1:0] sent_q;
  logic       [NumChannels-1:0] marked_q;
  req_count_t                   count_q    [NumChannels];
  age_t                         age_q      [NumChannels];
  age_t                         limit_q    [NumChannels];

  assign transfer = adc_req_valid && adc_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_prev_q <= 1'b0;
    end else begin
      req_prev_q <= adc_req_valid && !adc_req_ready_i;
    end
  end

  assign new_req = adc_req_valid && !req_prev_q;

  // A request times out once its age reaches the timeout taken at its
  // transfer. When two reach it together, after the timeout was changed
  // between their transfers, the lowest channel ends first and the others
  // in the cycles after. A response matches a request that is open,
  // transferred in an earlier cycle, of the same count and not ending.
  logic                         rsp_q;
  chan_t                        rsp_chan_q;
  logic                         rsp_error_q;
  logic                         match_q;
  chan_t                        rsp_chan;
  req_count_t                   rsp_count;
  logic                         match;
  logic       [NumChannels-1:0] rsp_end;
  logic       [NumChannels-1:0] due;
  logic       [NumChannels-1:0] tmo_end;
  logic       [NumChannels-1:0] ends;
  logic       [NumChannels-1:0] discard;

  assign rsp_chan  = adc_rsp_tag_i[TagW-1:CountTagW];
  assign rsp_count = adc_rsp_tag_i[CountTagW-1:0];

  always_comb begin
    match = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (adc_rsp_valid_i && (rsp_chan == ChanW'(c)) && open_q[c] && sent_q[c]
          && (count_q[c] == rsp_count) && !ends[c]) begin
        match = 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      rsp_end[c] = match_q && (rsp_chan_q == ChanW'(c));
      due[c]     = sent_q[c] && (age_q[c] >= limit_q[c]) && !rsp_end[c];
    end
    tmo_end = '0;
    for (int c = NumChannels - 1; c >= 0; c--) begin
      if (due[c]) begin
        tmo_end    = '0;
        tmo_end[c] = 1'b1;
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      ends[c]    = rsp_end[c] || tmo_end[c];
      discard[c] = marked_q[c] || (cmd_admit_i && (cmd_chan_i == ChanW'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q       <= 1'b0;
      rsp_chan_q  <= '0;
      rsp_error_q <= 1'b0;
      match_q     <= 1'b0;
      open_q      <= '0;
      sent_q      <= '0;
      marked_q    <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        count_q[c] <= '0;
        age_q[c]   <= '0;
        limit_q[c] <= '0;
      end
    end else begin
      rsp_q       <= adc_rsp_valid_i;
      rsp_chan_q  <= rsp_chan;
      rsp_error_q <= adc_rsp_error_i;
      match_q     <= match;
      for (int c = 0; c < NumChannels; c++) begin
        if (ends[c]) begin
          open_q[c]   <= 1'b0;
          sent_q[c]   <= 1'b0;
          marked_q[c] <= 1'b0;
          count_q[c]  <= count_q[c] + req_count_t'(1);
        end else begin
          if (new_req && (adc_req_chan == ChanW'(c))) begin
            open_q[c] <= 1'b1;
          end
          if (transfer && (adc_req_chan == ChanW'(c))) begin
            sent_q[c]  <= 1'b1;
            age_q[c]   <= age_t'(1);
            limit_q[c] <= age_t'(adc_timeout_i);
          end else if (sent_q[c] && (age_q[c] != '1)) begin
            age_q[c] <= age_q[c] + age_t'(1);
          end
          if (cmd_admit_i && (cmd_chan_i == ChanW'(c))
              && (open_q[c] || (new_req && (adc_req_chan == ChanW'(c))))) begin
            marked_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reference events
  // ===========================================================================

  // Each channel has at most one event between its push and its pop
  logic                       tick;
  chan_t                      tick_chan;
  logic     [NumChannels-1:0] pushes;
  logic     [NumChannels-1:0] queued_q;
  op_kind_e                   kind_q    [NumChannels];
  logic                       pop;

  assign tick      = u_dut.issue_tick;
  assign tick_chan = u_dut.slot_q;
  assign pop       = ev_valid && ev_ready_i;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      pushes[c] = (ends[c] && !discard[c]) || (tick && (tick_chan == ChanW'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        kind_q[c] <= OpTick;
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (pushes[c]) begin
          queued_q[c] <= 1'b1;
          if (tick && (tick_chan == ChanW'(c))) begin
            kind_q[c] <= OpTick;
          end else if (rsp_end[c] && !rsp_error_q) begin
            kind_q[c] <= OpSample;
          end else begin
            kind_q[c] <= OpMissing;
          end
        end else if (pop && (ev.chan == ChanW'(c))) begin
          queued_q[c] <= 1'b0;
        end
      end
    end
  end

  // Discarded ends not yet counted, the count being one cycle behind
  logic [BalanceW-1:0] owed_q;
  logic [BalanceW-1:0] discard_ends;

  always_comb begin
    discard_ends = '0;
    for (int c = 0; c < NumChannels; c++) begin
      discard_ends = discard_ends + ((ends[c] && discard[c]) ? BalanceW'(1) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + discard_ends - (counts.discarded ? BalanceW'(1) : '0);
    end
  end

  // Expected counts of the cycle before
  logic tmo_any_q;
  logic dropped_q;
  logic flagged_q;
  logic timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmo_any_q <= 1'b0;
      dropped_q <= 1'b0;
      flagged_q <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      tmo_any_q <= |tmo_end;
      dropped_q <= rsp_q && !match_q;
      flagged_q <= |(rsp_end & ~discard) && rsp_error_q;
      timeout_q <= |(tmo_end & ~discard);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Views padded to every channel number
  logic       [MaxChannels-1:0] open_view;
  logic       [MaxChannels-1:0] queued_view;
  req_count_t [MaxChannels-1:0] count_view;
  op_kind_e   [MaxChannels-1:0] kind_view;

  always_comb begin
    open_view   = '0;
    queued_view = '0;
    count_view  = '0;
    kind_view   = {MaxChannels{OpTick}};
    for (int c = 0; c < NumChannels; c++) begin
      open_view[c]   = open_q[c];
      queued_view[c] = queued_q[c];
      count_view[c]  = count_q[c];
      kind_view[c]   = kind_q[c];
    end
  end

  logic        [NumChannels-1:0] dut_rsp_end;
  logic        [NumChannels-1:0] dut_tmo_end;
  logic        [NumChannels-1:0] deferred;
  logic        [NumChannels-1:0] late;
  logic        [NumChannels-1:0] overdue;
  int unsigned                   queued_count;

  // A timeout ends late only right behind another timeout, and no request
  // outlives its timeout by more than one cycle for each other channel
  always_comb begin
    queued_count = 0;
    for (int c = 0; c < NumChannels; c++) begin
      dut_rsp_end[c] = u_dut.rsp_match && (u_dut.rsp_chan == ChanW'(c));
      dut_tmo_end[c] = u_dut.expired_first[c];
      deferred[c]    = tmo_end[c] && (age_q[c] != limit_q[c]);
      late[c]        = deferred[c] && !tmo_any_q;
      overdue[c]     = sent_q[c] && (32'(age_q[c]) > 32'(limit_q[c]) + NumChannels - 1);
      queued_count   = queued_count + (queued_q[c] ? 1 : 0);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      // A channel never has two requests, and each carries its own count
      p_one_open : assert (!new_req || (!open_view[adc_req_chan] && (adc_req_chan < NumChannels)));
      p_tag : assert (!new_req || (adc_req_tag[CountTagW-1:0] == count_view[adc_req_chan]));
      p_tag_chan : assert (adc_req_tag[TagW-1:CountTagW] == adc_req_chan);

      // Every request ends exactly once, by its response or at its timeout
      p_rsp_end : assert (dut_rsp_end == rsp_end);
      p_tmo_end : assert (dut_tmo_end == tmo_end);
      p_ends_open : assert ((ends & ~(open_q & sent_q)) == '0);
      p_sent_open : assert ((sent_q & ~open_q) == '0);
      p_on_time : assert (late == '0);
      p_late_bound : assert (overdue == '0);

      // Discarded ends make no event and are each counted once
      p_rsp_discard : assert (!u_dut.rsp_match || (u_dut.rsp_discard == |(rsp_end & discard)));
      p_tmo_discard : assert (!u_dut.tmo_fire || (u_dut.tmo_discard == |(tmo_end & discard)));
      p_owed : assert (owed_q <= BalanceW'(2));
      p_counts :
      assert ((counts.dropped == dropped_q) && (counts.flagged == flagged_q)
                         && (counts.timeout == timeout_q));

      // Events leave once each, of the kind pushed, and the FIFO holds all
      p_event_once : assert ((pushes & queued_q) == '0);
      p_event_pop : assert (!pop || (queued_view[ev.chan] && (ev.kind == kind_view[ev.chan])));
      p_event_level : assert (32'(u_dut.ev_total) == queued_count);
      p_fifo_bound : assert (32'(u_dut.ev_total) <= NumChannels);
      p_tick_idle : assert (!tick || (!open_view[tick_chan] && !queued_view[tick_chan]));
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // The last end of each channel, to tell a late from a repeated response
  logic       [NumChannels-1:0] ended_tmo_q;
  logic       [NumChannels-1:0] ended_rsp_q;
  req_count_t                   ended_count_q[NumChannels];
  logic                         late_rsp;
  logic                         repeat_rsp;
  logic       [            4:0] shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_tmo_q <= '0;
      ended_rsp_q <= '0;
      for (int c = 0; c < NumChannels; c++) begin
        ended_count_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (ends[c]) begin
          ended_tmo_q[c]   <= tmo_end[c];
          ended_rsp_q[c]   <= rsp_end[c];
          ended_count_q[c] <= count_q[c];
        end
      end
    end
  end

  always_comb begin
    late_rsp   = 1'b0;
    repeat_rsp = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (adc_rsp_valid_i && (rsp_chan == ChanW'(c)) && (ended_count_q[c] == rsp_count)
          && !open_q[c]) begin
        late_rsp   = ended_tmo_q[c];
        repeat_rsp = ended_rsp_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= '0;
    end else begin
      shown_q[0] <= shown_q[0] || |(rsp_end & ~discard);
      shown_q[1] <= shown_q[1] || |(tmo_end & ~discard);
      shown_q[2] <= shown_q[2] || |(ends & discard);
      shown_q[3] <= shown_q[3] || late_rsp;
      shown_q[4] <= shown_q[4] || repeat_rsp;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_response : cover (|(rsp_end & ~discard) && !rsp_error_q);
      v_flagged : cover (|(rsp_end & ~discard) && rsp_error_q);
      v_timeout : cover (|(tmo_end & ~discard));
      v_discard_rsp : cover (|(rsp_end & discard));
      v_discard_tmo : cover (|(tmo_end & discard));
      v_late_rsp : cover (late_rsp);
      v_repeat_rsp : cover (repeat_rsp);
      v_deferred_tmo : cover (deferred != '0);
      v_two_discards : cover (owed_q == BalanceW'(2));
      v_full : cover (queued_count == NumChannels);
      v_all_ends : cover (&shown_q && (queued_count == NumChannels));
    end
  end

endmodule
