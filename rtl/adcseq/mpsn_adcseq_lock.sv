// =============================================================================
// mpsn_adcseq_lock.sv : Lock request intake and lock queues
// =============================================================================

`include "mpsn_assert.svh"

module mpsn_adcseq_lock
  import mpsn_adcseq_pkg::*;
#(
    parameter int unsigned NumConv     = 4,
    parameter int unsigned NumChannels = 32,
    parameter int unsigned LockDepth   = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       run_i,
    input  logic                       req_valid_i,
    output logic                       req_ready_o,
    input  chan_t                      req_chan_i,
    input  tag_t                       req_tag_i,
    output chan_t                      route_chan_o,
    input  route_entry_t               route_entry_i,
    output logic         [NumConv-1:0] job_valid_o,
    output job_t                       job_o        [NumConv],
    input  logic         [NumConv-1:0] job_pop_i,
    output logic                       err_valid_o,
    output result_t                    err_o,
    input  logic                       err_pop_i,
    output logic                       parity_o,
    output logic                       idle_o
);

  localparam int unsigned ErrW = TagW + ChanW;
  localparam int unsigned LevelW = $clog2(LockDepth + 1);
  localparam int unsigned ErrLevelW = $clog2(ErrDepth + 1);

  // ===========================================================================
  // Request register
  // ===========================================================================

  logic  req_valid_q;
  chan_t req_chan_q;
  tag_t  req_tag_q;
  logic  transfer;
  logic  move_on;

  assign transfer = req_valid_i && req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_chan_q  <= '0;
      req_tag_q   <= '0;
    end else begin
      if (transfer) begin
        req_valid_q <= 1'b1;
        req_chan_q  <= req_chan_i;
        req_tag_q   <= req_tag_i;
      end else if (move_on) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  route_t route;
  logic   in_range;
  logic   parity_ok;
  logic   conv_ok;
  logic   refuse;
  logic   refuse_parity;

  assign route_chan_o  = req_chan_q;
  assign route         = route_entry_i.route;
  assign in_range      = 32'(req_chan_q) < NumChannels;
  assign parity_ok     = !(^route_entry_i);
  assign conv_ok       = 32'(route.conv) < NumConv;

  // PARITY counts only for a request that passed RUN and the channel check
  assign refuse        = !run_i || !in_range || !parity_ok || !route.enable || !conv_ok;
  assign refuse_parity = run_i && in_range && !parity_ok;

  // ===========================================================================
  // Channel registers
  // ===========================================================================

  logic  [NumChannels-1:0]                  queued_q;
  logic  [NumChannels-1:0]                  queued_d;
  tag_t                                     tag_q      [NumChannels];
  mux_t                                     mux_q      [NumChannels];
  avg_t                                     avg_q      [NumChannels];
  logic  [NumChannels-1:0]                  req_pick;
  logic  [    NumConv-1:0][NumChannels-1:0] head_pick;
  chan_t                                    head_chan  [    NumConv];
  logic                                     queued;
  tag_t                                     queued_tag;
  logic                                     store;

  always_comb begin
    queued     = 1'b0;
    queued_tag = '0;
    for (int c = 0; c < NumChannels; c++) begin
      req_pick[c] = req_chan_q == chan_t'(c);
      queued |= queued_q[c] && req_pick[c];
      queued_tag |= tag_q[c] & {TagW{req_pick[c]}};
      for (int k = 0; k < NumConv; k++) begin
        head_pick[k][c] = job_valid_o[k] && (head_chan[k] == chan_t'(c));
      end
    end
  end

  // A pop clears the flag of the head channel before a store of the same
  // channel sets it again, which is the meeting of a request with the
  // converter taking that channel's job
  always_comb begin
    queued_d = queued_q;
    for (int c = 0; c < NumChannels; c++) begin
      for (int k = 0; k < NumConv; k++) begin
        if (job_pop_i[k] && head_pick[k][c]) begin
          queued_d[c] = 1'b0;
        end
      end
      if (store && req_pick[c]) begin
        queued_d[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_d;
    end
  end

  // Tag, input and count are read only while the channel is queued, so they
  // need no reset
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (store && req_pick[c]) begin
        tag_q[c] <= req_tag_q;
        mux_q[c] <= route.mux;
        avg_q[c] <= route.avg;
      end
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  // The converter's pop selects last between two outcomes prepared without
  // it, to keep the pick logic off the route path. A full queue takes no
  // entry in a cycle in which it pops, so a request for it waits a cycle.
  logic               taken;
  logic               error_ready;
  logic [NumConv-1:0] queue_ready;
  logic [NumConv-1:0] conv_pick;
  logic               room_queue;
  logic               move_kept;
  logic               move_taken;
  logic               want_error;
  logic               want_queue;

  always_comb begin
    taken      = 1'b0;
    room_queue = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      taken |= job_pop_i[k] && job_valid_o[k] && (head_chan[k] == req_chan_q);
      conv_pick[k] = route.conv == conv_id_t'(k);
      room_queue |= queue_ready[k] && conv_pick[k];
    end
  end

  assign move_kept   = (refuse || queued) ? error_ready : room_queue;
  assign move_taken  = refuse ? error_ready : room_queue;
  assign move_on     = req_valid_q && (taken ? move_taken : move_kept);

  assign want_error  = req_valid_q && (refuse || (queued && !taken));
  assign want_queue  = req_valid_q && !refuse && (!queued || taken);
  assign store       = move_on && !refuse;

  // The empty register would raise ready in reset, so the reset gates it
  assign req_ready_o = rst_ni && (!req_valid_q || move_on);

  // ===========================================================================
  // Lock queues
  // ===========================================================================

  logic [LevelW-1:0] queue_level[NumConv];

  for (genvar k = 0; k < NumConv; k++) begin : g_queue
    chan_t head;
    tag_t  head_tag;
    mux_t  head_mux;
    avg_t  head_avg;

    mpsn_fifo #(
        .Width(ChanW),
        .Depth(LockDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (want_queue && conv_pick[k]),
        .in_ready_o (queue_ready[k]),
        .in_data_i  (req_chan_q),
        .out_valid_o(job_valid_o[k]),
        .out_ready_i(job_pop_i[k]),
        .out_data_o (head),
        .level_o    (queue_level[k])
    );

    always_comb begin
      head_tag = '0;
      head_mux = '0;
      head_avg = '0;
      for (int c = 0; c < NumChannels; c++) begin
        head_tag |= tag_q[c] & {TagW{head_pick[k][c]}};
        head_mux |= mux_q[c] & {MaxMuxW{head_pick[k][c]}};
        head_avg |= avg_q[c] & {AvgW{head_pick[k][c]}};
      end
    end

    assign head_chan[k] = head;
    assign job_o[k] = '{
            who: '{client: ClientLock, id: head_tag},
            src: src_t'({SrcLock, head}),
            mux: head_mux,
            avg: head_avg
        };
  end

  // ===========================================================================
  // Error queue
  // ===========================================================================

  tag_t                  error_tag;
  chan_t                 error_chan;
  logic  [ErrLevelW-1:0] error_level;

  mpsn_fifo #(
      .Width(ErrW),
      .Depth(ErrDepth)
  ) u_error (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (want_error),
      .in_ready_o (error_ready),
      .in_data_i  ({refuse ? req_tag_q : queued_tag, req_chan_q}),
      .out_valid_o(err_valid_o),
      .out_ready_i(err_pop_i),
      .out_data_o ({error_tag, error_chan}),
      .level_o    (error_level)
  );

  assign err_o = '{
          who: '{client: ClientLock, id: error_tag},
          src: src_t'({SrcLock, error_chan}),
          error: 1'b1,
          mean: '0
      };

  // ===========================================================================
  // Parity and idle
  // ===========================================================================

  logic parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= move_on && refuse_parity;
    end
  end

  assign parity_o = parity_q;
  assign idle_o   = !req_valid_q && !err_valid_o && (job_valid_o == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  int   queue_total;
  logic queue_full;

  always_comb begin
    queue_total = 0;
    queue_full  = 1'b0;
    for (int k = 0; k < NumConv; k++) begin
      queue_total += int'(queue_level[k]);
      queue_full |= conv_pick[k] && (int'(queue_level[k]) == LockDepth);
    end
  end

  `MPSN_ASSERT_INIT(c_num_conv, NumConv >= 1 && NumConv <= MaxConv)
  `MPSN_ASSERT_INIT(c_num_channels, NumChannels >= 1 && NumChannels <= MaxChannels)
  `MPSN_ASSERT_INIT(c_lock_depth, LockDepth >= 2 && LockDepth <= 64)

  `MPSN_ASSERT_KNOWN(a_req_valid_known, req_valid_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_req_known, req_valid_i ? {req_chan_i, req_tag_i} : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_run_known, run_i, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_route_known, req_valid_q ? route_entry_i : '0, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_pop_known, {job_pop_i, err_pop_i}, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_ready_known, req_ready_o, clk_i, rst_ni)
  `MPSN_ASSERT_KNOWN(a_err_known, err_valid_o ? err_o : '0, clk_i, rst_ni)

  // Client side of the request handshake
  `MPSN_ASSERT(a_req_held, req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_chan_i)
                           && $stable(req_tag_i), clk_i, rst_ni)

  // Ready falls only for a request that waits on a full queue
  `MPSN_ASSERT(
      a_ready_low_full,
      !req_ready_o |-> req_valid_q && (want_error ? int'(error_level) == ErrDepth : queue_full),
      clk_i, rst_ni)

  // Each decided request lands in the queue that its outcome names
  `MPSN_ASSERT(a_error_push, move_on && want_error |=> int'(error_level) == int'($past(error_level)
                             ) + 1 - int'($past(err_pop_i)), clk_i, rst_ni)
  `MPSN_ASSERT(a_queue_push, move_on && want_queue |=> queue_total == $past(queue_total)
                             + 1 - $countones($past(job_pop_i)), clk_i, rst_ni)
  `MPSN_ASSERT(a_parity_pulse, parity_o |-> $past(move_on && refuse && run_i && !parity_ok), clk_i,
               rst_ni)

  // Pops only of offered entries
  `MPSN_ASSERT(a_job_pop_valid, (job_pop_i & ~job_valid_o) == '0, clk_i, rst_ni)
  `MPSN_ASSERT(a_err_pop_valid, err_pop_i |-> err_valid_o, clk_i, rst_ni)

  // Every queued flag stands for exactly one queue entry
  `MPSN_ASSERT(a_queued_count, $countones(queued_q) == queue_total, clk_i, rst_ni)
  `MPSN_ASSERT(a_idle_empty, idle_o |-> queue_total == 0 && error_level == '0 && queued_q == '0,
               clk_i, rst_ni)

  for (genvar k = 0; k < NumConv; k++) begin : g_queue_checks
    `MPSN_ASSERT(
        a_head_queued,
        job_valid_o[k] |-> 32'(head_chan[k]) < NumChannels && (queued_q & head_pick[k]) != '0,
        clk_i, rst_ni)
    `MPSN_ASSERT_KNOWN(a_job_known, job_valid_o[k] ? job_o[k] : '0, clk_i, rst_ni)
  end

  `MPSN_COVER(v_taken_meets_request, req_valid_q && taken, clk_i, rst_ni)

endmodule
