// =============================================================================
// mpsn_adcseq_lock_formal.sv : Lock intake exactly-once proof harness
// =============================================================================

module mpsn_adcseq_lock_formal
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 2,
    parameter int unsigned NumChannels = 3,
    parameter int unsigned LockDepth   = 2
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       run_i,
    input logic                       req_valid_i,
    input chan_t                      req_chan_i,
    input tag_t                       req_tag_i,
    input route_entry_t               route_entry_i,
    input logic         [NumConv-1:0] job_pop_i,
    input logic                       err_pop_i,
    input tag_t                       mark_tag_i
);

  localparam int unsigned LevelW = $clog2(LockDepth + 1);
  localparam int unsigned ErrLevelW = $clog2(ErrDepth + 1);
  localparam int unsigned PosW = $clog2(ErrDepth);

  logic                  req_ready;
  chan_t                 route_chan;
  logic    [NumConv-1:0] job_valid;
  job_t                  job        [NumConv];
  logic                  err_valid;
  result_t               err;
  logic                  parity;
  logic                  idle;

  mpsn_adcseq_lock #(
      .NumConv    (NumConv),
      .NumChannels(NumChannels),
      .LockDepth  (LockDepth)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_i),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready),
      .req_chan_i   (req_chan_i),
      .req_tag_i    (req_tag_i),
      .route_chan_o (route_chan),
      .route_entry_i(route_entry_i),
      .job_valid_o  (job_valid),
      .job_o        (job),
      .job_pop_i    (job_pop_i),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .err_pop_i    (err_pop_i),
      .parity_o     (parity),
      .idle_o       (idle)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The route entry, RUN, the channel and the tag are free in every cycle,
  // so the decision may change while a request waits. The converters and
  // the pipeline pop only what is offered. One tag, chosen by the solver,
  // is carried by at most one transferred request.
  typedef enum logic [2:0] {
    MarkFree,
    MarkHeld,
    MarkQueued,
    MarkError,
    MarkGone
  } mark_e;

  logic  started_q = 1'b0;
  tag_t  mark_tag_q;
  mark_e mark_q = MarkFree;

  always_ff @(posedge clk_i) begin
    started_q  <= 1'b1;
    mark_tag_q <= mark_tag_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (mark_tag_i == mark_tag_q);
    end
    assume ((job_pop_i & ~job_valid) == '0);
    if (err_pop_i) begin
      assume (err_valid);
    end
    if (req_valid_i && req_tag_i == mark_tag_i) begin
      assume (mark_q == MarkFree);
    end
  end

  // ===========================================================================
  // Reference decision
  // ===========================================================================

  // A held request's job counts as taken when a converter pops a job of its
  // channel in the decision cycle
  logic                          held_q;
  chan_t                         held_chan_q;
  logic   [NumChannels-1:0][1:0] placed_q;
  chan_t                         queue_q       [ NumConv] [LockDepth];
  logic   [     LevelW-1:0]      level_q       [ NumConv];
  chan_t                         error_q       [ErrDepth];
  logic   [  ErrLevelW-1:0]      error_level_q;

  route_t                        route;
  logic                          in_range;
  logic                          refuse;
  logic                          queued;
  logic                          taken;
  logic   [NumChannels-1:0][1:0] popped;
  logic   [    NumConv-1:0]      conv_pick;
  logic   [    NumConv-1:0]      head_pop;
  logic                          want_error;
  logic                          room;
  logic                          move;
  logic                          push_error;
  logic                          push_queue;
  logic                          replace;
  logic                          transfer;
  logic                          error_pop;

  assign route = route_entry_i.route;
  assign in_range = 32'(held_chan_q) < NumChannels;
  assign refuse    = !run_i || !in_range || (^route_entry_i) || !route.enable ||
      32'(route.conv) >= NumConv;
  assign transfer = req_valid_i && req_ready;
  assign error_pop = err_pop_i && error_level_q != '0;

  always_comb begin
    queued = 1'b0;
    taken  = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      popped[c] = '0;
      for (int k = 0; k < NumConv; k++) begin
        if (job_pop_i[k] && job[k].src == src_t'({SrcLock, chan_t'(c)})) begin
          popped[c] = popped[c] + 2'd1;
        end
      end
      if (held_chan_q == chan_t'(c)) begin
        queued = placed_q[c] != '0;
        taken  = popped[c] != '0;
      end
    end
    room = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      conv_pick[k] = route.conv == conv_id_t'(k);
      head_pop[k]  = job_pop_i[k] && level_q[k] != '0;
      if (conv_pick[k]) begin
        room = 32'(level_q[k]) != LockDepth;
      end
    end
    want_error = refuse || (queued && !taken);
    move       = held_q && (want_error ? 32'(error_level_q) != ErrDepth : room);
    push_error = move && want_error;
    push_queue = move && !want_error;
    replace    = push_error && !refuse;
  end

  chan_t                 queue_next       [ NumConv] [LockDepth];
  logic  [   LevelW-1:0] level_next       [ NumConv];
  chan_t                 error_next       [ErrDepth];
  logic  [ErrLevelW-1:0] error_level_next;

  always_comb begin
    for (int k = 0; k < NumConv; k++) begin
      level_next[k] = level_q[k];
      for (int e = 0; e < LockDepth; e++) begin
        queue_next[k][e] = queue_q[k][e];
      end
      if (head_pop[k]) begin
        for (int e = 0; e + 1 < LockDepth; e++) begin
          queue_next[k][e] = queue_q[k][e+1];
        end
        level_next[k] = level_q[k] - 1'b1;
      end
      if (push_queue && conv_pick[k]) begin
        for (int e = 0; e < LockDepth; e++) begin
          if (32'(level_next[k]) == e) begin
            queue_next[k][e] = held_chan_q;
          end
        end
        level_next[k] = level_next[k] + 1'b1;
      end
    end

    error_level_next = error_level_q;
    for (int e = 0; e < ErrDepth; e++) begin
      error_next[e] = error_q[e];
    end
    if (error_pop) begin
      for (int e = 0; e + 1 < ErrDepth; e++) begin
        error_next[e] = error_q[e+1];
      end
      error_level_next = error_level_q - 1'b1;
    end
    if (push_error) begin
      for (int e = 0; e < ErrDepth; e++) begin
        if (32'(error_level_next) == e) begin
          error_next[e] = held_chan_q;
        end
      end
      error_level_next = error_level_next + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= 1'b0;
      held_chan_q   <= '0;
      placed_q      <= '0;
      error_level_q <= '0;
      for (int e = 0; e < ErrDepth; e++) begin
        error_q[e] <= '0;
      end
      for (int k = 0; k < NumConv; k++) begin
        level_q[k] <= '0;
        for (int e = 0; e < LockDepth; e++) begin
          queue_q[k][e] <= '0;
        end
      end
    end else begin
      if (transfer) begin
        held_q      <= 1'b1;
        held_chan_q <= req_chan_i;
      end else if (move) begin
        held_q <= 1'b0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        placed_q[c] <= placed_q[c] - popped[c] + 2'(push_queue && held_chan_q == chan_t'(c));
      end
      error_q       <= error_next;
      error_level_q <= error_level_next;
      queue_q       <= queue_next;
      level_q       <= level_next;
    end
  end

  // ===========================================================================
  // Marked request
  // ===========================================================================

  // The mark follows its request through the register, a lock queue and the
  // error queue. A reset drops it, and its tag must never leave afterwards.
  chan_t               mark_chan_q;
  mux_t                mark_mux_q;
  avg_t                mark_avg_q;
  logic  [   PosW-1:0] mark_pos_q;
  logic                mark_was_queued_q;
  logic                mark_replacer_q;
  logic  [   PosW-1:0] error_slot;
  logic  [NumConv-1:0] mark_job_due;
  logic                mark_error_due;
  logic                mark_replaced;

  assign error_slot     = PosW'(error_level_q - ErrLevelW'(error_pop));
  assign mark_error_due = mark_q == MarkError && mark_pos_q == '0 && error_pop;
  assign mark_replaced  = mark_q == MarkQueued && replace && held_chan_q == mark_chan_q;

  always_comb begin
    for (int k = 0; k < NumConv; k++) begin
      mark_job_due[k] = mark_q == MarkQueued && head_pop[k] && queue_q[k][0] == mark_chan_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      if (mark_q != MarkFree) begin
        mark_q <= MarkGone;
      end
    end else begin
      case (mark_q)
        MarkFree: begin
          if (transfer && req_tag_i == mark_tag_i) begin
            mark_q            <= MarkHeld;
            mark_chan_q       <= req_chan_i;
            mark_was_queued_q <= 1'b0;
            mark_replacer_q   <= 1'b0;
          end
        end
        MarkHeld: begin
          if (push_error && refuse) begin
            mark_q     <= MarkError;
            mark_pos_q <= error_slot;
          end else if (move) begin
            mark_q          <= MarkQueued;
            mark_mux_q      <= route.mux;
            mark_avg_q      <= route.avg;
            mark_replacer_q <= replace;
          end
        end
        MarkQueued: begin
          if (mark_job_due != '0) begin
            mark_q <= MarkGone;
          end else if (mark_replaced) begin
            mark_q            <= MarkError;
            mark_pos_q        <= error_slot;
            mark_was_queued_q <= 1'b1;
          end
        end
        MarkError: begin
          if (mark_error_due) begin
            mark_q <= MarkGone;
          end else if (error_pop) begin
            mark_pos_q <= mark_pos_q - 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic               empty;
  logic [NumConv-1:0] mark_job_out;
  logic               mark_error_out;

  assign mark_error_out = err_pop_i && err.who.id == mark_tag_i;

  always_comb begin
    empty = !held_q && error_level_q == '0;
    for (int k = 0; k < NumConv; k++) begin
      empty &= level_q[k] == '0;
      mark_job_out[k] = job_pop_i[k] && job[k].who.id == mark_tag_i;
    end
  end

  always_comb begin
    if (started_q && !rst_ni) begin
      p_ready_reset : assert (!req_ready);
    end
    if (started_q && rst_ni) begin
      // Ready falls only for a request that cannot move on
      p_ready_low : assert (req_ready || (held_q && !move));
      p_ready_high : assert (!req_ready || !held_q || move);

      // Error queue in decision order, every entry a lock error of its channel
      p_error_valid : assert (err_valid == (error_level_q != '0));
      p_error_head :
      assert (!err_valid || (err.who.client == ClientLock && err.error && err.mean == '0 &&
                             err.src == src_t'({SrcLock, error_q[0]})));

      // The marked tag leaves as an error result exactly once
      p_mark_error : assert (!mark_error_out || mark_error_due);
      p_mark_error_tag : assert (!mark_error_due || err.who.id == mark_tag_i);

      p_idle : assert (idle == empty);
    end
  end

  for (genvar k = 0; k < NumConv; k++) begin : g_queue
    always_comb begin
      if (started_q && rst_ni) begin
        // Lock queues in arrival order
        p_job_valid : assert (job_valid[k] == (level_q[k] != '0));
        p_job_head :
        assert (!job_valid[k] || (job[k].who.client == ClientLock &&
                                  job[k].src == src_t'({SrcLock, queue_q[k][0]})));

        // The marked tag leaves as a job exactly once, with its own tag
        p_mark_job : assert (!mark_job_out[k] || mark_job_due[k]);
        p_mark_job_tag :
        assert (!mark_job_due[k] || (job[k].who.id == mark_tag_i && job[k].mux == mark_mux_q &&
                                     job[k].avg == mark_avg_q));
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    always_comb begin
      if (started_q && rst_ni) begin
        // A channel's job is taken only as its one placed job
        p_one_queued : assert (popped[c] == '0 || (popped[c] == 2'd1 && placed_q[c] == 2'd1));
      end
    end
  end

  // ===========================================================================
  // Helper lemmas
  // ===========================================================================

  // These tie the unit's registers to the reference, so that the induction
  // step needs no long history. They are proved with the rest.
  localparam int unsigned QueuePtrW = (LockDepth > 1) ? $clog2(LockDepth) : 1;
  localparam int unsigned ErrPtrW = $clog2(ErrDepth);

  logic mark_tag_held;

  assign mark_tag_held = u_dut.req_tag_q == mark_tag_i;

  always_comb begin
    if (started_q && rst_ni) begin
      l_held : assert (u_dut.req_valid_q == held_q && (!held_q || u_dut.req_chan_q == held_chan_q));
      l_held_mark : assert (!held_q || mark_tag_held == (mark_q == MarkHeld));
      l_mark_held : assert (mark_q != MarkHeld || (held_q && held_chan_q == mark_chan_q));
      l_mark_queued :
      assert (mark_q != MarkQueued || (32'(mark_chan_q) < NumChannels &&
                                       u_dut.queued_q[mark_chan_q] &&
                                       u_dut.mux_q[mark_chan_q] == mark_mux_q &&
                                       u_dut.avg_q[mark_chan_q] == mark_avg_q));
      l_mark_error : assert (mark_q != MarkError || mark_pos_q < error_level_q);
      l_error_level :
      assert (32'(error_level_q) <= ErrDepth && u_dut.u_error.level_q == error_level_q &&
              u_dut.u_error.wr_ptr_q == ErrPtrW'(u_dut.u_error.rd_ptr_q + error_level_q));
    end
  end

  for (genvar e = 0; e < ErrDepth; e++) begin : g_error_lemma
    logic  [ErrPtrW-1:0] at;
    tag_t                tag;
    chan_t               chan;

    assign at = ErrPtrW'(u_dut.u_error.rd_ptr_q + ErrPtrW'(e));
    assign {tag, chan} = u_dut.u_error.mem_q[at];

    always_comb begin
      if (started_q && rst_ni && e < error_level_q) begin
        l_error_entry : assert (chan == error_q[e]);
        l_error_mark : assert ((tag == mark_tag_i) == (mark_q == MarkError && mark_pos_q == e));
      end
    end
  end

  for (genvar k = 0; k < NumConv; k++) begin : g_queue_lemma
    always_comb begin
      if (started_q && rst_ni) begin
        l_level :
        assert (32'(level_q[k]) <= LockDepth && u_dut.g_queue[k].u_queue.level_q == level_q[k] &&
                u_dut.g_queue[k].u_queue.wr_ptr_q ==
                QueuePtrW'(u_dut.g_queue[k].u_queue.rd_ptr_q + level_q[k]));
      end
    end

    for (genvar e = 0; e < LockDepth; e++) begin : g_entry
      logic [QueuePtrW-1:0] at;

      assign at = QueuePtrW'(u_dut.g_queue[k].u_queue.rd_ptr_q + QueuePtrW'(e));

      always_comb begin
        if (started_q && rst_ni && e < level_q[k]) begin
          l_entry :
          assert (u_dut.g_queue[k].u_queue.mem_q[at] == queue_q[k][e] &&
                  32'(queue_q[k][e]) < NumChannels);
        end
      end
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel_lemma
    int unsigned appearances;

    always_comb begin
      appearances = 0;
      for (int k = 0; k < NumConv; k++) begin
        for (int e = 0; e < LockDepth; e++) begin
          if (e < level_q[k] && queue_q[k][e] == chan_t'(c)) begin
            appearances++;
          end
        end
      end
    end

    always_comb begin
      if (started_q && rst_ni) begin
        l_queued :
        assert (placed_q[c] <= 2'd1 && u_dut.queued_q[c] == (placed_q[c] != '0) &&
                appearances == 32'(placed_q[c]));
        l_tag_mark :
        assert (!u_dut.queued_q[c] ||
                (u_dut.tag_q[c] == mark_tag_i) == (mark_q == MarkQueued && mark_chan_q == chan_t'(c)));
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  // A replaced mark, a mark that replaced another, a meeting with the
  // converter, both waits of ready and a refused mark
  logic queue_full;

  always_comb begin
    queue_full = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      queue_full |= conv_pick[k] && 32'(level_q[k]) == LockDepth;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      v_mark_replaced : cover (mark_error_due && mark_was_queued_q);
      v_mark_replacer : cover (mark_job_due != '0 && mark_replacer_q);
      v_mark_refused : cover (mark_error_due && !mark_was_queued_q);
      v_taken_meets : cover (push_queue && queued && taken);
      v_wait_queue : cover (!req_ready && !want_error && queue_full);
      v_wait_error : cover (!req_ready && want_error && !refuse);
    end
  end

endmodule
