// =============================================================================
// mpsn_wlock_sched_props_tb.sv : Scheduler proof properties as assertions
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_wlock_sched_props_harness
  import mpsn_wlock_pkg::*;
#(
    parameter int unsigned NumChannels = 3,
    parameter int unsigned MaxTimeout  = 6,
    parameter int unsigned SlotMin     = 1,
    parameter int unsigned SlotMax     = 4,
    parameter int unsigned Cycles      = 40000
) (
    input  logic clk_i,
    output logic done_o,
    output logic busy_o
);

  localparam int unsigned AdcW = 12;
  localparam int unsigned AgeW = $clog2(MaxTimeout + NumChannels + 1) + 1;
  localparam int unsigned BalanceW = 3;
  localparam int unsigned EngineStages = 9;
  localparam int unsigned AnswerDepth = 8;

  typedef logic [CountTagW-1:0] req_count_t;
  typedef logic [AgeW-1:0] age_t;

  logic                           rst_n;
  logic                           run;
  logic         [      SlotW-1:0] slot_cycles;
  logic         [   TimeoutW-1:0] adc_timeout;
  logic                           hold;
  logic                           adc_req_valid;
  logic                           adc_req_ready;
  chan_t                          adc_req_chan;
  adc_tag_t                       adc_req_tag;
  logic                           adc_rsp_valid;
  adc_tag_t                       adc_rsp_tag;
  logic         [       AdcW-1:0] adc_rsp_data;
  logic                           adc_rsp_error;
  logic                           ev_valid;
  event_t                         ev;
  logic                           ev_ready;
  logic         [NumChannels-1:0] inflight;
  logic                           cmd_admit;
  chan_t                          cmd_chan;
  logic                           wb_valid;
  chan_t                          wb_chan;
  class_e                         wb_class;
  logic                           wb_token_release;
  logic         [NumChannels-1:0] dac_busy;
  sched_count_t                   counts;

  mpsn_wlock_sched #(
      .NumChannels(NumChannels),
      .AdcW       (AdcW)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .run_i             (run),
      .slot_cycles_i     (slot_cycles),
      .adc_timeout_i     (adc_timeout),
      .hold_i            (hold),
      .adc_req_valid_o   (adc_req_valid),
      .adc_req_ready_i   (adc_req_ready),
      .adc_req_chan_o    (adc_req_chan),
      .adc_req_tag_o     (adc_req_tag),
      .adc_rsp_valid_i   (adc_rsp_valid),
      .adc_rsp_tag_i     (adc_rsp_tag),
      .adc_rsp_data_i    (adc_rsp_data),
      .adc_rsp_error_i   (adc_rsp_error),
      .ev_valid_o        (ev_valid),
      .ev_o              (ev),
      .ev_ready_i        (ev_ready),
      .inflight_i        (inflight),
      .cmd_admit_i       (cmd_admit),
      .cmd_chan_i        (cmd_chan),
      .wb_valid_i        (wb_valid),
      .wb_chan_i         (wb_chan),
      .wb_class_i        (wb_class),
      .wb_token_release_i(wb_token_release),
      .dac_busy_i        (dac_busy),
      .counts_o          (counts)
  );

  // ===========================================================================
  // Reference requests, as in the proof harness
  // ===========================================================================

  logic                         req_prev_q;
  logic                         new_req;
  logic                         transfer;

  logic       [NumChannels-1:0] open_q;
  logic       [NumChannels-1:0] sent_q;
  logic       [NumChannels-1:0] marked_q;
  req_count_t                   count_q    [NumChannels];
  age_t                         age_q      [NumChannels];
  age_t                         limit_q    [NumChannels];

  assign transfer = adc_req_valid && adc_req_ready;
  assign new_req  = adc_req_valid && !req_prev_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      req_prev_q <= 1'b0;
    end else begin
      req_prev_q <= adc_req_valid && !adc_req_ready;
    end
  end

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

  assign rsp_chan  = adc_rsp_tag[TagW-1:CountTagW];
  assign rsp_count = adc_rsp_tag[CountTagW-1:0];

  always_comb begin
    match = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (adc_rsp_valid && (rsp_chan == ChanW'(c)) && open_q[c] && sent_q[c]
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
      discard[c] = marked_q[c] || (cmd_admit && (cmd_chan == ChanW'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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
      rsp_q       <= adc_rsp_valid;
      rsp_chan_q  <= rsp_chan;
      rsp_error_q <= adc_rsp_error;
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
            limit_q[c] <= age_t'(adc_timeout);
          end else if (sent_q[c] && (age_q[c] != '1)) begin
            age_q[c] <= age_q[c] + age_t'(1);
          end
          if (cmd_admit && (cmd_chan == ChanW'(c))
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

  logic                       tick;
  chan_t                      tick_chan;
  logic     [NumChannels-1:0] pushes;
  logic     [NumChannels-1:0] queued_q;
  op_kind_e                   kind_q    [NumChannels];
  logic                       pop;

  assign tick      = u_dut.issue_tick;
  assign tick_chan = u_dut.slot_q;
  assign pop       = ev_valid && ev_ready;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      pushes[c] = (ends[c] && !discard[c]) || (tick && (tick_chan == ChanW'(c)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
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

  logic [BalanceW-1:0] owed_q;
  logic [BalanceW-1:0] discard_ends;

  always_comb begin
    discard_ends = '0;
    for (int c = 0; c < NumChannels; c++) begin
      discard_ends = discard_ends + ((ends[c] && discard[c]) ? BalanceW'(1) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + discard_ends - (counts.discarded ? BalanceW'(1) : '0);
    end
  end

  logic tmo_any_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tmo_any_q <= 1'b0;
    end else begin
      tmo_any_q <= |tmo_end;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic        [MaxChannels-1:0] open_view;
  logic        [MaxChannels-1:0] queued_view;
  req_count_t  [MaxChannels-1:0] count_view;
  op_kind_e    [MaxChannels-1:0] kind_view;
  logic        [NumChannels-1:0] dut_rsp_end;
  logic        [NumChannels-1:0] dut_tmo_end;
  logic        [NumChannels-1:0] deferred;
  logic        [NumChannels-1:0] late;
  logic        [NumChannels-1:0] overdue;
  int unsigned                   queued_count;

  always_comb begin
    open_view    = '0;
    queued_view  = '0;
    count_view   = '0;
    kind_view    = {MaxChannels{OpTick}};
    queued_count = 0;
    for (int c = 0; c < NumChannels; c++) begin
      open_view[c]   = open_q[c];
      queued_view[c] = queued_q[c];
      count_view[c]  = count_q[c];
      kind_view[c]   = kind_q[c];
      dut_rsp_end[c] = u_dut.rsp_match && (u_dut.rsp_chan == ChanW'(c));
      dut_tmo_end[c] = u_dut.expired_first[c];
      deferred[c]    = tmo_end[c] && (age_q[c] != limit_q[c]);
      late[c]        = deferred[c] && !tmo_any_q;
      overdue[c]     = sent_q[c] && (32'(age_q[c]) > 32'(limit_q[c]) + NumChannels - 1);
      queued_count   = queued_count + (queued_q[c] ? 1 : 0);
    end
  end

  `MPSN_ASSERT(p_one_open, new_req |-> !open_view[adc_req_chan] && (adc_req_chan < NumChannels),
               clk_i, rst_n)
  `MPSN_ASSERT(p_tag, new_req |-> adc_req_tag[CountTagW-1:0] == count_view[adc_req_chan], clk_i,
               rst_n)
  `MPSN_ASSERT(p_tag_chan, adc_req_tag[TagW-1:CountTagW] == adc_req_chan, clk_i, rst_n)
  `MPSN_ASSERT(p_rsp_end, dut_rsp_end == rsp_end, clk_i, rst_n)
  `MPSN_ASSERT(p_tmo_end, dut_tmo_end == tmo_end, clk_i, rst_n)
  `MPSN_ASSERT(p_ends_open, (ends & ~(open_q & sent_q)) == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_sent_open, (sent_q & ~open_q) == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_on_time, late == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_late_bound, overdue == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_rsp_discard, u_dut.rsp_match |-> u_dut.rsp_discard == |(rsp_end & discard), clk_i,
               rst_n)
  `MPSN_ASSERT(p_tmo_discard, u_dut.tmo_fire |-> u_dut.tmo_discard == |(tmo_end & discard), clk_i,
               rst_n)
  `MPSN_ASSERT(p_owed, owed_q <= BalanceW'(2), clk_i, rst_n)
  `MPSN_ASSERT(p_count_dropped, 1'b1 |=> counts.dropped == $past(rsp_q && !match_q), clk_i, rst_n)
  `MPSN_ASSERT(p_count_flagged, 1'b1 |=> counts.flagged == $past
                                (|(rsp_end & ~discard) && rsp_error_q), clk_i, rst_n)
  `MPSN_ASSERT(p_count_timeout, 1'b1 |=> counts.timeout == $past(|(tmo_end & ~discard)), clk_i,
               rst_n)
  `MPSN_ASSERT(p_event_once, (pushes & queued_q) == '0, clk_i, rst_n)
  `MPSN_ASSERT(p_event_pop, pop |-> queued_view[ev.chan] && (ev.kind == kind_view[ev.chan]), clk_i,
               rst_n)
  `MPSN_ASSERT(p_event_level, 32'(u_dut.ev_total) == queued_count, clk_i, rst_n)
  `MPSN_ASSERT(p_fifo_bound, 32'(u_dut.ev_total) <= NumChannels, clk_i, rst_n)
  `MPSN_ASSERT(p_tick_idle, tick |-> !open_view[tick_chan] && !queued_view[tick_chan], clk_i, rst_n)

  // ===========================================================================
  // Engine and converter models
  // ===========================================================================

  // Each operation stays EngineStages cycles in the engine, and its
  // write-back gives the channel a new class
  logic  [NumChannels-1:0] stage_valid  [EngineStages];
  chan_t                   stage_chan   [EngineStages];
  logic                    admit_event;
  logic  [NumChannels-1:0] busy_engine;
  logic  [MaxChannels-1:0] busy_view;
  logic  [NumChannels-1:0] admit_vector;
  logic                    cmd_wanted;
  chan_t                   cmd_pick;

  always_comb begin
    busy_engine = '0;
    for (int s = 0; s < EngineStages - 1; s++) begin
      busy_engine = busy_engine | stage_valid[s];
    end
    busy_view                  = '0;
    busy_view[NumChannels-1:0] = busy_engine;
    admit_event                = ev_valid && !busy_view[ev.chan];
    cmd_admit                  = !ev_valid && cmd_wanted && !busy_engine[cmd_pick];
    cmd_chan                   = cmd_pick;
    ev_ready                   = admit_event;
    admit_vector               = '0;
    if (admit_event) begin
      admit_vector[ev.chan] = 1'b1;
    end
    if (cmd_admit) begin
      admit_vector[cmd_chan] = 1'b1;
    end
    inflight = busy_engine | admit_vector;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < EngineStages; s++) begin
        stage_valid[s] <= '0;
        stage_chan[s]  <= '0;
      end
    end else begin
      stage_valid[0] <= admit_vector;
      stage_chan[0]  <= admit_event ? ev.chan : cmd_chan;
      for (int s = 1; s < EngineStages; s++) begin
        stage_valid[s] <= stage_valid[s-1];
        stage_chan[s]  <= stage_chan[s-1];
      end
    end
  end

  // Write-back, in the last stage
  always_comb begin
    wb_valid = stage_valid[EngineStages-1] != '0;
    wb_chan  = stage_chan[EngineStages-1];
  end

  // Answers wait in a small list and leave one a cycle
  adc_tag_t answer_tag        [AnswerDepth];
  int       answer_delay      [AnswerDepth];
  logic     answer_valid      [AnswerDepth];

  // Statistics for the end-of-run check
  int       stat_sample = 0;
  int       stat_flagged = 0;
  int       stat_timeout = 0;
  int       stat_discard = 0;
  int       stat_dropped = 0;
  int       stat_tick = 0;
  int       stat_grant = 0;
  int       stat_skip = 0;
  int       stat_deferred = 0;

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      if (|(rsp_end & ~discard) && !rsp_error_q) stat_sample <= stat_sample + 1;
      if (counts.flagged) stat_flagged <= stat_flagged + 1;
      if (counts.timeout) stat_timeout <= stat_timeout + 1;
      if (counts.discarded) stat_discard <= stat_discard + 1;
      if (counts.dropped) stat_dropped <= stat_dropped + 1;
      if (tick) stat_tick <= stat_tick + 1;
      if (pop && ev.grant) stat_grant <= stat_grant + 1;
      if (counts.skip_busy || counts.skip_dac || counts.skip_port) stat_skip <= stat_skip + 1;
      if (deferred != '0) stat_deferred <= stat_deferred + 1;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int unsigned pick_timeout(int unsigned slots);
    int unsigned frame;
    int unsigned top;
    frame = NumChannels * slots;
    top   = (frame > 1) ? frame - 1 : 1;
    if (top > MaxTimeout) begin
      top = MaxTimeout;
    end
    return $urandom_range(top, 1);
  endfunction

  initial begin
    int unsigned ready_bias;
    int unsigned answer_bias;
    int unsigned cmd_bias;
    adc_tag_t    last_tag;
    logic        have_last;
    done_o           = 1'b0;
    busy_o           = 1'b0;
    rst_n            = 1'b0;
    run              = 1'b0;
    slot_cycles      = SlotW'(SlotMin);
    adc_timeout      = TimeoutW'(1);
    hold             = 1'b0;
    adc_req_ready    = 1'b0;
    adc_rsp_valid    = 1'b0;
    adc_rsp_tag      = '0;
    adc_rsp_data     = '0;
    adc_rsp_error    = 1'b0;
    cmd_wanted       = 1'b0;
    cmd_pick         = '0;
    wb_class         = ClassNone;
    wb_token_release = 1'b0;
    dac_busy         = '0;
    ready_bias       = 70;
    answer_bias      = 90;
    cmd_bias         = 2;
    have_last        = 1'b0;
    last_tag         = '0;
    for (int i = 0; i < AnswerDepth; i++) begin
      answer_valid[i] = 1'b0;
      answer_delay[i] = 0;
      answer_tag[i]   = '0;
    end
    repeat (3) @(posedge clk_i);
    @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);

      // Phases of different traffic
      if (cycle % 1000 == 0) begin
        ready_bias  = $urandom_range(100, 30);
        answer_bias = $urandom_range(100, 50);
        cmd_bias    = $urandom_range(6, 0);
      end

      // RUN toggles now and then, and the settings change only while it is 0
      if (run && ($urandom_range(399) == 0)) begin
        run = 1'b0;
      end else if (!run && ($urandom_range(19) == 0)) begin
        run = 1'b1;
      end else if (!run && ($urandom_range(3) == 0)) begin
        slot_cycles = SlotW'($urandom_range(SlotMax, SlotMin));
        adc_timeout = TimeoutW'(pick_timeout(slot_cycles));
      end
      if ($urandom_range(199) == 0) begin
        hold = !hold;
      end

      adc_req_ready = $urandom_range(99) < ready_bias;
      for (int c = 0; c < NumChannels; c++) begin
        dac_busy[c] = $urandom_range(19) == 0;
      end

      // Engine write-back: a new class, and the token back now and then
      case ($urandom_range(
          9
      ))
        0: wb_class = ClassNone;
        1, 2: wb_class = ClassTick;
        3: wb_class = ClassQueue;
        default: wb_class = ClassSample;
      endcase
      wb_token_release = u_dut.token_busy_q && (wb_chan == u_dut.token_owner_q) &&
          ($urandom_range(2) == 0);

      // Window commands, some aimed at the cycle in which a response ends
      // its request
      cmd_wanted = $urandom_range(99) < cmd_bias;
      cmd_pick = ChanW'($urandom_range(NumChannels - 1));
      if (adc_rsp_valid && (adc_rsp_tag[TagW-1:CountTagW] < NumChannels) && ($urandom_range(
              9
          ) == 0)) begin
        cmd_wanted = 1'b1;
        cmd_pick   = adc_rsp_tag[TagW-1:CountTagW];
      end

      // Answers: each transfer is answered after a random delay, sometimes
      // with an error, sometimes never, and sometimes twice
      if (adc_req_valid && adc_req_ready && ($urandom_range(99) < answer_bias)) begin
        for (int i = 0; i < AnswerDepth; i++) begin
          if (!answer_valid[i]) begin
            answer_valid[i] = 1'b1;
            answer_tag[i] = adc_req_tag;
            answer_delay[i] = ($urandom_range(3) == 0) ? $urandom_range(MaxTimeout + 1, 0) :
                $urandom_range(8, 0);
            break;
          end
        end
      end
      adc_rsp_valid = 1'b0;
      adc_rsp_error = 1'b0;
      adc_rsp_data  = AdcW'($urandom);
      for (int i = 0; i < AnswerDepth; i++) begin
        if (answer_valid[i] && (answer_delay[i] > 0)) begin
          answer_delay[i] = answer_delay[i] - 1;
        end
      end
      for (int i = 0; i < AnswerDepth; i++) begin
        if (!adc_rsp_valid && answer_valid[i] && (answer_delay[i] == 0)) begin
          adc_rsp_valid   = 1'b1;
          adc_rsp_tag     = answer_tag[i];
          adc_rsp_error   = $urandom_range(9) == 0;
          answer_valid[i] = 1'b0;
        end
      end
      if (!adc_rsp_valid && have_last && ($urandom_range(29) == 0)) begin
        adc_rsp_valid = 1'b1;
        adc_rsp_tag   = last_tag;
      end else if (!adc_rsp_valid && ($urandom_range(99) == 0)) begin
        adc_rsp_valid = 1'b1;
        adc_rsp_tag   = adc_tag_t'($urandom);
      end
      if (adc_rsp_valid) begin
        have_last = 1'b1;
        last_tag  = adc_rsp_tag;
      end

      // Reset held across a rising edge, now and then
      if ($urandom_range(9999) == 0) begin
        rst_n = 1'b0;
        run   = 1'b0;
        for (int i = 0; i < AnswerDepth; i++) begin
          answer_valid[i] = 1'b0;
        end
        @(posedge clk_i);
        @(negedge clk_i);
        rst_n = 1'b1;
      end
    end

    $display("sched props %0d channels: %0d samples, %0d flagged, %0d timeouts, %0d discarded,",
             NumChannels, stat_sample, stat_flagged, stat_timeout, stat_discard);
    $display("  %0d dropped, %0d ticks, %0d grants, %0d skips, %0d deferred timeouts",
             stat_dropped, stat_tick, stat_grant, stat_skip, stat_deferred);
    busy_o = stat_sample >= 200 && stat_flagged >= 10 && stat_timeout >= 10 && stat_discard >= 5
          && stat_dropped >= 10 && stat_tick >= 100 && stat_grant >= 5
          && stat_skip >= ((NumChannels > 8) ? 1 : 100);
    if (!busy_o) begin
      $display("too little traffic to exercise the properties");
    end
    done_o = 1'b1;
  end

endmodule

module mpsn_wlock_sched_props_tb;

  logic       clk;
  logic [1:0] done;
  logic [1:0] busy;

  initial begin
    clk = 1'b0;
    forever #1.111 clk = !clk;
  end

  // The proof size, and a frame of full-size slots with long timeouts
  mpsn_wlock_sched_props_harness #(
      .NumChannels(3),
      .MaxTimeout (6),
      .SlotMin    (1),
      .SlotMax    (4)
  ) u_small (
      .clk_i (clk),
      .done_o(done[0]),
      .busy_o(busy[0])
  );

  mpsn_wlock_sched_props_harness #(
      .NumChannels(32),
      .MaxTimeout (120),
      .SlotMin    (16),
      .SlotMax    (20),
      .Cycles     (80000)
  ) u_full (
      .clk_i (clk),
      .done_o(done[1]),
      .busy_o(busy[1])
  );

  initial begin
    repeat (200000) @(posedge clk);
    $display("watchdog expired");
    $display("TEST FAILED");
    $finish;
  end

  initial begin
    wait (&done);
    if (&busy) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
